// Reduced netlist in place of the top level

module szb_top
  import szb_pkg::*;
#(
    parameter szb_cfg_t Cfg = SzbCfgReduced
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  szb_axis_req_t    [   Cfg.NumLanes-1:0]      lane_req_i,
    output szb_axis_rsp_t    [   Cfg.NumLanes-1:0]      lane_rsp_o,
    output logic             [Cfg.NumChannels-1:0][1:0] pulser_o,
    output logic             [                1:0]      hv_sel_o,
    input  szb_safe_limits_t                            safe_limits_i,
    input  logic             [   ProbeIdWidth-1:0]      probe_id_i,
    input  szb_apb_req_t                                apb_req_i,
    output szb_apb_rsp_t                                apb_rsp_o,
    output szb_axi_req_t                                axi_req_o,
    input  szb_axi_rsp_t                                axi_rsp_i,
    input  szb_casc_req_t                               casc_in_req_i,
    output szb_casc_rsp_t                               casc_in_rsp_o,
    output szb_casc_req_t                               casc_out_req_o,
    input  szb_casc_rsp_t                               casc_out_rsp_i,
    input  logic                                        sync_i,
    output logic                                        irq_o
);

  // Transmit codes of the RTL, which some testbench tasks force. The netlist
  // has no such nets, so a force lands here and is reported instead of
  // passing without effect.
  logic [Cfg.NumChannels-1:0][1:0] tx_code;
  logic [1:0] tx_hv;

  assign tx_code = '0;
  assign tx_hv   = '0;

  szb_top_reduced u_netlist (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lane_req_i    (lane_req_i),
      .lane_rsp_o    (lane_rsp_o),
      .pulser_o      (pulser_o),
      .hv_sel_o      (hv_sel_o),
      .safe_limits_i (safe_limits_i),
      .probe_id_i    (probe_id_i),
      .apb_req_i     (apb_req_i),
      .apb_rsp_o     (apb_rsp_o),
      .axi_req_o     (axi_req_o),
      .axi_rsp_i     (axi_rsp_i),
      .casc_in_req_i (casc_in_req_i),
      .casc_in_rsp_o (casc_in_rsp_o),
      .casc_out_req_o(casc_out_req_o),
      .casc_out_rsp_i(casc_out_rsp_i),
      .sync_i        (sync_i),
      .irq_o         (irq_o)
  );

  // Refuse a build other than the reduced one
  initial begin
    if (Cfg != SzbCfgReduced) $fatal(1, "the netlist is the reduced build");
  end

  // Report a force on the transmit codes
  always @(posedge clk_i) begin
    if (tx_code != '0 || tx_hv != '0) begin
      $error("the testbench forced tx_code or tx_hv, which the netlist does not have");
    end
  end

endmodule
