// Coarse delay tap

module szb_cdly_tap #(
    parameter  szb_pkg::szb_cfg_t Cfg         = szb_pkg::SzbCfgFull,
    parameter  int unsigned       PosWidth    = 20,
    localparam int unsigned       AddrWidth   = $clog2(Cfg.RingDepth),
    localparam int unsigned       SampleWidth = szb_pkg::SampleWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Record capture in slot 0
    input logic              capture_i,
    input szb_pkg::szb_tap_t tap_i,

    // Evaluation in slot 1 against the record's newest index plus three
    input logic                       eval_first_i,
    input logic                       eval_sample_i,
    input logic                       follow_i,
    input logic signed [PosWidth-1:0] ahead_i,

    // Fetched samples
    input logic                   load_first_i,
    input logic                   load_second_i,
    input logic [SampleWidth-1:0] load_data_i,

    // Frame end by record kind and deferred priming shift
    input logic end_prime_i,
    input logic end_sample_i,
    input logic end_follow_i,
    input logic prime_shift_i,

    // State for the read addresses
    output logic signed [szb_pkg::DelayWidth-1:0] delay_o,
    output logic        [          AddrWidth-1:0] distance_o,

    output szb_pkg::szb_win_t win_o,
    output logic              range_o
);

  import szb_pkg::*;

  localparam int unsigned Taps = WindowTaps;
  localparam int unsigned MinDistance = WindowTaps;
  localparam int unsigned MaxDistance = Cfg.RingDepth - 1;

  typedef logic signed [PosWidth-1:0] pos_t;
  typedef logic [AddrWidth-1:0] dist_t;
  typedef logic signed [SampleWidth-1:0] sample_t;

  // Record, held for the frame. The data registers carry no reset because
  // every record loads them before they are used.
  logic signed [DelayWidth-1:0] delay_q;
  logic [PhaseWidth-1:0] phase_q;
  logic [WeightWidth-1:0] weight_q;

  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      delay_q  <= tap_i.delay;
      phase_q  <= tap_i.phase;
      weight_q <= tap_i.weight;
    end
  end

  // Ring distance of the window and the step of this frame
  dist_t distance_q;
  logic [1:0] step_q;
  logic good_q;

  // Compare the requested position with the previous one. The gap counts
  // samples toward the past, so it is the requested ring distance itself
  // for the first priming record.
  pos_t reference;
  pos_t gap;
  logic [1:0] inner_step;
  logic [1:0] step;
  dist_t first_distance;

  assign reference = eval_first_i ? '0 : pos_t'(distance_q) + pos_t'(follow_i);
  assign gap = ahead_i - pos_t'(delay_q) - reference;

  // Clamp the advance to two, then keep the window inside the ring
  always_comb begin
    if (!follow_i || !gap[PosWidth-1]) begin
      inner_step = 2'd0;
    end else if (gap == pos_t'(-1)) begin
      inner_step = 2'd1;
    end else begin
      inner_step = 2'd2;
    end
    step = inner_step;
    if (follow_i && distance_q == dist_t'(MaxDistance) && inner_step == 2'd0) begin
      step = 2'd1;
    end
    if (follow_i && distance_q == dist_t'(MinDistance) && inner_step == 2'd2) begin
      step = 2'd1;
    end
  end

  // Clamp the requested distance of the first depth into the ring
  always_comb begin
    if (gap < pos_t'(MinDistance)) begin
      first_distance = dist_t'(MinDistance);
    end else if (gap > pos_t'(MaxDistance)) begin
      first_distance = dist_t'(MaxDistance);
    end else begin
      first_distance = dist_t'(gap);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      distance_q <= dist_t'(MinDistance);
      step_q <= '0;
      good_q <= 1'b0;
    end else begin
      if (eval_first_i) begin
        distance_q <= first_distance;
      end
      if (eval_sample_i) begin
        step_q <= step;
        good_q <= (gap == -pos_t'(step));
      end
      if (end_follow_i) begin
        distance_q <= distance_q + dist_t'(1) - dist_t'(step_q);
      end
    end
  end

  // Collect the two samples after the window
  sample_t [1:0] fetch_q;
  sample_t [1:0] fetch_d;

  always_comb begin
    fetch_d = fetch_q;
    if (load_first_i) begin
      fetch_d[0] = sample_t'(load_data_i);
    end
    if (load_second_i) begin
      fetch_d[1] = sample_t'(load_data_i);
    end
  end

  always_ff @(posedge clk_i) begin
    fetch_q <= fetch_d;
  end

  // Shift the window, which every line's priming loads before use
  sample_t [Taps-1:0] window_q;
  logic [PhaseWidth-1:0] phase_out_q;
  logic [WeightWidth-1:0] weight_out_q;
  logic range_q;

  always_ff @(posedge clk_i) begin
    if (prime_shift_i) begin
      window_q <= {fetch_q, window_q[Taps-1:2]};
    end

    if (end_prime_i) begin
      window_q <= {fetch_d, window_q[Taps-1:2]};
    end

    if (end_sample_i) begin
      unique case (step_q)
        2'd1: window_q <= {fetch_d[0], window_q[Taps-1:1]};
        2'd2: window_q <= {fetch_d, window_q[Taps-1:2]};
        default: ;
      endcase
      phase_out_q  <= phase_q;
      weight_out_q <= good_q ? weight_q : '0;
    end
  end

  // Flag an active tap that is not good
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_q <= 1'b0;
    end else if (end_sample_i) begin
      range_q <= !good_q && (weight_q != '0);
    end
  end

  assign delay_o = delay_q;
  assign distance_o = distance_q;
  assign win_o.samples = window_q;
  assign win_o.phase = phase_out_q;
  assign win_o.weight = weight_out_q;
  assign range_o = range_q;

`ifndef SYNTHESIS
  // Each assertion is one expression, which the formal flow can read as well
  /* verilator lint_off SYNCASYNCNET */

  // The window stays inside the ring, whose upper bound is the register width
  assert property (@(posedge clk_i) !rst_ni || distance_q >= dist_t'(MinDistance));

  // The step never exceeds two samples
  assert property (@(posedge clk_i) !rst_ni || step_q <= 2'd2);

  // A depth whose requested window lies outside the ring is never good, so the
  // guard zeroes it. The requested ring distance is N + 3 - p.
  pos_t request_distance;
  logic request_outside;
  logic request_outside_q;

  assign request_distance = ahead_i - pos_t'(delay_q);
  assign request_outside = request_distance < pos_t'(MinDistance)
      || request_distance > pos_t'(MaxDistance);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_outside_q <= 1'b0;
    end else if (eval_sample_i) begin
      request_outside_q <= request_outside;
    end
  end

  a_guard_outside_expr :
  assert property (@(posedge clk_i) !rst_ni || !request_outside_q || !good_q);
`ifndef FORMAL
  a_guard_outside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_sample_i && request_outside |=> !good_q);
`endif

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
