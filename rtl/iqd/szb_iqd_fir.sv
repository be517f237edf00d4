// Demodulator mixer and low-pass filter of one beam

module szb_iqd_fir #(
    localparam int unsigned HalfTaps = szb_pkg::FirTaps / 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                                       step_i,
    input logic                                                       clear_i,
    input logic                                                       due_i,
    input logic signed [szb_pkg::RfWidth-1:0]                         sample_i,
    input logic signed [szb_pkg::RfWidth-1:0]                         cos_i,
    input logic signed [szb_pkg::RfWidth-1:0]                         minus_sin_i,
    input logic signed [        HalfTaps-1:0][szb_pkg::CoefWidth-1:0] half_i,

    output logic signed [szb_pkg::RfWidth-1:0] i_o,
    output logic signed [szb_pkg::RfWidth-1:0] q_o,
    output logic                               sat_o
);

  import szb_pkg::*;

  localparam int unsigned Parts = 2;
  localparam int unsigned Taps = FirTaps;
  localparam int unsigned LanePairs = HalfTaps / 2;
  localparam int unsigned PairWidth = $clog2(LanePairs);
  localparam int unsigned MixWidth = 2 * RfWidth;
  localparam int unsigned Fraction = 15;
  localparam int unsigned PreWidth = RfWidth + 1;
  localparam int unsigned ProductWidth = PreWidth + CoefWidth;
  localparam int unsigned LaneWidth = ProductWidth + PairWidth;
  localparam int unsigned TotalWidth = LaneWidth + 1;
  localparam int unsigned ScaledWidth = TotalWidth - Fraction;
  localparam logic signed [MixWidth-1:0] MixRound = MixWidth'(1 << (Fraction - 1));
  localparam logic signed [LaneWidth-1:0] FirRound = LaneWidth'(1 << (Fraction - 1));
  localparam logic signed [ScaledWidth-1:0] OutMax = ScaledWidth'((1 << (RfWidth - 1)) - 1);
  localparam logic signed [ScaledWidth-1:0] OutMin = -ScaledWidth'(1 << (RfWidth - 1));

  // Mixer
  logic step_q;
  logic clear_q;
  logic due_mix_q;
  logic due_q;
  logic signed [MixWidth-1:0] mix_q[Parts];
  logic signed [Taps-1:0][RfWidth-1:0] history_q[Parts];

  // Pair sequencing over the two lanes
  logic run_q;
  logic [PairWidth-1:0] pair_q;
  logic pre_valid;
  logic [PairWidth-1:0] pre_pair;

  // Lane A takes pairs 0 to 7 and lane B pairs 8 to 15
  logic pre_valid_q;
  logic pre_first_q;
  logic pre_last_q;
  logic signed [PreWidth-1:0] pre_a_q[Parts];
  logic signed [PreWidth-1:0] pre_b_q[Parts];
  logic signed [CoefWidth-1:0] coef_a_q;
  logic signed [CoefWidth-1:0] coef_b_q;
  logic mul_valid_q;
  logic mul_first_q;
  logic mul_last_q;
  logic signed [ProductWidth-1:0] mul_a_q[Parts];
  logic signed [ProductWidth-1:0] mul_b_q[Parts];
  logic acc_done_q;
  logic signed [LaneWidth-1:0] acc_a_q[Parts];
  logic signed [LaneWidth-1:0] acc_b_q[Parts];
  logic signed [TotalWidth-1:0] total_q[Parts];

  // Mix the sample with cosine and minus sine
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= 1'b0;
      clear_q <= 1'b0;
      due_mix_q <= 1'b0;
      due_q <= 1'b0;
    end else begin
      step_q <= step_i;
      clear_q <= clear_i;
      due_mix_q <= step_i && due_i;
      due_q <= due_mix_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      mix_q[0] <= MixWidth'(sample_i) * MixWidth'(cos_i);
      mix_q[1] <= MixWidth'(sample_i) * MixWidth'(minus_sin_i);
    end
  end

  // Round the mixer products into the history, newest in entry 0
  for (genvar part = 0; part < Parts; part++) begin : g_history
    logic signed [MixWidth-1:0] mix_rounded;
    logic signed [ RfWidth-1:0] mixed;
    assign mix_rounded = mix_q[part] + MixRound;
    assign mixed = RfWidth'(mix_rounded >>> Fraction);

    always_ff @(posedge clk_i) begin
      if (step_q) begin
        if (clear_q) begin
          history_q[part] <= {{(Taps - 1) {RfWidth'(0)}}, mixed};
        end else begin
          history_q[part] <= {history_q[part][Taps-2:0], mixed};
        end
      end
    end
  end

  // Step through the eight pairs of each lane once the history holds the due sample
  assign pre_valid = due_q || run_q;
  assign pre_pair  = due_q ? '0 : pair_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      pair_q <= '0;
      pre_valid_q <= 1'b0;
      pre_first_q <= 1'b0;
      pre_last_q <= 1'b0;
      mul_valid_q <= 1'b0;
      mul_first_q <= 1'b0;
      mul_last_q <= 1'b0;
      acc_done_q <= 1'b0;
    end else begin
      if (pre_valid) begin
        pair_q <= pre_pair + 1'b1;
        run_q  <= (pre_pair != PairWidth'(LanePairs - 1));
      end
      pre_valid_q <= pre_valid;
      pre_first_q <= pre_valid && (pre_pair == '0);
      pre_last_q  <= pre_valid && (pre_pair == PairWidth'(LanePairs - 1));
      mul_valid_q <= pre_valid_q;
      mul_first_q <= pre_first_q;
      mul_last_q  <= pre_last_q;
      acc_done_q  <= mul_last_q;
    end
  end

  // Add the symmetric pairs, multiply, accumulate
  for (genvar part = 0; part < Parts; part++) begin : g_mac
    logic signed [RfWidth-1:0] newer_a;
    logic signed [RfWidth-1:0] older_a;
    logic signed [RfWidth-1:0] newer_b;
    logic signed [RfWidth-1:0] older_b;
    assign newer_a = history_q[part][pre_pair];
    assign older_a = history_q[part][Taps-1-int'(pre_pair)];
    assign newer_b = history_q[part][LanePairs+int'(pre_pair)];
    assign older_b = history_q[part][Taps-1-LanePairs-int'(pre_pair)];

    always_ff @(posedge clk_i) begin
      if (pre_valid) begin
        pre_a_q[part] <= PreWidth'(newer_a) + PreWidth'(older_a);
        pre_b_q[part] <= PreWidth'(newer_b) + PreWidth'(older_b);
      end
      if (pre_valid_q) begin
        mul_a_q[part] <= ProductWidth'(pre_a_q[part]) * ProductWidth'(coef_a_q);
        mul_b_q[part] <= ProductWidth'(pre_b_q[part]) * ProductWidth'(coef_b_q);
      end
      if (mul_valid_q) begin
        acc_a_q[part] <= (mul_first_q ? '0 : acc_a_q[part]) + LaneWidth'(mul_a_q[part]);
        acc_b_q[part] <= (mul_first_q ? FirRound : acc_b_q[part]) + LaneWidth'(mul_b_q[part]);
      end
      if (acc_done_q) begin
        total_q[part] <= TotalWidth'(acc_a_q[part]) + TotalWidth'(acc_b_q[part]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pre_valid) begin
      coef_a_q <= half_i[pre_pair];
      coef_b_q <= half_i[LanePairs+int'(pre_pair)];
    end
  end

  // Scale and saturate the sums
  logic signed [ScaledWidth-1:0] scaled[Parts];
  logic [Parts-1:0] clipped;
  logic signed [RfWidth-1:0] result[Parts];

  always_comb begin
    for (int part = 0; part < Parts; part++) begin
      scaled[part]  = ScaledWidth'(total_q[part] >>> Fraction);
      clipped[part] = (scaled[part] > OutMax) || (scaled[part] < OutMin);
      if (scaled[part] > OutMax) result[part] = OutMax[RfWidth-1:0];
      else if (scaled[part] < OutMin) result[part] = OutMin[RfWidth-1:0];
      else result[part] = scaled[part][RfWidth-1:0];
    end
  end

  assign i_o   = result[0];
  assign q_o   = result[1];
  assign sat_o = |clipped;

`ifndef SYNTHESIS
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */

  // The mixer output always fits 16 bits
  for (genvar part = 0; part < Parts; part++) begin : g_mix_range
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        step_q |-> (g_history[part].mix_rounded >>> Fraction) <= MixWidth'((1 << (RfWidth - 1)) - 1)
            && (g_history[part].mix_rounded >>> Fraction) >= -MixWidth'(1 << (RfWidth - 1)));
  end

  // A new sample never shifts the history while its pairs are read
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_q |-> !run_q);

  // An output is due at most once per pass over the pairs
  assert property (@(posedge clk_i) disable iff (!rst_ni) due_q |-> !run_q && !pre_valid_q);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
