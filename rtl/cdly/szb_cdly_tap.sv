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

    // State for the read addresses, and the direction of the two reads of a
    // depth, valid from slot 1 to the frame end
    output logic signed [szb_pkg::DelayWidth-1:0] delay_o,
    output logic        [          AddrWidth-1:0] distance_o,
    output logic                                  back_first_o,
    output logic                                  back_second_o,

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
  // Window move of one depth, -2 to 2 samples
  typedef logic signed [2:0] step_t;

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
  step_t step_q;
  logic  good_q;

  // Compare the requested position with the previous one. The gap counts
  // samples toward the past, so it is the requested ring distance itself
  // for the first priming record.
  pos_t  reference;
  pos_t  gap;
  step_t inner_step;
  step_t floor_step;
  step_t step;
  dist_t first_distance;

  assign reference = eval_first_i ? '0 : pos_t'(distance_q) + pos_t'(follow_i);
  assign gap = ahead_i - pos_t'(delay_q) - reference;

  // Clamp the move to two samples either way
  always_comb begin
    if (!follow_i || gap == pos_t'(0)) begin
      inner_step = step_t'(0);
    end else if (gap == pos_t'(-1)) begin
      inner_step = step_t'(1);
    end else if (gap == pos_t'(1)) begin
      inner_step = step_t'(-1);
    end else if (gap[PosWidth-1]) begin
      inner_step = step_t'(2);
    end else begin
      inner_step = step_t'(-2);
    end
  end

  // Keep the window inside the ring. Near the oldest legal distance the
  // window may move back by less than two, or must move forward.
  always_comb begin
    if (distance_q == dist_t'(MaxDistance)) begin
      floor_step = step_t'(1);
    end else if (distance_q == dist_t'(MaxDistance - 1)) begin
      floor_step = step_t'(0);
    end else if (distance_q == dist_t'(MaxDistance - 2)) begin
      floor_step = step_t'(-1);
    end else begin
      floor_step = step_t'(-2);
    end
    step = inner_step;
    if (follow_i && inner_step < floor_step) begin
      step = floor_step;
    end
    if (follow_i && distance_q == dist_t'(MinDistance) && inner_step == step_t'(2)) begin
      step = step_t'(1);
    end
  end

  // Read the two samples before the window when it may move back. A gap of
  // zero reads there too, which is harmless because the window then stays.
  // The distance limits keep both reads inside the ring, and they are the
  // ones under which the clamp above allows a move back by one or two.
  assign back_first_o  = follow_i && !gap[PosWidth-1] && distance_q <= dist_t'(MaxDistance - 2);
  assign back_second_o = follow_i && !gap[PosWidth-1] && distance_q <= dist_t'(MaxDistance - 3);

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
        distance_q <= dist_t'(pos_t'(distance_q) + pos_t'(1) - pos_t'(step_q));
      end
    end
  end

  // Collect the two samples after the window, or the two before it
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
        step_t'(1): window_q <= {fetch_d[0], window_q[Taps-1:1]};
        step_t'(2): window_q <= {fetch_d, window_q[Taps-1:2]};
        step_t'(-1): window_q <= {window_q[Taps-2:0], fetch_d[0]};
        step_t'(-2): window_q <= {window_q[Taps-3:0], fetch_d[0], fetch_d[1]};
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

  // The window moves by at most two samples either way
  assert property (@(posedge clk_i) !rst_ni || step_q >= step_t'(-2) && step_q <= step_t'(2));

  // The move keeps the next ring distance between 8 and 1,023
  pos_t next_distance;

  assign next_distance = pos_t'(distance_q) + pos_t'(1) - pos_t'(step_q);

  assert property (@(posedge clk_i)
      !rst_ni || !end_follow_i || next_distance >= pos_t'(MinDistance)
      && next_distance <= pos_t'(MaxDistance));

  // A move back reads the samples before the window
  assert property (@(posedge clk_i)
      !rst_ni || !eval_sample_i || step >= step_t'(0) || back_first_o);
  assert property (@(posedge clk_i)
      !rst_ni || !eval_sample_i || step != step_t'(-2) || back_second_o);

  // A move forward reads the samples after the window
  assert property (@(posedge clk_i)
      !rst_ni || !eval_sample_i || step <= step_t'(0) || !back_first_o && !back_second_o);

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
