// APB4 subordinate and address decoder

module szb_cfg_apb
  import szb_pkg::*;
#(
    parameter szb_cfg_t Cfg = SzbCfgFull,
    parameter type apb_req_t = szb_apb_req_t,
    parameter type apb_rsp_t = szb_apb_rsp_t,
    localparam int unsigned ImageAddrWidth = $clog2(Cfg.ImageWords),
    localparam int unsigned ListAddrWidth = $clog2(Cfg.ListDepth)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // PPROT is accepted and ignored
    input  apb_req_t                          apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t                          apb_rsp_o,
    // Local registers
    output logic                              reg_access_o,
    output logic                              reg_write_o,
    output logic         [               5:0] reg_word_o,
    output logic         [              31:0] reg_wdata_o,
    output logic         [               3:0] reg_strb_o,
    input  logic         [              31:0] reg_rdata_i,
    input  logic                              reg_error_i,
    output logic                              refused_o,
    // Unit register buses
    output szb_reg_req_t                      dma_reg_req_o,
    input  szb_reg_rsp_t                      dma_reg_rsp_i,
    output szb_reg_req_t                      rx_reg_req_o,
    input  szb_reg_rsp_t                      rx_reg_rsp_i,
    // Inactive bank windows
    input  logic                              locked_i,
    output logic                              image_req_o,
    output logic                              image_we_o,
    output logic         [ImageAddrWidth-1:0] image_addr_o,
    output logic         [              31:0] image_wdata_o,
    input  logic         [              31:0] image_rdata_i,
    output logic                              list_req_o,
    output logic                              list_we_o,
    output logic         [ ListAddrWidth-1:0] list_index_o,
    output logic         [              63:0] list_wdata_o,
    input  logic         [              63:0] list_rdata_i
);

  localparam int unsigned AddrWidth = 18;
  localparam int unsigned ImageWindowWords = 1 << 14;

  typedef enum logic [3:0] {
    StIdle,
    StDecode,
    StReg,
    StRegWait,
    StForward,
    StForwardNext,
    StWindowRead,
    StWindowWait,
    StWindowWrite,
    StRespond
  } state_e;

  typedef enum logic [2:0] {
    RegionNone,
    RegionCtrl,
    RegionDma,
    RegionRx,
    RegionImage,
    RegionList
  } region_e;

  state_e state_q;
  region_e region;
  region_e region_q;
  logic [AddrWidth-1:0] addr_q;
  logic write_q;
  logic [31:0] wdata_q;
  logic [3:0] strb_q;
  logic full_strobe;
  logic [31:0] strobe_mask;
  logic [63:0] window_wdata_q;
  logic [31:0] window_old;
  logic [31:0] window_merged;
  logic forward_valid_q;
  logic forward_write_q;
  szb_reg_rsp_t forward_rsp;
  logic [31:0] forward_merged;
  logic pready_q;
  logic pslverr_q;
  logic [31:0] prdata_q;
  logic refused_q;
  logic image_in_range;

  // Decode the region
  assign image_in_range = (32'(addr_q[15:2]) < Cfg.ImageWords)
      || (Cfg.ImageWords >= ImageWindowWords);

  always_comb begin
    region = RegionNone;
    if (addr_q[17:8] == 10'h000) begin
      region = RegionCtrl;
    end else if (addr_q[17:8] == 10'h001) begin
      region = RegionDma;
    end else if (addr_q[17:11] == 7'h01) begin
      region = RegionRx;
    end else if (addr_q[17:16] == 2'b01 && image_in_range) begin
      region = RegionImage;
    end else if (addr_q[17:15] == 3'b100) begin
      region = RegionList;
    end
  end

  // Merge partial writes into the old word
  for (genvar b = 0; b < 4; b++) begin : g_strobe
    assign strobe_mask[8*b+:8] = {8{strb_q[b]}};
  end
  assign full_strobe = &strb_q;
  assign window_old = (region_q == RegionImage) ? image_rdata_i
      : (addr_q[2] ? list_rdata_i[63:32] : list_rdata_i[31:0]);
  assign window_merged = (window_old & ~strobe_mask) | (wdata_q & strobe_mask);
  assign forward_rsp = (region_q == RegionDma) ? dma_reg_rsp_i : rx_reg_rsp_i;
  assign forward_merged = (forward_rsp.rdata & ~strobe_mask) | (wdata_q & strobe_mask);

  // Step through one access
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= StIdle;
      region_q        <= RegionNone;
      addr_q          <= '0;
      write_q         <= 1'b0;
      wdata_q         <= '0;
      strb_q          <= '0;
      window_wdata_q  <= '0;
      forward_valid_q <= 1'b0;
      forward_write_q <= 1'b0;
      pready_q        <= 1'b0;
      pslverr_q       <= 1'b0;
      prdata_q        <= '0;
      refused_q       <= 1'b0;
    end else begin
      refused_q <= 1'b0;
      unique case (state_q)
        StIdle: begin
          if (apb_req_i.psel && apb_req_i.penable) begin
            addr_q  <= apb_req_i.paddr;
            write_q <= apb_req_i.pwrite;
            wdata_q <= apb_req_i.pwdata;
            strb_q  <= apb_req_i.pwrite ? apb_req_i.pstrb : 4'b0;
            state_q <= StDecode;
          end
        end

        StDecode: begin
          region_q <= region;
          unique case (region)
            RegionCtrl: state_q <= StReg;
            RegionDma, RegionRx: begin
              forward_valid_q <= 1'b1;
              forward_write_q <= write_q && full_strobe;
              state_q         <= StForward;
            end
            RegionImage, RegionList: begin
              if (locked_i) begin
                pready_q  <= 1'b1;
                pslverr_q <= 1'b1;
                refused_q <= 1'b1;
                state_q   <= StRespond;
              end else if (write_q && full_strobe && region == RegionImage) begin
                window_wdata_q <= {32'b0, wdata_q};
                state_q        <= StWindowWrite;
              end else begin
                state_q <= StWindowRead;
              end
            end
            default: begin
              pready_q  <= 1'b1;
              pslverr_q <= 1'b1;
              refused_q <= 1'b1;
              state_q   <= StRespond;
            end
          endcase
        end

        StReg: state_q <= StRegWait;

        StRegWait: begin
          pready_q  <= 1'b1;
          pslverr_q <= reg_error_i;
          refused_q <= reg_error_i;
          prdata_q  <= reg_rdata_i;
          state_q   <= StRespond;
        end

        // Hold the request until the unit answers
        StForward: begin
          if (forward_rsp.ready) begin
            forward_valid_q <= 1'b0;
            if (write_q && !forward_write_q && !forward_rsp.error) begin
              wdata_q         <= forward_merged;
              forward_write_q <= 1'b1;
              state_q         <= StForwardNext;
            end else begin
              pready_q  <= 1'b1;
              pslverr_q <= forward_rsp.error;
              refused_q <= forward_rsp.error;
              prdata_q  <= write_q ? 32'b0 : forward_rsp.rdata;
              state_q   <= StRespond;
            end
          end
        end

        StForwardNext: begin
          forward_valid_q <= 1'b1;
          state_q         <= StForward;
        end

        StWindowRead: state_q <= StWindowWait;

        StWindowWait: begin
          if (write_q) begin
            if (region_q == RegionImage) begin
              window_wdata_q <= {32'b0, window_merged};
            end else if (addr_q[2]) begin
              window_wdata_q <= {window_merged, list_rdata_i[31:0]};
            end else begin
              window_wdata_q <= {list_rdata_i[63:32], window_merged};
            end
            state_q <= StWindowWrite;
          end else begin
            pready_q  <= 1'b1;
            pslverr_q <= 1'b0;
            prdata_q  <= window_old;
            state_q   <= StRespond;
          end
        end

        StWindowWrite: begin
          pready_q  <= 1'b1;
          pslverr_q <= 1'b0;
          prdata_q  <= '0;
          state_q   <= StRespond;
        end

        StRespond: begin
          pready_q  <= 1'b0;
          pslverr_q <= 1'b0;
          prdata_q  <= '0;
          state_q   <= StIdle;
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  assign apb_rsp_o.pready = pready_q;
  assign apb_rsp_o.pslverr = pslverr_q;
  assign apb_rsp_o.prdata = prdata_q;
  assign refused_o = refused_q;

  // Local register access
  assign reg_access_o = (state_q == StReg);
  assign reg_write_o = write_q;
  assign reg_word_o = addr_q[7:2];
  assign reg_wdata_o = wdata_q;
  assign reg_strb_o = strb_q;

  // Forwarded access
  always_comb begin
    dma_reg_req_o       = '0;
    rx_reg_req_o        = '0;
    dma_reg_req_o.write = forward_write_q;
    dma_reg_req_o.addr  = addr_q[11:0];
    dma_reg_req_o.wdata = wdata_q;
    rx_reg_req_o.write  = forward_write_q;
    rx_reg_req_o.addr   = addr_q[11:0];
    rx_reg_req_o.wdata  = wdata_q;
    dma_reg_req_o.valid = forward_valid_q && (region_q == RegionDma);
    rx_reg_req_o.valid  = forward_valid_q && (region_q == RegionRx);
  end

  // Window access
  assign image_req_o = (region_q == RegionImage)
      && (state_q == StWindowRead || state_q == StWindowWrite);
  assign image_we_o = (state_q == StWindowWrite);
  assign image_addr_o = addr_q[ImageAddrWidth+1:2];
  assign image_wdata_o = window_wdata_q[31:0];
  assign list_req_o = (region_q == RegionList)
      && (state_q == StWindowRead || state_q == StWindowWrite);
  assign list_we_o = (state_q == StWindowWrite);
  assign list_index_o = addr_q[ListAddrWidth+2:3];
  assign list_wdata_o = window_wdata_q;

`ifndef SYNTHESIS
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */
  // The manager enters the access phase from a setup phase
  property p_setup_first;
    @(posedge clk_i) disable iff (!rst_ni) $rose(
        apb_req_i.penable
    ) |-> $past(
        apb_req_i.psel && !apb_req_i.penable
    );
  endproperty
  a_setup_first :
  assert property (p_setup_first);

  property p_enable_with_select;
    @(posedge clk_i) disable iff (!rst_ni) apb_req_i.penable |-> apb_req_i.psel;
  endproperty
  a_enable_with_select :
  assert property (p_enable_with_select);

  // The access holds until ready
  property p_access_stable;
    @(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready |=>
        apb_req_i.psel && apb_req_i.penable && $stable(
        apb_req_i.paddr
    ) && $stable(
        apb_req_i.pwrite
    ) && $stable(
        apb_req_i.pwdata
    ) && $stable(
        apb_req_i.pstrb
    );
  endproperty
  a_access_stable :
  assert property (p_access_stable);

  // Ready only in an access phase
  property p_ready_in_access;
    @(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pready |-> apb_req_i.psel && apb_req_i.penable;
  endproperty
  a_ready_in_access :
  assert property (p_ready_in_access);

  // Forwarded requests hold until ready
  property p_forward_hold;
    @(posedge clk_i) disable iff (!rst_ni)
      forward_valid_q && !forward_rsp.ready |=> forward_valid_q && $stable(
        addr_q
    );
  endproperty
  a_forward_hold :
  assert property (p_forward_hold);

  // Windows are never reached while locked
  property p_window_locked;
    @(posedge clk_i) disable iff (!rst_ni) (image_req_o || list_req_o) |-> !locked_i;
  endproperty
  a_window_locked :
  assert property (p_window_locked);
`endif

endmodule
