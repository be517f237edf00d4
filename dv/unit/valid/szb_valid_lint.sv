// Validator lint top

module szb_valid_lint #(
    parameter bit Reduced = 1'b0,
    localparam szb_pkg::szb_cfg_t Cfg = Reduced ? szb_pkg::SzbCfgReduced : szb_pkg::SzbCfgFull
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   start_i,
    input  logic                                                   group_swap_i,
    input  logic                      [                       7:0] probe_id_i,
    input  szb_pkg::szb_safe_limits_t                              safe_limits_i,
    input  logic                      [                      23:0] duty_used_i,
    output logic                                                   img_req_o,
    output logic                      [$clog2(Cfg.ImageWords)-1:0] img_addr_o,
    input  logic                      [                      31:0] img_rdata_i,
    output logic                                                   list_req_o,
    output logic                      [                      11:0] list_index_o,
    input  logic                      [                      63:0] list_rdata_i,
    output logic                                                   busy_o,
    output logic                                                   done_o,
    output szb_pkg::szb_val_code_e                                 code_o,
    output logic                                                   swap_ok_o
);

  szb_valid #(
      .Cfg(Cfg)
  ) u_valid (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .group_swap_i (group_swap_i),
      .probe_id_i   (probe_id_i),
      .safe_limits_i(safe_limits_i),
      .duty_used_i  (duty_used_i),
      .img_req_o    (img_req_o),
      .img_addr_o   (img_addr_o),
      .img_rdata_i  (img_rdata_i),
      .list_req_o   (list_req_o),
      .list_index_o (list_index_o),
      .list_rdata_i (list_rdata_i),
      .busy_o       (busy_o),
      .done_o       (done_o),
      .code_o       (code_o),
      .swap_ok_o    (swap_ok_o)
  );

endmodule
