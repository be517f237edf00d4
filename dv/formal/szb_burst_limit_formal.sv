// Burst limit proof harness

module szb_burst_limit_formal
  import szb_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input szb_safe_limits_t            limits_i,
    input logic             [3:0][1:0] code_i,
    input logic             [1:0]      hv_i,
    input logic                        firing_start_i,
    input logic                        holdoff_i,
    input logic                        enable_i,
    input logic                        kick_i,
    input logic                        clear_i
);

  // Four channels are enough: every check is per channel or global
  localparam szb_cfg_t Cfg = '{
      NumChannels: 4,
      NumLanes: 1,
      NumBeams: 1,
      RingDepth: 1024,
      NumTxProfiles: 1,
      NumRxProfiles: 1,
      ImageWords: 1024,
      ListDepth: 16,
      AxiAddrWidth: 40,
      AxiDataWidth: 128,
      AxiIdWidth: 4,
      OutBufBeats: 16,
      ApbAddrWidth: 18
  };

  logic [3:0][1:0] pulser;
  logic [1:0] hv_sel;
  logic fault;
  szb_safe_cause_t cause;
  logic violation;
  logic [23:0] duty_used;

  // The burst check and its output count, a_burst_limit_formal and
  // a_burst_count_formal, are in szb_safe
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
      .pulser_o      (pulser),
      .hv_sel_o      (hv_sel),
      .fault_o       (fault),
      .cause_o       (cause),
      .violation_o   (violation),
      .duty_used_o   (duty_used)
  );

  // Start in reset. The limits are free but, as the interface specification
  // (Top-level ports) states for safe_limits_i, held constant while out of reset.
  // A limit lowered below a burst in progress would break the property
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
