// Firing setup loader

module szb_cfg_loader
  import szb_pkg::*;
#(
    parameter szb_cfg_t Cfg = SzbCfgFull,
    localparam int unsigned ImageAddrWidth = $clog2(Cfg.ImageWords)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              start_i,
    input  logic      [ProfileIndexWidth-1:0] tx_profile_i,
    input  logic      [ProfileIndexWidth-1:0] rx_profile_i,
    input  logic                              bank_i,
    input  logic                              active_bank_i,
    output logic                              ram_req_o,
    output logic      [   ImageAddrWidth-1:0] ram_addr_o,
    input  logic      [                 31:0] ram_rdata_i,
    output szb_load_t                         load_o,
    output logic                              load_done_o,
    output logic                              busy_o
);

  localparam int unsigned TxIndexWidth = $clog2(Cfg.NumTxProfiles);
  localparam int unsigned RxIndexWidth = $clog2(Cfg.NumRxProfiles);
  localparam int unsigned TxPageWidth = ImageAddrWidth - 7;
  localparam int unsigned RxPageWidth = ImageAddrWidth - 6;
  localparam int unsigned TxFirstPage = ImgTxBase / TxProfileWords;
  localparam int unsigned RxFirstPage = rx_base(Cfg) / RxProfileWords;
  localparam logic [LoadAddrWidth-1:0] FirstAddr = LoadAddrWidth'(ImgMapBase);
  localparam logic [LoadAddrWidth-1:0] LastAddr = LoadAddrWidth'(LoadRxBase + RxProfileWords - 1);

  logic active_q;
  logic [LoadAddrWidth-1:0] addr_q;
  logic [TxPageWidth-1:0] tx_page_q;
  logic [RxPageWidth-1:0] rx_page_q;
  logic read_valid_q;
  logic read_last_q;
  logic [LoadAddrWidth-1:0] read_addr_q;
  szb_load_t load_q;
  logic last_q;
  logic done_q;

  // Step through the load address space
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      addr_q    <= '0;
      tx_page_q <= '0;
      rx_page_q <= '0;
    end else begin
      if (start_i) begin
        active_q  <= 1'b1;
        addr_q    <= FirstAddr;
        tx_page_q <= TxPageWidth'(TxFirstPage) + TxPageWidth'(tx_profile_i[TxIndexWidth-1:0]);
        rx_page_q <= RxPageWidth'(RxFirstPage) + RxPageWidth'(rx_profile_i[RxIndexWidth-1:0]);
      end else if (active_q) begin
        addr_q <= addr_q + 1'b1;
        if (addr_q == LastAddr) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  // Map the load address to the image
  always_comb begin
    if (addr_q < LoadAddrWidth'(LoadTxBase)) begin
      ram_addr_o = ImageAddrWidth'(addr_q);
    end else if (addr_q < LoadAddrWidth'(LoadRxBase)) begin
      ram_addr_o = {tx_page_q, addr_q[6:0]};
    end else begin
      ram_addr_o = {rx_page_q, addr_q[5:0]};
    end
  end

  assign ram_req_o = active_q;

  // Register the read data onto the load bus
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_last_q  <= 1'b0;
      read_addr_q  <= '0;
      load_q       <= '0;
      last_q       <= 1'b0;
      done_q       <= 1'b0;
    end else begin
      read_valid_q <= active_q;
      read_last_q  <= active_q && (addr_q == LastAddr);
      read_addr_q  <= addr_q;
      load_q.valid <= read_valid_q;
      if (read_valid_q) begin
        load_q.addr <= read_addr_q;
        load_q.data <= ram_rdata_i;
      end
      last_q <= read_last_q;
      done_q <= last_q;
    end
  end

  assign load_o = load_q;
  assign load_done_o = done_q;
  assign busy_o = active_q || read_valid_q || load_q.valid || done_q;

`ifndef SYNTHESIS
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */
  // A firing waits for the previous load
  property p_no_overlap;
    @(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o;
  endproperty
  a_no_overlap :
  assert property (p_no_overlap);

  // The firing names the active bank
  property p_firing_bank;
    @(posedge clk_i) disable iff (!rst_ni) start_i |-> bank_i == active_bank_i;
  endproperty
  a_firing_bank :
  assert property (p_firing_bank);

  // The validator keeps profile indices inside the build
  property p_profiles_in_range;
    @(posedge clk_i) disable iff (!rst_ni)
      start_i |-> 32'(tx_profile_i) < Cfg.NumTxProfiles && 32'(rx_profile_i) < Cfg.NumRxProfiles;
  endproperty
  a_profiles_in_range :
  assert property (p_profiles_in_range);

  // The bank stays active while it loads
  property p_bank_stable;
    @(posedge clk_i) disable iff (!rst_ni) active_q |=> $stable(
        active_bank_i
    );
  endproperty
  a_bank_stable :
  assert property (p_bank_stable);
`endif

endmodule
