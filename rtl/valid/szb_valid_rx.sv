// Receive profile setup and checks

module szb_valid_rx #(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull,
    localparam int unsigned MaskBits = 32 * ((Cfg.NumChannels + 31) / 32)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic word_valid_i,
    input logic [4:0] word_index_i,
    input logic [31:0] word_i,
    input logic launch_i,
    input logic [2:0] beam_count_i,
    input logic [19:0] pri_min_i,
    input logic [MaskBits-1:0] elem_ok_i,
    input logic grouped_i,
    input logic signed [Cfg.NumBeams-1:0][szb_valid_pkg::LimitWidth-1:0] wave_oldest_i,
    input logic signed [Cfg.NumBeams-1:0][szb_valid_pkg::LimitWidth-1:0] wave_newest_i,
    output logic cordic_start_o,
    output logic signed [15:0] cordic_angle_o,
    input logic cordic_busy_i,
    input logic signed [szb_valid_pkg::UnitWidth-1:0] cordic_sin_i,
    input logic signed [szb_valid_pkg::UnitWidth-1:0] cordic_cos_i,
    output logic busy_o,
    output logic [MaskBits-1:0] aperture_o,
    output szb_valid_pkg::szb_valid_prof_t profile_o,
    output szb_valid_pkg::szb_valid_beam_t [Cfg.NumBeams-1:0] beams_o,
    output logic format_bad_o,
    output logic masked_o,
    output logic speed_bad_o,
    output logic fnumber_bad_o,
    output logic pri_bad_o,
    output logic unsupported_o,
    output logic group_bad_o,
    output logic [15:0] speed_o,
    output logic [15:0] start_o,
    output logic [15:0] count_o
);

  import szb_pkg::*;
  import szb_valid_pkg::*;

  localparam int unsigned MaskWords = MaskBits / 32;
  localparam logic [15:0] SpeedMin = 16'd44800;
  localparam logic [15:0] SpeedMax = 16'd52800;
  localparam logic [7:0] FnumberMin = 8'd16;
  localparam logic signed [15:0] AngleMax = 16'sd8192;
  localparam int unsigned DepthLimit = 16384;
  localparam int unsigned PriSetup = 160;
  // Ring limits on the window position: lo = N - 1020, hi = N - 5
  localparam int unsigned RingLow = 1020;
  localparam int unsigned RingHigh = 5;

  logic [15:0] speed_q;
  logic [7:0] fnumber_q;
  logic [15:0] start_q;
  logic [15:0] count_q;
  logic [15:0] latency_q;
  logic [1:0] format_q;
  logic [ShiftWidth-1:0] shift_q;
  logic [Cfg.NumBeams-1:0][15:0] origin_x_q;
  logic [Cfg.NumBeams-1:0][15:0] origin_z_q;
  logic [Cfg.NumBeams-1:0][15:0] angle_q;
  logic [Cfg.NumBeams-1:0][31:0] offset_q;
  logic [Cfg.NumBeams-1:0][LimitWidth-1:0] offset_sat_q;
  logic [Cfg.NumBeams-1:0][LimitWidth-1:0] oldest_limit_q;
  logic [Cfg.NumBeams-1:0][LimitWidth-1:0] newest_base_q;

  // Capture of the profile words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      speed_q    <= '0;
      fnumber_q  <= '0;
      start_q    <= '0;
      count_q    <= '0;
      latency_q  <= '0;
      format_q   <= '0;
      shift_q    <= '0;
      origin_x_q <= '0;
      origin_z_q <= '0;
      angle_q    <= '0;
      offset_q   <= '0;
      aperture_o <= '0;
    end else if (word_valid_i) begin
      unique case (word_index_i)
        5'(RxWordSpeed): begin
          speed_q   <= word_i[15:0];
          fnumber_q <= word_i[23:16];
        end
        5'(RxWordDepth): begin
          start_q <= word_i[15:0];
          count_q <= word_i[31:16];
        end
        5'(RxWordLatency): begin
          latency_q <= word_i[15:0];
          format_q  <= word_i[17:16];
          shift_q   <= word_i[RxShiftLsb+:ShiftWidth];
        end
        default: ;
      endcase
      for (int b = 0; b < Cfg.NumBeams; b++) begin
        if (word_index_i == 5'(RxWordBeam + RxWordsPerBeam * b)) begin
          origin_x_q[b] <= word_i[15:0];
          origin_z_q[b] <= word_i[31:16];
        end
        if (word_index_i == 5'(RxWordBeam + RxWordsPerBeam * b + 1)) begin
          angle_q[b] <= word_i[15:0];
        end
        if (word_index_i == 5'(RxWordBeam + RxWordsPerBeam * b + 2)) begin
          offset_q[b] <= word_i;
        end
      end
      for (int w = 0; w < MaskWords; w++) begin
        if (word_index_i == 5'(RxWordAperture + w)) begin
          aperture_o[32*w+:32] <= word_i;
        end
      end
    end
  end

  // Scale and steering direction, one beam after the other on the shared direction unit
  localparam int unsigned BeamWidth = (Cfg.NumBeams > 1) ? $clog2(Cfg.NumBeams) : 1;
  logic                                   recip_busy;
  logic                                   cordic_active_q;
  logic                                   cordic_busy_q;
  logic [   BeamWidth-1:0]                cordic_beam_q;
  logic                                   cordic_done;
  logic                                   cordic_last;
  logic [   BeamWidth-1:0]                cordic_next;
  logic [Cfg.NumBeams-1:0][UnitWidth-1:0] beam_sin;
  logic [Cfg.NumBeams-1:0][UnitWidth-1:0] beam_cos;

  szb_valid_recip u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(launch_i),
      .speed_i(speed_q),
      .busy_o (recip_busy),
      .scale_o(profile_o.scale)
  );

  assign cordic_done = cordic_active_q && cordic_busy_q && !cordic_busy_i;
  assign cordic_last = cordic_beam_q == BeamWidth'(Cfg.NumBeams - 1);
  assign cordic_next = launch_i ? '0 : cordic_beam_q + 1'b1;
  assign cordic_start_o = launch_i || (cordic_done && !cordic_last);
  assign cordic_angle_o = angle_q[cordic_next];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cordic_active_q <= 1'b0;
      cordic_busy_q   <= 1'b0;
      cordic_beam_q   <= '0;
      beam_sin        <= '0;
      beam_cos        <= '0;
    end else begin
      cordic_busy_q <= cordic_busy_i;
      if (cordic_start_o) begin
        cordic_active_q <= 1'b1;
        cordic_beam_q   <= cordic_next;
      end else if (cordic_done) begin
        cordic_active_q <= 1'b0;
      end
      if (cordic_done) begin
        beam_sin[cordic_beam_q] <= cordic_sin_i;
        beam_cos[cordic_beam_q] <= cordic_cos_i;
      end
    end
  end

  assign busy_o = recip_busy || cordic_active_q;

  // Ring check constants
  logic [15:0] start_sat;

  assign start_sat = start_q[15] ? 16'h7FFF : start_q;
  assign profile_o.fnumber = fnumber_q;
  assign profile_o.start_half = RangeWidth'({start_sat, 7'b0});
  assign profile_o.skip_limit = LimitWidth'({(18'(start_q) + 18'(count_q) + 18'd1), 7'b0});

  for (genvar b = 0; b < Cfg.NumBeams; b++) begin : g_beam
    assign beams_o[b].origin_x = origin_x_q[b];
    assign beams_o[b].origin_z = origin_z_q[b];
    assign beams_o[b].sin = beam_sin[b];
    assign beams_o[b].cos = beam_cos[b];
    assign beams_o[b].oldest_limit = oldest_limit_q[b];
    assign beams_o[b].newest_base = newest_base_q[b];
  end

  // Clamp the offsets at the launch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_sat_q <= '0;
    end else if (launch_i) begin
      for (int b = 0; b < Cfg.NumBeams; b++) begin
        offset_sat_q[b] <= szb_valid_pkg::offset_clamped(offset_q[b]);
      end
    end
  end

  // Beam bounds in 1/256 sample, one cycle behind the clamped offsets, then less the transmit
  // terms. They load in every cycle and are first read in the stream, after the transmit terms
  // of their beam have settled, so they have no reset.
  logic [Cfg.NumBeams-1:0][LimitWidth-1:0] oldest_base_q;
  logic [Cfg.NumBeams-1:0][LimitWidth-1:0] newest_own_q;

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < Cfg.NumBeams; b++) begin
      oldest_base_q[b] <= LimitWidth'(RingLow * 256) - LimitWidth'({latency_q, 8'b0}) +
          offset_sat_q[b];
      newest_own_q[b] <= LimitWidth'({latency_q, 8'b0}) - offset_sat_q[b] -
          LimitWidth'(RingHigh * 256);
      oldest_limit_q[b] <= oldest_base_q[b] - wave_oldest_i[b];
      newest_base_q[b] <= newest_own_q[b] - wave_newest_i[b];
    end
  end

  // Profile checks
  logic [16:0] depth_end;
  logic [17:0] line_frames;
  logic        angle_bad;

  assign depth_end   = 17'(start_q) + 17'(count_q);
  assign speed_o     = speed_q;
  assign start_o     = start_q;
  assign count_o     = count_q;
  assign line_frames = 18'(latency_q) + 18'(start_q) + 18'(count_q) + 18'(PriSetup);

  always_comb begin
    angle_bad = 1'b0;
    for (int b = 0; b < Cfg.NumBeams; b++) begin
      if (32'(b) < 32'(beam_count_i) &&
          (signed'(angle_q[b]) > AngleMax || signed'(angle_q[b]) < -AngleMax)) begin
        angle_bad = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      format_bad_o  <= 1'b0;
      masked_o      <= 1'b0;
      speed_bad_o   <= 1'b0;
      fnumber_bad_o <= 1'b0;
      pri_bad_o     <= 1'b0;
      unsupported_o <= 1'b0;
      group_bad_o   <= 1'b0;
    end else if (clear_i) begin
      format_bad_o  <= 1'b0;
      masked_o      <= 1'b0;
      speed_bad_o   <= 1'b0;
      fnumber_bad_o <= 1'b0;
      pri_bad_o     <= 1'b0;
      unsupported_o <= 1'b0;
      group_bad_o   <= 1'b0;
    end else if (launch_i) begin
      if (count_q == '0 || depth_end > 17'(DepthLimit) ||
          17'(latency_q) + 17'(start_q) < 17'd2 || shift_q > ShiftWidth'(ShiftMax)) begin
        format_bad_o <= 1'b1;
      end
      if (grouped_i && 32'(count_q) > Cfg.AccDepth) begin
        group_bad_o <= 1'b1;
      end
      if (|(aperture_o & ~elem_ok_i)) begin
        masked_o <= 1'b1;
      end
      if (speed_q < SpeedMin || speed_q > SpeedMax) begin
        speed_bad_o <= 1'b1;
      end
      if (fnumber_q < FnumberMin) begin
        fnumber_bad_o <= 1'b1;
      end
      if (pri_min_i < 20'(line_frames)) begin
        pri_bad_o <= 1'b1;
      end
      if (format_q > 2'(FmtIq) || angle_bad) begin
        unsupported_o <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Lint counts the disable condition as a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni) cordic_start_o |-> !cordic_busy_i)
  else $error("szb_valid_rx: beam direction while the direction unit is busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) launch_i |-> !busy_o)
  else $error("szb_valid_rx: launch while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) launch_i |-> !word_valid_i)
  else $error("szb_valid_rx: launch before the last profile word");
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_valid_i |-> !$isunknown(word_i))
  else $error("szb_valid_rx: unknown profile word");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
