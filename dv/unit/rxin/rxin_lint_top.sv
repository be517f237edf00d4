// Receiver lint wrapper

module rxin_lint_top #(
    parameter bit Reduced = 1'b0,
    localparam szb_pkg::szb_cfg_t Cfg = Reduced ? szb_pkg::SzbCfgReduced : szb_pkg::SzbCfgFull
) (
    input logic clk_i,
    input logic rst_ni,
    input szb_pkg::szb_time_t time_i,
    input logic restart_i,
    input szb_pkg::szb_axis_req_t [Cfg.NumLanes-1:0] lane_req_i,
    output szb_pkg::szb_axis_rsp_t [Cfg.NumLanes-1:0] lane_rsp_o,
    input szb_pkg::szb_firing_t firing_i,
    input szb_pkg::szb_load_t load_i,
    input logic load_done_i,
    output logic elem_valid_o,
    output logic signed [Cfg.NumChannels-1:0][szb_pkg::SampleWidth-1:0] elem_sample_o,
    output logic [szb_pkg::FrameWidth-1:0] elem_index_o,
    output logic elem_error_o,
    output logic locked_o,
    output logic lane_error_o,
    input szb_pkg::szb_reg_req_t reg_req_i,
    output szb_pkg::szb_reg_rsp_t reg_rsp_o
);

  szb_rxin #(
      .Cfg(Cfg)
  ) u_rxin (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .time_i       (time_i),
      .restart_i    (restart_i),
      .lane_req_i   (lane_req_i),
      .lane_rsp_o   (lane_rsp_o),
      .firing_i     (firing_i),
      .load_i       (load_i),
      .load_done_i  (load_done_i),
      .elem_valid_o (elem_valid_o),
      .elem_sample_o(elem_sample_o),
      .elem_index_o (elem_index_o),
      .elem_error_o (elem_error_o),
      .locked_o     (locked_o),
      .lane_error_o (lane_error_o),
      .reg_req_i    (reg_req_i),
      .reg_rsp_o    (reg_rsp_o)
  );

endmodule
