// Configuration bank RAMs

module szb_cfg_banks
  import szb_pkg::*;
#(
    parameter szb_cfg_t Cfg = SzbCfgFull,
    localparam int unsigned ImageAddrWidth = $clog2(Cfg.ImageWords),
    localparam int unsigned ListAddrWidth = $clog2(Cfg.ListDepth)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      active_bank_i,
    // Loader reads of the active image
    input  logic                      load_req_i,
    input  logic [ImageAddrWidth-1:0] load_addr_i,
    output logic [              31:0] load_rdata_o,
    // Sequencer reads of the active list
    input  logic                      seq_req_i,
    input  logic [ ListAddrWidth-1:0] seq_index_i,
    output logic [              63:0] seq_rdata_o,
    // Inactive image port
    input  logic                      image_req_i,
    input  logic                      image_we_i,
    input  logic [ImageAddrWidth-1:0] image_addr_i,
    input  logic [              31:0] image_wdata_i,
    output logic [              31:0] image_rdata_o,
    // Inactive list port
    input  logic                      list_req_i,
    input  logic                      list_we_i,
    input  logic [ ListAddrWidth-1:0] list_index_i,
    input  logic [              63:0] list_wdata_i,
    output logic [              63:0] list_rdata_o
);

  logic [1:0] image_req;
  logic [1:0] image_we;
  logic [1:0][ImageAddrWidth-1:0] image_addr;
  logic [1:0][31:0] image_rdata;
  logic [1:0] list_req;
  logic [1:0] list_we;
  logic [1:0][ListAddrWidth-1:0] list_index;
  logic [1:0][63:0] list_rdata;
  logic read_bank_q;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic active;
    assign active = (active_bank_i == 1'(bank));

    // Route the active bank to the readers and the other to the writers
    assign image_req[bank] = active ? load_req_i : image_req_i;
    assign image_we[bank] = active ? 1'b0 : image_we_i;
    assign image_addr[bank] = active ? load_addr_i : image_addr_i;
    assign list_req[bank] = active ? seq_req_i : list_req_i;
    assign list_we[bank] = active ? 1'b0 : list_we_i;
    assign list_index[bank] = active ? seq_index_i : list_index_i;

    szb_ram_1p #(
        .Depth(Cfg.ImageWords),
        .Width(32)
    ) u_image (
        .clk_i  (clk_i),
        .req_i  (image_req[bank]),
        .we_i   (image_we[bank]),
        .addr_i (image_addr[bank]),
        .wdata_i(image_wdata_i),
        .rdata_o(image_rdata[bank])
    );

    szb_ram_1p #(
        .Depth(Cfg.ListDepth),
        .Width(64)
    ) u_list (
        .clk_i  (clk_i),
        .req_i  (list_req[bank]),
        .we_i   (list_we[bank]),
        .addr_i (list_index[bank]),
        .wdata_i(list_wdata_i),
        .rdata_o(list_rdata[bank])
    );
  end

  // Track the bank that answers one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bank_q <= 1'b0;
    end else begin
      read_bank_q <= active_bank_i;
    end
  end

  assign load_rdata_o  = image_rdata[read_bank_q];
  assign seq_rdata_o   = list_rdata[read_bank_q];
  assign image_rdata_o = image_rdata[!read_bank_q];
  assign list_rdata_o  = list_rdata[!read_bank_q];

`ifndef SYNTHESIS
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */
  // The active bank is never written
  property p_active_image_read_only;
    @(posedge clk_i) disable iff (!rst_ni) !(image_req[active_bank_i] && image_we[active_bank_i]);
  endproperty
  a_active_image_read_only :
  assert property (p_active_image_read_only);

  property p_active_list_read_only;
    @(posedge clk_i) disable iff (!rst_ni) !(list_req[active_bank_i] && list_we[active_bank_i]);
  endproperty
  a_active_list_read_only :
  assert property (p_active_list_read_only);
`endif

endmodule
