// Safety limiter under proof

module szb_safe_formal_env
  import szb_pkg::*;
#(
    parameter szb_cfg_t Cfg = SzbCfgReduced,
    localparam int unsigned NumChannels = Cfg.NumChannels
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  szb_safe_limits_t                        limits_i,
    input  logic             [NumChannels-1:0][1:0] code_i,
    input  logic             [            1:0]      hv_i,
    input  logic                                    firing_start_i,
    input  logic                                    holdoff_i,
    input  logic                                    enable_i,
    input  logic                                    kick_i,
    input  logic                                    clear_i,
    output logic             [NumChannels-1:0][1:0] pulser_o,
    output logic             [            1:0]      hv_sel_o,
    output logic                                    fault_o
);

  szb_safe_cause_t cause;
  logic violation;
  logic [23:0] duty_used;

  szb_safe #(
      .Cfg(Cfg)
  ) u_safe (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .limits_i      (limits_i),
      .code_i        (code_i),
      .hv_i          (hv_i),
      .firing_start_i(firing_start_i),
      .holdoff_i     (holdoff_i),
      .enable_i      (enable_i),
      .kick_i        (kick_i),
      .clear_i       (clear_i),
      .pulser_o      (pulser_o),
      .hv_sel_o      (hv_sel_o),
      .fault_o       (fault_o),
      .cause_o       (cause),
      .violation_o   (violation),
      .duty_used_o   (duty_used)
  );

  // Start in reset. The limits are free but, as the interface specification
  // (Top-level ports) states for safe_limits_i, held constant while out of reset.
  // A limit lowered below a burst in progress would break the burst property
  // without any fault in the unit, so the limits may change only in reset.
  logic started_q = 1'b0;
  logic out_of_reset_q = 1'b0;
  szb_safe_limits_t limits_q;

  always_ff @(posedge clk_i) begin
    started_q      <= 1'b1;
    out_of_reset_q <= rst_ni;
    limits_q       <= limits_i;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni && out_of_reset_q) assume (limits_i == limits_q);
  end

endmodule
