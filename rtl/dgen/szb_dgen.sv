// Delay and aperture generator

module szb_dgen #(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  szb_pkg::szb_time_t                                           time_i,
    // Only the start frame and beam count of a firing are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  szb_pkg::szb_firing_t                                         firing_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  szb_pkg::szb_load_t                                           load_i,
    input  logic                                                         load_done_i,
    output szb_pkg::szb_rec_e                                            dly_kind_o,
    output szb_pkg::szb_line_t                                           dly_line_o,
    output szb_pkg::szb_tap_t    [Cfg.NumChannels-1:0][Cfg.NumBeams-1:0] dly_tap_o
);

  import szb_pkg::*;

  localparam int unsigned NumBeams = Cfg.NumBeams;
  localparam int unsigned NumElems = Cfg.NumChannels;
  localparam int unsigned NumSlices = NumElems / ElemsPerSlice;
  localparam int unsigned ElemWidth = $clog2(NumElems);
  localparam int unsigned BeamWidth = NumBeams > 1 ? $clog2(NumBeams) : 1;
  localparam int unsigned ScaleWidth = 27;
  localparam int unsigned RatioWidth = 35;
  localparam int unsigned TrigWidth = 32;
  localparam int unsigned FocusWidth = 48;
  localparam int unsigned AccumWidth = 28;
  localparam int unsigned StepWidth = 16;
  localparam int unsigned FnumWidth = 8;
  localparam int unsigned TermWidth = 28;
  localparam logic [TrigWidth-1:0] TrigOne = TrigWidth'(1) << 30;

  // Smallest lane count that meets a rate and shares the beams evenly
  function automatic int unsigned lanes_for(int unsigned need, int unsigned beams);
    for (int unsigned lanes = 1; lanes < beams; lanes++) begin
      if (lanes >= need && beams % lanes == 0) begin
        return lanes;
      end
    end
    return beams;
  endfunction

  // Size the square-root lanes to the exact points and transmit roots of one segment
  localparam int unsigned SegmentCycles = SegmentFrames * SlotsPerFrame;
  localparam int unsigned SegmentRoots = NumElems * NumBeams + NumBeams;
  localparam int unsigned RootLanes = lanes_for(
      (SegmentRoots + SegmentCycles - 1) / SegmentCycles, NumBeams
  );
  localparam int unsigned LaneBeams = NumBeams / RootLanes;
  localparam int unsigned GroupWidth = LaneBeams > 1 ? $clog2(LaneBeams) : 1;

  typedef enum logic [2:0] {
    StIdle,
    StLoad,
    StTrig,
    StFocus,
    StPasses,
    StRun
  } state_e;

  state_e                  state_q;

  // Capture the firing
  logic   [FrameWidth-1:0] start_frame_q;
  logic   [           2:0] beam_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_frame_q <= '0;
      beam_count_q  <= '0;
    end else if (firing_i.valid) begin
      start_frame_q <= firing_i.start_frame;
      beam_count_q  <= firing_i.beam_count;
    end
  end

  // Capture the load words
  logic      [             15:0]                  speed;
  logic      [    FnumWidth-1:0]                  fnum;
  logic      [   DepthWidth-1:0]                  line_start;
  logic      [   DepthWidth-1:0]                  line_count;
  logic      [             15:0]                  latency;
  logic      [     NumBeams-1:0][           15:0] origin_x;
  logic      [     NumBeams-1:0][           15:0] origin_z;
  logic      [     NumBeams-1:0][           15:0] angle;
  logic      [     NumBeams-1:0][           23:0] offset;
  logic      [     NumElems-1:0]                  enable;
  logic      [WindowEntries-1:0][WeightWidth-1:0] window;
  szb_wave_e                                      wave_kind;
  logic      [             15:0]                  wave_angle;
  logic      [             15:0]                  source_x;
  logic      [             15:0]                  source_z;
  logic      [             23:0]                  wave_offset;
  logic                                           position_hit;
  logic                                           position_write_q;
  logic      [    ElemWidth-1:0]                  position_addr_q;
  logic      [             31:0]                  position_data_q;

  szb_dgen_load #(
      .NumBeams (NumBeams),
      .NumElems (NumElems),
      .FnumWidth(FnumWidth)
  ) u_load (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (load_i),
      .speed_o      (speed),
      .fnum_o       (fnum),
      .start_o      (line_start),
      .count_o      (line_count),
      .latency_o    (latency),
      .origin_x_o   (origin_x),
      .origin_z_o   (origin_z),
      .angle_o      (angle),
      .offset_o     (offset),
      .enable_o     (enable),
      .window_o     (window),
      .wave_kind_o  (wave_kind),
      .wave_angle_o (wave_angle),
      .source_x_o   (source_x),
      .source_z_o   (source_z),
      .wave_offset_o(wave_offset)
  );

  assign position_hit = load_i.valid && load_i.addr >= LoadAddrWidth'(ImgPositionBase)
                        && load_i.addr < LoadAddrWidth'(ImgPositionBase + NumElems);

  // Write the element positions one cycle after the load bus
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_write_q <= 1'b0;
      position_addr_q  <= '0;
      position_data_q  <= '0;
    end else begin
      position_write_q <= position_hit;
      position_addr_q  <= ElemWidth'(load_i.addr - LoadAddrWidth'(ImgPositionBase));
      position_data_q  <= load_i.data;
    end
  end

  // Setup engines
  logic                                         recip_start_q;
  logic                                         recip_done;
  logic        [ScaleWidth-1:0]                 scale;
  logic                                         cordic_start_q;
  logic                                         cordic_done;
  logic signed [ TrigWidth-1:0]                 cordic_cos;
  logic signed [ TrigWidth-1:0]                 cordic_sin;
  logic        [ BeamWidth-1:0]                 trig_beam_q;
  logic                                         trig_done_q;
  logic        [  NumBeams-1:0][ TrigWidth-1:0] cos_q;
  logic        [  NumBeams-1:0][ TrigWidth-1:0] sin_q;
  logic                                         focus_init_q;
  logic        [  NumBeams-1:0]                 focus_done;
  logic                                         focus_step;
  logic        [  NumBeams-1:0][FocusWidth-1:0] focus_x;
  logic        [  NumBeams-1:0][FocusWidth-1:0] focus_z;
  logic        [RatioWidth-1:0]                 ratio_q;
  logic                                         tilt_start_q;
  logic                                         tilt_done;
  logic signed [ TrigWidth-1:0]                 tilt_cos;
  logic signed [ TrigWidth-1:0]                 tilt_sin;
  logic        [   BeamWidth:0]                 tilt_step_q;
  logic                                         tilt_done_q;
  logic        [          15:0]                 tilt_angle;
  logic        [ TrigWidth-1:0]                 normal_x_q;
  logic        [ TrigWidth-1:0]                 normal_z_q;
  logic        [  NumBeams-1:0][ TrigWidth-1:0] slope_q;
  logic                                         plane;
  logic        [  NumBeams-1:0]                 wave_done;
  logic                                         wave_step;
  logic        [  NumBeams-1:0][ TermWidth-1:0] wave_line;
  logic                                         focus_step_q;
  logic                                         wave_step_q;
  logic        [  NumBeams-1:0][FocusWidth-1:0] focus_x_q;
  logic        [  NumBeams-1:0][FocusWidth-1:0] focus_z_q;
  logic        [  NumBeams-1:0][ TermWidth-1:0] wave_line_q;

  szb_dgen_recip #(
      .SpeedWidth(16),
      .ScaleWidth(ScaleWidth)
  ) u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(recip_start_q),
      .speed_i(speed),
      .done_o (recip_done),
      .scale_o(scale)
  );

  szb_dgen_cordic #(
      .AngleWidth(16),
      .TrigWidth (TrigWidth)
  ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(cordic_start_q),
      .angle_i(angle[trig_beam_q]),
      .done_o (cordic_done),
      .cos_o  (cordic_cos),
      .sin_o  (cordic_sin)
  );

  // Plane-wave angles: alpha first, then theta_b - alpha for each beam
  assign tilt_angle = tilt_step_q == '0 ? wave_angle
                      : angle[BeamWidth'(tilt_step_q - 1'b1)] - wave_angle;

  szb_dgen_cordic #(
      .AngleWidth(16),
      .TrigWidth (TrigWidth)
  ) u_cordic_tilt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(tilt_start_q),
      .angle_i(tilt_angle),
      .done_o (tilt_done),
      .cos_o  (tilt_cos),
      .sin_o  (tilt_sin)
  );

  assign plane = wave_kind == WavePlane;

  for (genvar b = 0; b < NumBeams; b++) begin : g_focus
    szb_dgen_focus #(
        .ScaleWidth   (ScaleWidth),
        .PositionWidth(16),
        .DepthWidth   (DepthWidth),
        .TrigWidth    (TrigWidth),
        .FocusWidth   (FocusWidth)
    ) u_focus (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .init_i    (focus_init_q),
        .scale_i   (scale),
        .origin_x_i(origin_x[b]),
        .origin_z_i(origin_z[b]),
        .depth_i   (line_start),
        .sin_i     (sin_q[b]),
        .cos_i     (cos_q[b]),
        .step_i    (focus_step_q),
        .done_o    (focus_done[b]),
        .focus_x_o (focus_x[b]),
        .focus_z_o (focus_z[b])
    );

    // The focused kind takes tau = r, a line of slope one through the origin
    szb_dgen_wave #(
        .ScaleWidth   (ScaleWidth),
        .PositionWidth(16),
        .DepthWidth   (DepthWidth),
        .TrigWidth    (TrigWidth),
        .TermWidth    (TermWidth)
    ) u_wave (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .init_i    (focus_init_q),
        .scale_i   (scale),
        .origin_x_i(origin_x[b]),
        .origin_z_i(origin_z[b]),
        .depth_i   (line_start),
        .normal_x_i(plane ? normal_x_q : '0),
        .normal_z_i(plane ? normal_z_q : '0),
        .slope_i   (plane ? slope_q[b] : TrigOne),
        .step_i    (wave_step_q),
        .done_o    (wave_done[b]),
        .line_o    (wave_line[b])
    );
  end

  // Register the steps and terms that pass between the engines and the exact
  // points, so that no wire runs from one sub-module to another through this
  // module alone. The engines then step one cycle late and the exact points
  // read terms one cycle old, which is safe because two steps are a pass apart.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      focus_step_q <= 1'b0;
      wave_step_q  <= 1'b0;
    end else begin
      focus_step_q <= focus_step;
      wave_step_q  <= wave_step;
    end
  end

  always_ff @(posedge clk_i) begin
    focus_x_q   <= focus_x;
    focus_z_q   <= focus_z;
    wave_line_q <= wave_line;
  end

  // Line timing
  logic [FrameWidth-1:0] base_partial_q;
  logic [FrameWidth-1:0] base_q;
  logic [FrameWidth-1:0] base_before_q;
  logic                  line_over_q;
  logic                  armed;
  logic [DepthWidth-1:0] segments_q;

  // Pass issue
  logic                  issue_valid_q;
  logic                  issue_wave_q;
  logic                  issue_origin_q;
  logic                  issue_init_q;
  logic                  issue_bank_q;
  logic [GroupWidth-1:0] issue_group_q;
  logic [ ElemWidth-1:0] issue_elem_q;
  logic [DepthWidth-1:0] issue_depth_q;
  logic                  issue_group_last;
  logic                  issue_last;
  logic [DepthWidth-1:0] passes_left_q;
  logic [FrameWidth-1:0] pass_frame_q;
  logic [DepthWidth-1:0] pass_depth_q;
  logic                  pass_bank_q;
  logic                  exact_busy;

  assign issue_group_last = issue_valid_q && issue_elem_q == ElemWidth'(NumElems - 1);
  assign issue_last = issue_group_last && issue_group_q == GroupWidth'(LaneBeams - 1);

  // Sequence the setup and the passes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      recip_start_q  <= 1'b0;
      cordic_start_q <= 1'b0;
      trig_beam_q    <= '0;
      trig_done_q    <= 1'b0;
      cos_q          <= '0;
      sin_q          <= '0;
      tilt_start_q   <= 1'b0;
      tilt_step_q    <= '0;
      tilt_done_q    <= 1'b0;
      normal_x_q     <= '0;
      normal_z_q     <= '0;
      slope_q        <= '0;
      focus_init_q   <= 1'b0;
      ratio_q        <= '0;
      base_partial_q <= '0;
      base_q         <= '0;
      base_before_q  <= '0;
      segments_q     <= '0;
      issue_valid_q  <= 1'b0;
      issue_wave_q   <= 1'b0;
      issue_origin_q <= 1'b0;
      issue_init_q   <= 1'b0;
      issue_bank_q   <= 1'b0;
      issue_group_q  <= '0;
      issue_elem_q   <= '0;
      issue_depth_q  <= '0;
      passes_left_q  <= '0;
      pass_frame_q   <= '0;
      pass_depth_q   <= '0;
      pass_bank_q    <= 1'b0;
    end else begin
      recip_start_q  <= 1'b0;
      cordic_start_q <= 1'b0;
      tilt_start_q   <= 1'b0;
      focus_init_q   <= 1'b0;

      // Settle the line base while the profile loads
      if (state_q == StLoad || state_q == StTrig) begin
        base_partial_q <= start_frame_q + FrameWidth'(latency);
        base_q         <= base_partial_q + FrameWidth'(line_start);
        base_before_q  <= base_q - 1'b1;
      end

      // Follow the wave slot with the pass's elements, and the source slot with a wave slot
      if (issue_wave_q) begin
        issue_origin_q <= 1'b0;
        if (!issue_origin_q) begin
          issue_wave_q  <= 1'b0;
          issue_valid_q <= 1'b1;
          issue_elem_q  <= '0;
        end
      end

      // Step the element counter of a running pass, and follow a group with the next one's wave slot
      if (issue_valid_q) begin
        issue_elem_q <= issue_elem_q + 1'b1;
        if (issue_group_last) begin
          issue_valid_q <= 1'b0;
        end
        if (issue_group_last && !issue_last) begin
          issue_wave_q  <= 1'b1;
          issue_group_q <= issue_group_q + 1'b1;
        end
      end

      case (state_q)
        StIdle: begin
          if (firing_i.valid) begin
            state_q <= StLoad;
          end
        end

        StLoad: begin
          if (load_done_i) begin
            state_q        <= StTrig;
            recip_start_q  <= 1'b1;
            cordic_start_q <= 1'b1;
            tilt_start_q   <= 1'b1;
            trig_beam_q    <= '0;
            trig_done_q    <= 1'b0;
            tilt_step_q    <= '0;
            tilt_done_q    <= 1'b0;
            segments_q     <= (line_count + DepthWidth'(15)) >> 4;
          end
        end

        StTrig: begin
          if (cordic_done && !cordic_start_q && !trig_done_q) begin
            cos_q[trig_beam_q] <= cordic_cos;
            sin_q[trig_beam_q] <= cordic_sin;
            if (trig_beam_q == BeamWidth'(NumBeams - 1)) begin
              trig_done_q <= 1'b1;
            end else begin
              trig_beam_q    <= trig_beam_q + 1'b1;
              cordic_start_q <= 1'b1;
            end
          end
          if (tilt_done && !tilt_start_q && !tilt_done_q) begin
            if (tilt_step_q == '0) begin
              normal_x_q <= tilt_sin;
              normal_z_q <= tilt_cos;
            end else begin
              slope_q[BeamWidth'(tilt_step_q-1'b1)] <= tilt_cos;
            end
            if (tilt_step_q == (BeamWidth + 1)'(NumBeams)) begin
              tilt_done_q <= 1'b1;
            end else begin
              tilt_step_q  <= tilt_step_q + 1'b1;
              tilt_start_q <= 1'b1;
            end
          end
          if (trig_done_q && tilt_done_q && recip_done && !recip_start_q) begin
            state_q      <= StFocus;
            focus_init_q <= 1'b1;
            ratio_q      <= RatioWidth'(scale) * RatioWidth'(fnum);
          end
        end

        StFocus: begin
          if (&focus_done && &wave_done && !focus_init_q) begin
            state_q        <= StPasses;
            issue_wave_q   <= 1'b1;
            issue_origin_q <= 1'b1;
            issue_init_q   <= 1'b1;
            issue_bank_q   <= 1'b0;
            issue_group_q  <= '0;
            issue_depth_q  <= line_start;
          end
        end

        StPasses: begin
          if (issue_last && issue_init_q) begin
            issue_wave_q  <= 1'b1;
            issue_init_q  <= 1'b0;
            issue_bank_q  <= 1'b0;
            issue_group_q <= '0;
            issue_depth_q <= line_start + DepthWidth'(16);
          end
          if (issue_last && !issue_init_q) begin
            state_q       <= StRun;
            passes_left_q <= segments_q - 1'b1;
            pass_frame_q  <= base_q - FrameWidth'(2);
            pass_depth_q  <= line_start + DepthWidth'(32);
            pass_bank_q   <= 1'b1;
          end
        end

        StRun: begin
          if (time_i.slot == '0 && time_i.frame == pass_frame_q && passes_left_q != '0) begin
            issue_wave_q  <= 1'b1;
            issue_init_q  <= 1'b0;
            issue_bank_q  <= pass_bank_q;
            issue_group_q <= '0;
            issue_depth_q <= pass_depth_q;
            passes_left_q <= passes_left_q - 1'b1;
            pass_frame_q  <= pass_frame_q + FrameWidth'(SegmentFrames);
            pass_depth_q  <= pass_depth_q + DepthWidth'(SegmentFrames);
            pass_bank_q   <= !pass_bank_q;
          end
          if (line_over_q && passes_left_q == '0 && !issue_valid_q && !issue_wave_q && !exact_busy) begin
            state_q <= StIdle;
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  // Exact points
  localparam int unsigned EntryWidth = $clog2(WindowEntries);

  logic                                   write_valid;
  logic                                   write_init;
  logic                                   write_bank;
  logic [GroupWidth-1:0]                  write_group;
  logic [ ElemWidth-1:0]                  write_elem;
  logic [ RootLanes-1:0][ AccumWidth-1:0] write_accum;
  logic [ RootLanes-1:0][  StepWidth-1:0] write_step;
  logic [ RootLanes-1:0][ EntryWidth-1:0] write_entry;
  logic [ RootLanes-1:0]                  write_enable;
  logic [ RootLanes-1:0]                  write_active;
  logic                                   pipeline_busy;
  logic                                   write_valid_q;
  logic                                   write_init_q;
  logic                                   write_bank_q;
  logic [GroupWidth-1:0]                  write_group_q;
  logic [ ElemWidth-1:0]                  write_elem_q;
  logic [ RootLanes-1:0][ AccumWidth-1:0] write_accum_q;
  logic [ RootLanes-1:0][  StepWidth-1:0] write_step_q;
  logic [ RootLanes-1:0][WeightWidth-1:0] write_weight_q;

  szb_dgen_exact #(
      .Cfg       (Cfg),
      .ScaleWidth(ScaleWidth),
      .RatioWidth(RatioWidth),
      .FocusWidth(FocusWidth),
      .AccumWidth(AccumWidth),
      .StepWidth (StepWidth),
      .RootLanes (RootLanes)
  ) u_exact (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .position_write_i(position_write_q),
      .position_addr_i (position_addr_q),
      .position_data_i (position_data_q),
      .issue_valid_i   (issue_valid_q),
      .issue_wave_i    (issue_wave_q),
      .issue_origin_i  (issue_origin_q),
      .issue_init_i    (issue_init_q),
      .issue_bank_i    (issue_bank_q),
      .issue_group_i   (issue_group_q),
      .issue_elem_i    (issue_elem_q),
      .issue_depth_i   (issue_depth_q),
      .scale_i         (scale),
      .ratio_i         (ratio_q),
      .enable_i        (enable),
      .origin_x_i      (origin_x),
      .offset_i        (offset),
      .wave_kind_i     (wave_kind),
      .source_i        ({source_z, source_x}),
      .wave_offset_i   (wave_offset),
      .wave_line_i     (wave_line_q),
      .wave_step_o     (wave_step),
      .focus_x_i       (focus_x_q),
      .focus_z_i       (focus_z_q),
      .focus_step_o    (focus_step),
      .busy_o          (pipeline_busy),
      .write_valid_o   (write_valid),
      .write_init_o    (write_init),
      .write_bank_o    (write_bank),
      .write_group_o   (write_group),
      .write_elem_o    (write_elem),
      .write_accum_o   (write_accum),
      .write_step_o    (write_step),
      .write_entry_o   (write_entry),
      .write_enable_o  (write_enable),
      .write_active_o  (write_active)
  );

  // Register the write bus on its way to the slices, in place of the stage
  // that the exact-point pipeline gave up, and look up the weights there
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_init_q  <= 1'b0;
      write_bank_q  <= 1'b0;
      write_group_q <= '0;
      write_elem_q  <= '0;
    end else begin
      write_valid_q <= write_valid;
      write_init_q  <= write_init;
      write_bank_q  <= write_bank;
      write_group_q <= write_group;
      write_elem_q  <= write_elem;
    end
  end

  always_ff @(posedge clk_i) begin
    write_accum_q <= write_accum;
    write_step_q  <= write_step;
  end

  for (genvar l = 0; l < RootLanes; l++) begin : g_weight
    logic [BeamWidth-1:0] weight_beam;
    assign weight_beam = BeamWidth'(RootLanes * write_group + l);

    always_ff @(posedge clk_i) begin
      if (write_enable[l] && write_active[l] && 3'(weight_beam) < beam_count_q) begin
        write_weight_q[l] <= window[write_entry[l]];
      end else begin
        write_weight_q[l] <= '0;
      end
    end
  end

  assign exact_busy = pipeline_busy || write_valid_q;

  // Schedule the records, one frame ahead
  logic signed [   FrameWidth-1:0] rel_q;
  logic        [   FrameWidth-1:0] ahead_q;
  szb_rec_e                        kind_next_q;
  szb_line_t                       line_next_q;
  logic                            advance_next_q;
  logic                            advance_bank_next_q;
  logic                            advance_q;
  logic                            advance_bank_q;
  logic                            load_bank_q;
  logic                            load_zero_q;
  logic                            load_q;
  logic        [ElemsPerSlice-1:0] advance_select_q;

  logic signed [   FrameWidth-1:0] count_before;

  assign armed        = state_q == StRun;
  assign count_before = signed'(FrameWidth'(line_count) - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_q               <= '0;
      ahead_q             <= '0;
      kind_next_q         <= RecIdle;
      line_next_q         <= '0;
      advance_next_q      <= 1'b0;
      advance_bank_next_q <= 1'b0;
      advance_q           <= 1'b0;
      advance_bank_q      <= 1'b0;
      load_bank_q         <= 1'b0;
      load_zero_q         <= 1'b1;
      load_q              <= 1'b0;
      advance_select_q    <= '0;
      line_over_q         <= 1'b0;
      dly_kind_o          <= RecIdle;
      dly_line_o          <= '0;
    end else begin
      load_q <= time_i.slot == SlotWidth'(SlotsPerFrame - 2);
      for (int j = 0; j < ElemsPerSlice; j++) begin
        advance_select_q[j] <= advance_q && time_i.slot == SlotWidth'(j);
      end

      if (firing_i.valid) begin
        line_over_q <= 1'b0;
      end

      // Slot 0: position of the next frame within the line
      if (time_i.slot == SlotWidth'(0)) begin
        rel_q <= time_i.frame - base_before_q;
      end

      // Slot 1: classify the next frame
      if (time_i.slot == SlotWidth'(1)) begin
        ahead_q             <= rel_q[FrameWidth-1] ? '0 : rel_q;
        advance_next_q      <= armed && !rel_q[FrameWidth-1] && rel_q < count_before;
        advance_bank_next_q <= rel_q[4];
        if (armed && (rel_q == -4)) begin
          kind_next_q <= RecPrime0;
        end else if (armed && (rel_q == -3)) begin
          kind_next_q <= RecPrime1;
        end else if (armed && (rel_q == -2)) begin
          kind_next_q <= RecPrime2;
        end else if (armed && (rel_q == -1)) begin
          kind_next_q <= RecPrime3;
        end else if (armed && !rel_q[FrameWidth-1] && rel_q < signed'(FrameWidth'(line_count))) begin
          kind_next_q <= RecSample;
        end else begin
          kind_next_q <= RecIdle;
        end
        if (armed && !rel_q[FrameWidth-1] && rel_q >= signed'(FrameWidth'(line_count))) begin
          line_over_q <= 1'b1;
        end
      end

      // Slot 2: line fields of the next record
      if (time_i.slot == SlotWidth'(2)) begin
        line_next_q.valid  <= kind_next_q != RecIdle;
        line_next_q.first  <= kind_next_q != RecIdle && ahead_q == '0;
        line_next_q.last   <= kind_next_q != RecIdle && ahead_q == FrameWidth'(line_count) - 1'b1;
        line_next_q.depth  <= line_start + DepthWidth'(ahead_q);
        line_next_q.newest <= base_q + ahead_q;
        load_bank_q        <= ahead_q[4];
        load_zero_q        <= kind_next_q == RecIdle;
      end

      // Slot 9: present the next record
      if (time_i.slot == SlotWidth'(SlotsPerFrame - 1)) begin
        dly_kind_o     <= kind_next_q;
        dly_line_o     <= line_next_q;
        advance_q      <= advance_next_q;
        advance_bank_q <= advance_bank_next_q;
      end
    end
  end

  // Interpolation slices
  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    szb_dgen_interp #(
        .NumBeams  (NumBeams),
        .RootLanes (RootLanes),
        .ElemWidth (ElemWidth),
        .SliceIndex(s),
        .AccumWidth(AccumWidth),
        .StepWidth (StepWidth)
    ) u_interp (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .write_valid_i (write_valid_q),
        .write_init_i  (write_init_q),
        .write_bank_i  (write_bank_q),
        .write_group_i (write_group_q),
        .write_elem_i  (write_elem_q),
        .write_accum_i (write_accum_q),
        .write_step_i  (write_step_q),
        .write_weight_i(write_weight_q),
        .advance_i     (advance_select_q),
        .advance_bank_i(advance_bank_q),
        .load_i        (load_q),
        .load_bank_i   (load_bank_q),
        .load_zero_i   (load_zero_q),
        .tap_o         (dly_tap_o[ElemsPerSlice*s+:ElemsPerSlice])
    );
  end

`ifndef SYNTHESIS
  // Assertions sample the asynchronous reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  // A firing arrives only while no line runs
  property p_firing_idle;
    @(posedge clk_i) disable iff (!rst_ni) firing_i.valid |-> state_q == StIdle;
  endproperty
  a_firing_idle :
  assert property (p_firing_idle);

  // Setup ends before the first record of the line
  property p_setup_in_time;
    @(posedge clk_i) disable iff (!rst_ni)
      (state_q == StFocus || state_q == StPasses) && time_i.slot == SlotWidth'(1)
      |-> rel_q < -signed'(FrameWidth'(PrimeFrames));
  endproperty
  a_setup_in_time :
  assert property (p_setup_in_time);

  // Segment 0 is written before its first priming record is loaded
  logic fill_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_done_q <= 1'b0;
    end else if (firing_i.valid) begin
      fill_done_q <= 1'b0;
    end else if (write_valid_q && !write_init_q && write_elem_q == ElemWidth'(NumElems - 1)
                 && write_group_q == GroupWidth'(LaneBeams - 1)) begin
      fill_done_q <= 1'b1;
    end
  end

  property p_prime_filled;
    @(posedge clk_i) disable iff (!rst_ni) load_q && kind_next_q == RecPrime0 |-> fill_done_q;
  endproperty
  a_prime_filled :
  assert property (p_prime_filled);

  // Exact-point deadline: every pass has filled its bank before a slice reads
  // the bank, and the bank holds the exact points of the segment read
  logic                                  write_first;
  logic                                  write_last;
  logic [           1:0]                 bank_ready_q;
  logic [           1:0][DepthWidth-1:0] bank_depth_q;
  logic [           1:0][DepthWidth-1:0] issued_depth_q;
  logic [DepthWidth-1:0]                 segment_depth;

  assign write_first = write_valid_q && !write_init_q && write_elem_q == '0 && write_group_q == '0;
  assign write_last = write_valid_q && !write_init_q && write_elem_q == ElemWidth'(NumElems - 1)
                      && write_group_q == GroupWidth'(LaneBeams - 1);
  assign segment_depth = line_start + DepthWidth'(ahead_q & ~FrameWidth'(SegmentFrames - 1))
                         + DepthWidth'(SegmentFrames);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_ready_q   <= '0;
      bank_depth_q   <= '0;
      issued_depth_q <= '0;
    end else begin
      if (issue_wave_q && !issue_origin_q && !issue_init_q && issue_group_q == '0) begin
        issued_depth_q[issue_bank_q] <= issue_depth_q;
      end
      if (write_first) begin
        bank_ready_q[write_bank_q] <= 1'b0;
        bank_depth_q[write_bank_q] <= issued_depth_q[write_bank_q];
      end
      if (write_last) begin
        bank_ready_q[write_bank_q] <= 1'b1;
      end
      if (firing_i.valid) begin
        bank_ready_q <= '0;
      end
    end
  end

  property p_deadline_load;
    @(posedge clk_i) disable iff (!rst_ni)
      load_q && !load_zero_q
      |-> bank_ready_q[load_bank_q] && bank_depth_q[load_bank_q] == segment_depth;
  endproperty
  a_deadline_load :
  assert property (p_deadline_load);

  property p_deadline_advance;
    @(posedge clk_i) disable iff (!rst_ni) advance_select_q != '0 |-> bank_ready_q[advance_bank_q];
  endproperty
  a_deadline_advance :
  assert property (p_deadline_advance);

  // Load done comes only after a firing
  property p_load_after_firing;
    @(posedge clk_i) disable iff (!rst_ni) load_done_i |-> state_q == StLoad;
  endproperty
  a_load_after_firing :
  assert property (p_load_after_firing);

  // Passes issue only after setup
  property p_pass_state;
    @(posedge clk_i) disable iff (!rst_ni)
      issue_valid_q |-> state_q == StPasses || state_q == StRun;
  endproperty
  a_pass_state :
  assert property (p_pass_state);

  // The transmit constants are in place at every wave slot
  property p_wave_ready;
    @(posedge clk_i) disable iff (!rst_ni) issue_wave_q |-> &wave_done && tilt_done_q;
  endproperty
  a_wave_ready :
  assert property (p_wave_ready);

  // A running line's first wave slot takes slot 1, and its elements follow from slot 2
  property p_wave_slot;
    @(posedge clk_i) disable iff (!rst_ni)
      issue_wave_q && issue_group_q == '0 && state_q == StRun |-> time_i.slot == SlotWidth'(1);
  endproperty
  a_wave_slot :
  assert property (p_wave_slot);

  // The exact points read the registered focal points and transmit terms only
  // once these have caught up with the engines
  property p_copies_settled;
    @(posedge clk_i) disable iff (!rst_ni)
      (focus_step |-> focus_x_q == focus_x && focus_z_q == focus_z)
      and (wave_step |-> wave_line_q == wave_line);
  endproperty
  a_copies_settled :
  assert property (p_copies_settled);

  // Slot numbers stay inside the frame
  property p_slot_range;
    @(posedge clk_i) disable iff (!rst_ni) time_i.slot < SlotWidth'(SlotsPerFrame);
  endproperty
  a_slot_range :
  assert property (p_slot_range);
`endif

endmodule
