// Fine delay interpolator and apodization

module szb_fdly_interp (
    input logic clk_i,
    input logic rst_ni,

    input logic                                                             valid_i,
    input logic                                                             first_i,
    input logic                                                             last_i,
    input logic signed [ szb_pkg::WindowTaps-1:0][szb_pkg::SampleWidth-1:0] samples_i,
    input logic        [ szb_pkg::PhaseWidth-1:0]                           phase_i,
    input logic        [szb_pkg::WeightWidth-1:0]                           weight_i,

    output logic                                    valid_o,
    output logic                                    first_o,
    output logic                                    last_o,
    output logic signed [szb_pkg::ContribWidth-1:0] contrib_o
);

  import szb_pkg::*;

  localparam int unsigned Taps = WindowTaps;
  localparam int unsigned Pairs = Taps / 2;
  localparam int unsigned Quads = Taps / 4;
  localparam int unsigned RowWidth = $clog2(CoefSets);
  localparam int unsigned ProductWidth = CoefWidth + SampleWidth;
  localparam int unsigned PairWidth = ProductWidth + 1;
  localparam int unsigned QuadWidth = ProductWidth + 2;
  localparam int unsigned SumWidth = ProductWidth + 3;
  localparam int unsigned CoefFraction = szb_fdly_coef_pkg::CoefFraction;
  localparam int unsigned WeightFraction = WeightWidth;
  localparam int unsigned ScaledWidth = InterpWidth + WeightWidth + 1;
  localparam int unsigned Stages = 8;
  localparam int unsigned WeightStage = 5;
  localparam logic [PhaseWidth-1:0] MiddlePhase = PhaseWidth'(CoefSets - 1);

  logic [Stages-1:0] valid_q;
  logic [Stages-1:0] first_q;
  logic [Stages-1:0] last_q;

  // Stage 1: coefficients of the phase
  logic mirror;
  logic [PhaseWidth-1:0] row_phase;
  logic [RowWidth-1:0] row;
  logic signed [CoefWidth-1:0] coef_q[Taps];
  logic signed [SampleWidth-1:0] samples_q[Taps];
  logic [WeightStage:0][WeightWidth-1:0] weight_q;

  // Stages 2 to 5: products and the add tree
  logic signed [ProductWidth-1:0] product_q[Taps];
  logic signed [PairWidth-1:0] pair_q[Pairs];
  logic signed [QuadWidth-1:0] quad_q[Quads];
  logic signed [SumWidth-1:0] sum_q;

  // Stages 6 to 8: rounding, weight and rounding
  logic signed [SumWidth-1:0] sum_rounded;
  logic signed [InterpWidth-1:0] interp_q;
  logic signed [ScaledWidth-1:0] scaled_q;
  logic signed [ScaledWidth-1:0] scaled_rounded;
  logic signed [ContribWidth-1:0] contrib_q;

  // Widen the factors before multiplying
  logic signed [ProductWidth-1:0] coef_wide[Taps];
  logic signed [ProductWidth-1:0] sample_wide[Taps];
  logic signed [ScaledWidth-1:0] interp_wide;
  logic signed [ScaledWidth-1:0] weight_wide;

  for (genvar k = 0; k < Taps; k++) begin : g_wide
    assign coef_wide[k]   = ProductWidth'(coef_q[k]);
    assign sample_wide[k] = ProductWidth'(samples_q[k]);
  end

  assign interp_wide = ScaledWidth'(interp_q);
  assign weight_wide = ScaledWidth'({1'b0, weight_q[WeightStage]});

  assign sum_rounded = sum_q + SumWidth'(1 << (CoefFraction - 1));
  assign scaled_rounded = scaled_q + ScaledWidth'(1 << (WeightFraction - 1));

  // Fold phases 33 to 63 onto rows 31 to 1 with the window reversed
  assign mirror = phase_i > MiddlePhase;
  assign row_phase = mirror ? PhaseWidth'(-phase_i) : phase_i;
  assign row = row_phase[RowWidth-1:0];

  // Move the valid and position flags along
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      first_q <= '0;
      last_q  <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
      first_q <= {first_q[Stages-2:0], first_i};
      last_q  <= {last_q[Stages-2:0], last_i};
    end
  end

  // Pipeline data, which needs no reset because the flags qualify it
  always_ff @(posedge clk_i) begin
    // Look up the phase row
    if (valid_i) begin
      for (int k = 0; k < Taps; k++) begin
        coef_q[k] <= szb_fdly_coef_pkg::Coef[row][k];
        samples_q[k] <= mirror ? samples_i[Taps-1-k] : samples_i[k];
      end
    end
    weight_q <= {weight_q[WeightStage-1:0], weight_i};

    // Multiply the taps
    if (valid_q[0]) begin
      for (int k = 0; k < Taps; k++) begin
        product_q[k] <= coef_wide[k] * sample_wide[k];
      end
    end

    // Add the products in three levels
    if (valid_q[1]) begin
      for (int k = 0; k < Pairs; k++) begin
        pair_q[k] <= PairWidth'(product_q[2*k]) + PairWidth'(product_q[2*k+1]);
      end
    end
    if (valid_q[2]) begin
      for (int k = 0; k < Quads; k++) begin
        quad_q[k] <= QuadWidth'(pair_q[2*k]) + QuadWidth'(pair_q[2*k+1]);
      end
    end
    if (valid_q[3]) begin
      sum_q <= SumWidth'(quad_q[0]) + SumWidth'(quad_q[1]);
    end

    // Round to the interpolated sample
    if (valid_q[4]) begin
      interp_q <= sum_rounded[CoefFraction+:InterpWidth];
    end

    // Apply the weight and round
    if (valid_q[5]) begin
      scaled_q <= interp_wide * weight_wide;
    end
    if (valid_q[6]) begin
      contrib_q <= scaled_rounded[WeightFraction+:ContribWidth];
    end
  end

  assign valid_o   = valid_q[Stages-1];
  assign first_o   = first_q[Stages-1];
  assign last_o    = last_q[Stages-1];
  assign contrib_o = contrib_q;

  // Check that the add tree matches the window
  if (Taps != 8) begin : g_taps_check
    $error("the add tree is built for eight taps");
  end

`ifndef SYNTHESIS
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */

  // Rounded values fit their widths
  logic signed [   SumWidth-1:0] interp_full;
  logic signed [   SumWidth-1:0] interp_kept;
  logic signed [ScaledWidth-1:0] contrib_full;
  logic signed [ScaledWidth-1:0] contrib_kept;
  logic signed [InterpWidth-1:0] interp_bits;
  logic signed [ContribWidth-1:0] contrib_bits;

  assign interp_full = sum_rounded >>> CoefFraction;
  assign interp_bits = sum_rounded[CoefFraction+:InterpWidth];
  assign interp_kept = {{(SumWidth - InterpWidth) {interp_bits[InterpWidth-1]}}, interp_bits};
  assign contrib_full = scaled_rounded >>> WeightFraction;
  assign contrib_bits = scaled_rounded[WeightFraction+:ContribWidth];
  assign contrib_kept = {
    {(ScaledWidth - ContribWidth) {contrib_bits[ContribWidth-1]}}, contrib_bits
  };

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[4] |-> interp_full == interp_kept);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[6] |-> contrib_full == contrib_kept);

  // Stored rows only are looked up
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> row <= RowWidth'(CoefSets - 1));

  // Position flags travel with a valid element
  assert property (@(posedge clk_i) disable iff (!rst_ni) (first_i || last_i) |-> valid_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (first_o || last_o) |-> valid_o);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
