// Exact point pipeline

module szb_dgen_exact #(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull,
    parameter int unsigned ScaleWidth = 27,
    parameter int unsigned RatioWidth = 35,
    parameter int unsigned FocusWidth = 48,
    parameter int unsigned AccumWidth = 28,
    parameter int unsigned StepWidth = 16,
    parameter int unsigned RootLanes = Cfg.NumBeams,
    localparam int unsigned NumBeams = Cfg.NumBeams,
    localparam int unsigned LaneBeams = Cfg.NumBeams / RootLanes,
    localparam int unsigned GroupWidth = LaneBeams > 1 ? $clog2(LaneBeams) : 1,
    localparam int unsigned NumElems = Cfg.NumChannels,
    localparam int unsigned ElemWidth = $clog2(Cfg.NumChannels),
    localparam int unsigned IndexWidth = $clog2(szb_pkg::WindowEntries),
    localparam int unsigned DepthWidth = szb_pkg::DepthWidth
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                position_write_i,
    input  logic               [ ElemWidth-1:0]                 position_addr_i,
    input  logic               [          31:0]                 position_data_i,
    input  logic                                                issue_valid_i,
    input  logic                                                issue_wave_i,
    input  logic                                                issue_origin_i,
    input  logic                                                issue_init_i,
    input  logic                                                issue_bank_i,
    input  logic               [GroupWidth-1:0]                 issue_group_i,
    input  logic               [ ElemWidth-1:0]                 issue_elem_i,
    input  logic               [DepthWidth-1:0]                 issue_depth_i,
    input  logic               [ScaleWidth-1:0]                 scale_i,
    input  logic               [RatioWidth-1:0]                 ratio_i,
    input  logic               [  NumElems-1:0]                 enable_i,
    input  logic               [  NumBeams-1:0][          15:0] origin_x_i,
    input  logic               [  NumBeams-1:0][          23:0] offset_i,
    input  szb_pkg::szb_wave_e                                  wave_kind_i,
    input  logic               [          31:0]                 source_i,
    input  logic               [          23:0]                 wave_offset_i,
    input  logic               [  NumBeams-1:0][          27:0] wave_line_i,
    output logic                                                wave_step_o,
    input  logic               [  NumBeams-1:0][FocusWidth-1:0] focus_x_i,
    input  logic               [  NumBeams-1:0][FocusWidth-1:0] focus_z_i,
    output logic                                                focus_step_o,
    output logic                                                busy_o,
    output logic                                                write_valid_o,
    output logic                                                write_init_o,
    output logic                                                write_bank_o,
    output logic               [GroupWidth-1:0]                 write_group_o,
    output logic               [ ElemWidth-1:0]                 write_elem_o,
    output logic               [ RootLanes-1:0][AccumWidth-1:0] write_accum_o,
    output logic               [ RootLanes-1:0][ StepWidth-1:0] write_step_o,
    output logic               [ RootLanes-1:0][IndexWidth-1:0] write_entry_o,
    output logic               [ RootLanes-1:0]                 write_enable_o,
    output logic               [ RootLanes-1:0]                 write_active_o
);

  import szb_pkg::*;

  localparam int unsigned PosWidth = 16;
  localparam int unsigned TermWidth = 28;
  localparam int unsigned MagWidth = TermWidth - 1;
  localparam int unsigned SquareWidth = 2 * MagWidth;
  localparam int unsigned RootWidth = SquareWidth / 2;
  localparam int unsigned ScaleLowWidth = 14;
  localparam int unsigned HalfWidth = 14;
  localparam int unsigned ProductWidth = RatioWidth + PosWidth;
  // The smallest divisor step is the half-width times 2^28, so the quotient
  // never depends on the low 28 bits of the product
  localparam int unsigned RestShift = 28;
  localparam int unsigned RestWidth = ProductWidth - RestShift;
  localparam int unsigned HistoryDepth = NumElems * LaneBeams;
  localparam int unsigned HistoryWidth = $clog2(HistoryDepth);
  localparam int unsigned BeamWidth = NumBeams > 1 ? $clog2(NumBeams) : 1;
  // Half a phase step in 1/256 sample, so that the phase bits of E round to 1/64
  localparam int unsigned PhaseRound = 2;

  // Stage numbers, counted from the issue cycle
  localparam int unsigned StageTerm = 2;
  localparam int unsigned StageSnap = 2;
  localparam int unsigned StageDiff = 3;
  localparam int unsigned StageSum = 7;
  localparam int unsigned StageRoot = StageSum + 1 + RootWidth;
  localparam int unsigned StageDelay = StageRoot + 2;
  localparam int unsigned Latency = StageDelay + 1;
  localparam int unsigned ApertureStages = 11;
  localparam int unsigned StageAperture = Latency - ApertureStages;
  localparam int unsigned StageLook = 4 + IndexWidth;

  // A wave slot carries the virtual source instead of an element and takes
  // the transmit term of its beam group; with origin set it takes k |v| instead
  typedef struct packed {
    logic                  valid;
    logic                  wave;
    logic                  origin;
    logic                  init;
    logic                  bank;
    logic [GroupWidth-1:0] group;
    logic [ElemWidth-1:0]  elem;
    logic [DepthWidth-1:0] depth;
  } side_t;

  // Beam of a lane's group, and the history entry of an element and group
  function automatic logic [BeamWidth-1:0] beam_of(logic [GroupWidth-1:0] group, int unsigned lane);
    return BeamWidth'(RootLanes * group + lane);
  endfunction

  function automatic logic [HistoryWidth-1:0] history_of(logic [GroupWidth-1:0] group,
                                                         logic [ElemWidth-1:0] elem);
    return HistoryWidth'(NumElems * group + elem);
  endfunction

  side_t side_issue;
  side_t side_q[1:Latency];

  // Carry the pass context beside the data
  assign side_issue = '{
          valid: issue_valid_i,
          wave: issue_wave_i,
          origin: issue_origin_i,
          init: issue_init_i,
          bank: issue_bank_i,
          group: issue_group_i,
          elem: issue_elem_i,
          depth: issue_depth_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 1; i <= Latency; i++) begin
        side_q[i] <= '0;
      end
    end else begin
      side_q[1] <= side_issue;
      for (int i = 2; i <= Latency; i++) begin
        side_q[i] <= side_q[i-1];
      end
    end
  end

  // Hold the firing constants that the multipliers take, so that each
  // multiply starts at a register of this module
  logic [ScaleWidth-1:0] scale_q;
  logic [RatioWidth-1:0] ratio_q;
  logic [          31:0] virtual_source_q;

  always_ff @(posedge clk_i) begin
    scale_q          <= scale_i;
    ratio_q          <= ratio_i;
    virtual_source_q <= source_i;
  end

  // Read the element position
  logic [31:0] position;

  szb_ram_1p #(
      .Depth(NumElems),
      .Width(32)
  ) u_position (
      .clk_i  (clk_i),
      .req_i  (issue_valid_i || position_write_i),
      .we_i   (position_write_i),
      .addr_i (position_write_i ? position_addr_i : issue_elem_i),
      .wdata_i(position_data_i),
      .rdata_o(position)
  );

  logic signed [PosWidth-1:0] element_x;
  logic signed [PosWidth-1:0] element_z;
  assign element_x = side_q[1].wave ? virtual_source_q[15:0] : position[15:0];
  assign element_z = side_q[1].wave ? virtual_source_q[31:16] : position[31:16];

  // Multiply k by the element position in two halves
  logic signed [           PosWidth+ScaleLowWidth:0] low_x_q;
  logic signed [           PosWidth+ScaleLowWidth:0] low_z_q;
  logic signed [PosWidth+ScaleWidth-ScaleLowWidth:0] high_x_q;
  logic signed [PosWidth+ScaleWidth-ScaleLowWidth:0] high_z_q;
  logic signed [              PosWidth+ScaleWidth:0] full_x;
  logic signed [              PosWidth+ScaleWidth:0] full_z;
  logic signed [                      TermWidth-1:0] term_x_q;
  logic signed [                      TermWidth-1:0] term_z_q;
  logic                                              enable_q;

  always_ff @(posedge clk_i) begin
    low_x_q  <= $signed({1'b0, scale_q[ScaleLowWidth-1:0]}) * element_x;
    low_z_q  <= $signed({1'b0, scale_q[ScaleLowWidth-1:0]}) * element_z;
    high_x_q <= $signed({1'b0, scale_q[ScaleWidth-1:ScaleLowWidth]}) * element_x;
    high_z_q <= $signed({1'b0, scale_q[ScaleWidth-1:ScaleLowWidth]}) * element_z;
    enable_q <= enable_i[side_q[1].elem];
  end

  localparam int unsigned FullWidth = PosWidth + ScaleWidth + 1;

  assign full_x = (FullWidth'(high_x_q) <<< ScaleLowWidth) + FullWidth'(low_x_q);
  assign full_z = (FullWidth'(high_z_q) <<< ScaleLowWidth) + FullWidth'(low_z_q);

  always_ff @(posedge clk_i) begin
    term_x_q <= TermWidth'(full_x >>> 20);
    term_z_q <= TermWidth'(full_z >>> 20);
  end

  // Snapshot the focal points when a pass reaches the difference stage
  logic [NumBeams-1:0][TermWidth-1:0] snap_x_q;
  logic [NumBeams-1:0][TermWidth-1:0] snap_z_q;

  assign focus_step_o = side_q[StageSnap].wave && !side_q[StageSnap].origin
                        && side_q[StageSnap].group == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_x_q <= '0;
      snap_z_q <= '0;
    end else if (focus_step_o) begin
      for (int b = 0; b < NumBeams; b++) begin
        snap_x_q[b] <= TermWidth'(signed'(focus_x_i[b]) >>> 20);
        snap_z_q[b] <= TermWidth'(signed'(focus_z_i[b]) >>> 20);
      end
    end
  end

  // Delay the lateral position to the aperture stages
  localparam int unsigned XDelay = StageAperture - StageTerm;
  logic signed [PosWidth-1:0] late_x_q     [XDelay+1];
  logic                       late_enable_q[XDelay+1];

  always_ff @(posedge clk_i) begin
    late_x_q[0] <= element_x;
    for (int i = 1; i <= XDelay; i++) begin
      late_x_q[i] <= late_x_q[i-1];
    end
  end

  always_comb begin
    late_enable_q[0] = enable_q;
  end

  for (genvar i = 0; i < XDelay; i++) begin : g_late
    always_ff @(posedge clk_i) begin
      late_enable_q[i+1] <= late_enable_q[i];
    end
  end

  // Square-root lanes, lane l taking beams l, l + RootLanes and so on in turn
  logic [RootLanes-1:0] root_valid;

  for (genvar l = 0; l < RootLanes; l++) begin : g_lane
    logic        [             BeamWidth-1:0] diff_beam;
    logic        [             BeamWidth-1:0] offset_beam;
    logic        [             BeamWidth-1:0] aperture_beam;
    logic signed [             TermWidth-1:0] diff_x_q;
    logic signed [             TermWidth-1:0] diff_z_q;
    logic        [              MagWidth-1:0] mag_x_q;
    logic        [              MagWidth-1:0] mag_z_q;
    logic        [2*(MagWidth-HalfWidth)-1:0] high_sq_x_q;
    logic        [2*(MagWidth-HalfWidth)-1:0] high_sq_z_q;
    logic        [              MagWidth-1:0] cross_x_q;
    logic        [              MagWidth-1:0] cross_z_q;
    logic        [           2*HalfWidth-1:0] low_sq_x_q;
    logic        [           2*HalfWidth-1:0] low_sq_z_q;
    logic        [           SquareWidth-1:0] square_x_q;
    logic        [           SquareWidth-1:0] square_z_q;
    logic        [           SquareWidth-1:0] radicand_q;
    logic        [             RootWidth-1:0] root;
    logic                                     unused_root_busy;
    logic                                     unused_root_tag;
    logic        [             TermWidth-1:0] line_q           [LaneBeams];
    logic        [             TermWidth-1:0] source_q;
    logic        [             TermWidth-1:0] tau_q;
    // The low four bits of the sum fall below the rounding
    /* verilator lint_off UNUSEDSIGNAL */
    logic        [             TermWidth-1:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    logic        [                      23:0] distance_q;
    logic        [                      23:0] delay_q;
    logic        [             StepWidth-1:0] previous;
    logic        [            AccumWidth-1:0] accum_q;
    logic signed [             StepWidth-1:0] step_q;

    // Name the beam of each stage's group
    assign diff_beam     = beam_of(side_q[StageDiff].group, l);
    assign offset_beam   = beam_of(side_q[StageRoot+1].group, l);
    assign aperture_beam = beam_of(side_q[StageAperture].group, l);

    // Subtract the element term from the focal point, or from zero for k |v|
    logic signed [TermWidth-1:0] from_x;
    logic signed [TermWidth-1:0] from_z;
    assign from_x = side_q[StageDiff].origin ? '0 : snap_x_q[diff_beam];
    assign from_z = side_q[StageDiff].origin ? '0 : snap_z_q[diff_beam];

    always_ff @(posedge clk_i) begin
      diff_x_q <= from_x - term_x_q;
      diff_z_q <= from_z - term_z_q;
    end

    // Take magnitudes
    always_ff @(posedge clk_i) begin
      mag_x_q <= MagWidth'(diff_x_q[TermWidth-1] ? -diff_x_q : diff_x_q);
      mag_z_q <= MagWidth'(diff_z_q[TermWidth-1] ? -diff_z_q : diff_z_q);
    end

    // Square in halves
    always_ff @(posedge clk_i) begin
      high_sq_x_q <= mag_x_q[MagWidth-1:HalfWidth] * mag_x_q[MagWidth-1:HalfWidth];
      high_sq_z_q <= mag_z_q[MagWidth-1:HalfWidth] * mag_z_q[MagWidth-1:HalfWidth];
      cross_x_q   <= mag_x_q[MagWidth-1:HalfWidth] * mag_x_q[HalfWidth-1:0];
      cross_z_q   <= mag_z_q[MagWidth-1:HalfWidth] * mag_z_q[HalfWidth-1:0];
      low_sq_x_q  <= mag_x_q[HalfWidth-1:0] * mag_x_q[HalfWidth-1:0];
      low_sq_z_q  <= mag_z_q[HalfWidth-1:0] * mag_z_q[HalfWidth-1:0];
    end

    always_ff @(posedge clk_i) begin
      square_x_q <= {high_sq_x_q, low_sq_x_q} + (SquareWidth'(cross_x_q) << (HalfWidth + 1));
      square_z_q <= {high_sq_z_q, low_sq_z_q} + (SquareWidth'(cross_z_q) << (HalfWidth + 1));
    end

    always_ff @(posedge clk_i) begin
      radicand_q <= square_x_q + square_z_q;
    end

    szb_sqrt #(
        .RootWidth(RootWidth)
    ) u_sqrt (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .valid_i   (side_q[StageSum+1].valid || side_q[StageSum+1].wave),
        .radicand_i(radicand_q),
        .tag_i     (1'b0),
        .busy_o    (unused_root_busy),
        .valid_o   (root_valid[l]),
        .root_o    (root),
        .tag_o     (unused_root_tag)
    );

    // Take the plane or focused terms of every group one stage ahead of the first wave slot's root
    for (genvar g = 0; g < LaneBeams; g++) begin : g_line
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          line_q[g] <= '0;
        end else if (wave_step_o) begin
          line_q[g] <= wave_line_i[g*RootLanes+l];
        end
      end
    end

    // Keep k |v| less the rounding 8, and the transmit term of the group
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        source_q <= '0;
        tau_q    <= '0;
      end else if (side_q[StageRoot].wave && side_q[StageRoot].origin) begin
        source_q <= TermWidth'(root) - TermWidth'(8);
      end else if (side_q[StageRoot].wave) begin
        tau_q <= wave_kind_i == WaveDiverging ? TermWidth'(root) - source_q
                 : line_q[side_q[StageRoot].group];
      end
    end

    // Round once to 8 fraction bits and add both offsets
    assign total = TermWidth'(root) + tau_q;

    always_ff @(posedge clk_i) begin
      distance_q <= total[TermWidth-1:4];
      delay_q    <= distance_q + offset_i[offset_beam][23:0] + wave_offset_i;
    end

    // Keep the previous exact point of each element and group for the segment step
    szb_ram_1r1w #(
        .Depth(HistoryDepth),
        .Width(StepWidth)
    ) u_previous (
        .clk_i  (clk_i),
        .we_i   (side_q[StageDelay].valid),
        .waddr_i(history_of(side_q[StageDelay].group, side_q[StageDelay].elem)),
        .wdata_i(delay_q[StepWidth-1:0]),
        .re_i   (side_q[StageDelay-1].valid),
        .raddr_i(history_of(side_q[StageDelay-1].group, side_q[StageDelay-1].elem)),
        .rdata_o(previous)
    );

    always_ff @(posedge clk_i) begin
      step_q  <= delay_q[StepWidth-1:0] - previous;
      accum_q <= {delay_q[AccumWidth-5:0] + (AccumWidth - 4)'(PhaseRound), 4'b0000};
    end

    assign write_accum_o[l] = accum_q;
    assign write_step_o[l]  = step_q;

    // Aperture distance and its product with k times the F-number
    logic signed [                PosWidth:0] lateral_q;
    logic        [              PosWidth-1:0] distance_a_q;
    logic        [            DepthWidth-1:0] span_q         [StageLook+1];
    logic                                     shallow_q      [StageLook+1];
    logic        [                      31:0] product_low_q;
    logic        [                      31:0] product_mid_q;
    logic        [RatioWidth-32+PosWidth-1:0] product_high_q;
    logic        [          ProductWidth-1:0] product_q;
    logic                                     zero_q         [StageLook+1];
    logic                                     enable_a_q     [StageLook+1];
    logic        [             RestWidth-1:0] rest_q         [StageLook+1];
    logic        [            IndexWidth-1:0] index_q        [StageLook+1];
    logic                                     inside_q       [StageLook+1];
    logic                                     full_q         [StageLook+1];

    always_ff @(posedge clk_i) begin
      lateral_q <= (PosWidth + 1)'(late_x_q[XDelay])
                   - (PosWidth + 1)'(signed'(origin_x_i[aperture_beam]));
      span_q[0] <= side_q[StageAperture].depth - DepthWidth'(32);
      shallow_q[0] <= side_q[StageAperture].depth <= DepthWidth'(32);
      enable_a_q[0] <= late_enable_q[XDelay];
    end

    always_ff @(posedge clk_i) begin
      distance_a_q <= PosWidth'(lateral_q[PosWidth] ? -lateral_q : lateral_q);
      span_q[1] <= span_q[0];
      shallow_q[1] <= shallow_q[0];
      enable_a_q[1] <= enable_a_q[0];
    end

    always_ff @(posedge clk_i) begin
      product_low_q <= ratio_q[15:0] * distance_a_q;
      product_mid_q <= ratio_q[31:16] * distance_a_q;
      product_high_q <= ratio_q[RatioWidth-1:32] * distance_a_q;
      zero_q[2] <= distance_a_q == '0;
      span_q[2] <= span_q[1];
      shallow_q[2] <= shallow_q[1];
      enable_a_q[2] <= enable_a_q[1];
    end

    always_ff @(posedge clk_i) begin
      product_q <= {product_high_q, product_low_q} + (ProductWidth'(product_mid_q) << 16);
      zero_q[3] <= zero_q[2];
      span_q[3] <= span_q[2];
      shallow_q[3] <= shallow_q[2];
      enable_a_q[3] <= enable_a_q[2];
    end

    // Compare against the whole half-width first
    logic [ProductWidth:0] bound;
    assign bound = (ProductWidth + 1)'(span_q[3]) << 34;

    always_ff @(posedge clk_i) begin
      inside_q[4] <= {1'b0, product_q} <= bound;
      full_q[4] <= {1'b0, product_q} >= bound;
      rest_q[4] <= product_q[ProductWidth-1:RestShift];
      index_q[4] <= '0;
      zero_q[4] <= zero_q[3];
      span_q[4] <= span_q[3];
      shallow_q[4] <= shallow_q[3];
      enable_a_q[4] <= enable_a_q[3];
    end

    // Divide by the half-width, one quotient bit per stage
    for (genvar i = 0; i < IndexWidth; i++) begin : g_divide
      localparam int unsigned S = 4 + i;
      localparam int unsigned Shift = IndexWidth - 1 - i;
      logic [RestWidth:0] divisor;
      logic [RestWidth:0] remainder;
      assign divisor   = (RestWidth + 1)'(span_q[S]) << Shift;
      assign remainder = {1'b0, rest_q[S]} - divisor;

      always_ff @(posedge clk_i) begin
        if (!remainder[RestWidth]) begin
          rest_q[S+1]  <= remainder[RestWidth-1:0];
          index_q[S+1] <= index_q[S] | IndexWidth'(1 << (IndexWidth - 1 - i));
        end else begin
          rest_q[S+1]  <= rest_q[S];
          index_q[S+1] <= index_q[S];
        end
        inside_q[S+1] <= inside_q[S];
        full_q[S+1] <= full_q[S];
        zero_q[S+1] <= zero_q[S];
        span_q[S+1] <= span_q[S];
        shallow_q[S+1] <= shallow_q[S];
        enable_a_q[S+1] <= enable_a_q[S];
      end
    end

    // Name the window entry, which szb_dgen looks up beside the window
    assign write_enable_o[l] = enable_a_q[StageLook];
    assign write_active_o[l] = shallow_q[StageLook] ? zero_q[StageLook] : inside_q[StageLook];
    assign write_entry_o[l] = shallow_q[StageLook] ? '0 : full_q[StageLook] ? '1 : index_q[StageLook];
  end

  // Step the plane or focused term as the pass's first wave slot reads it
  assign wave_step_o   = side_q[StageRoot-1].wave && !side_q[StageRoot-1].origin
                         && side_q[StageRoot-1].group == '0;

  // Drive the write bus
  assign write_valid_o = side_q[Latency].valid;
  assign write_init_o = side_q[Latency].init;
  assign write_bank_o = side_q[Latency].bank;
  assign write_group_o = side_q[Latency].group;
  assign write_elem_o = side_q[Latency].elem;

  always_comb begin
    busy_o = 1'b0;
    for (int i = 1; i <= Latency; i++) begin
      busy_o = busy_o || side_q[i].valid || side_q[i].wave;
    end
  end

`ifndef SYNTHESIS
  // Assertions sample the asynchronous reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  // A pass takes one wave slot and the elements of each group. Its last
  // write must land before the load in slot 9 that ends the segment ahead of
  // its own, and it starts in slot 1 two frames before that segment. The
  // write bus takes one more register in szb_dgen on its way to the slices.
  localparam int unsigned PassCycles = LaneBeams * (NumElems + 1);
  localparam int unsigned PassWindow = (SegmentFrames + 2) * SlotsPerFrame - 2;
  localparam int unsigned WriteLatency = Latency + 1;

  initial begin
    assert (Latency >= 20 && Latency <= 53)
    else $fatal(1, "szb_dgen_exact latency %0d breaks the pass schedule", Latency);
    assert (StageAperture > StageTerm + 1)
    else $fatal(1, "szb_dgen_exact aperture stages start too early");
    assert (RootLanes >= 1 && NumBeams % RootLanes == 0)
    else $fatal(1, "szb_dgen_exact %0d lanes do not share %0d beams evenly", RootLanes, NumBeams);
    assert (PassCycles + WriteLatency <= PassWindow)
    else
      $fatal(
          1,
          "szb_dgen_exact pass of %0d cycles and latency %0d miss the deadline of %0d cycles",
          PassCycles,
          WriteLatency,
          PassWindow
      );
  end

  // Every lane's root stays in step with the pass context
  property p_root_aligned;
    @(posedge clk_i) disable iff (!rst_ni)
      root_valid == {RootLanes{side_q[StageRoot].valid || side_q[StageRoot].wave}};
  endproperty
  a_root_aligned :
  assert property (p_root_aligned);

  // Groups name the beams a lane serves
  property p_group_range;
    @(posedge clk_i) disable iff (!rst_ni)
      issue_valid_i || issue_wave_i |-> int'(issue_group_i) < LaneBeams;
  endproperty
  a_group_range :
  assert property (p_group_range);

  // A wave slot takes a lane cycle that no element uses
  property p_wave_alone;
    @(posedge clk_i) disable iff (!rst_ni) !(issue_valid_i && issue_wave_i);
  endproperty
  a_wave_alone :
  assert property (p_wave_alone);

  property p_origin_wave;
    @(posedge clk_i) disable iff (!rst_ni) issue_origin_i |-> issue_wave_i && issue_group_i == '0;
  endproperty
  a_origin_wave :
  assert property (p_origin_wave);

  // Every group starts right after its own wave slot, and the source slot comes right before one
  property p_wave_leads;
    @(posedge clk_i) disable iff (!rst_ni) issue_valid_i && issue_elem_i == '0 |-> $past(
        issue_wave_i && !issue_origin_i
    ) && $past(
        issue_group_i
    ) == issue_group_i;
  endproperty
  a_wave_leads :
  assert property (p_wave_leads);

  // Groups follow one another without a gap, each after its predecessor's last element
  property p_group_order;
    @(posedge clk_i) disable iff (!rst_ni)
      issue_wave_i && !issue_origin_i && issue_group_i != '0
      |-> $past(
        issue_valid_i && issue_elem_i == ElemWidth'(NumElems - 1)
    ) && $past(
        issue_group_i
    ) == issue_group_i - 1'b1;
  endproperty
  a_group_order :
  assert property (p_group_order);

  property p_source_first;
    @(posedge clk_i) disable iff (!rst_ni)
      issue_wave_i && issue_origin_i |=> issue_wave_i && !issue_origin_i;
  endproperty
  a_source_first :
  assert property (p_source_first);

  // The transmit term changes only between groups: element 0 meets the
  // distance stage right behind its group's wave slot, and the others right
  // behind their predecessor of the same group
  property p_tau_first;
    @(posedge clk_i) disable iff (!rst_ni)
      side_q[StageRoot].valid && side_q[StageRoot].elem == '0
      |-> side_q[StageRoot+1].wave && !side_q[StageRoot+1].origin
          && side_q[StageRoot+1].group == side_q[StageRoot].group;
  endproperty
  a_tau_first :
  assert property (p_tau_first);

  property p_tau_held;
    @(posedge clk_i) disable iff (!rst_ni)
      side_q[StageRoot].valid && side_q[StageRoot].elem != '0
      |-> side_q[StageRoot+1].valid && side_q[StageRoot+1].elem == side_q[StageRoot].elem - 1'b1
          && side_q[StageRoot+1].group == side_q[StageRoot].group;
  endproperty
  a_tau_held :
  assert property (p_tau_held);

  // The firing constants held at the inputs stay still while a pass runs
  property p_constants_still;
    @(posedge clk_i) disable iff (!rst_ni) busy_o |-> $stable(
        scale_i
    ) && $stable(
        ratio_i
    ) && $stable(
        source_i
    );
  endproperty
  a_constants_still :
  assert property (p_constants_still);

  // Loads never meet a pass on the position RAM
  property p_position_port;
    @(posedge clk_i) disable iff (!rst_ni) !(position_write_i && issue_valid_i);
  endproperty
  a_position_port :
  assert property (p_position_port);

  // Segment steps stay within the geometric bound of the wave kind: the
  // transmit term grows by 0 to 1 sample per sample of range for a plane wave
  // and by -1 to 1 for a diverging wave
  logic signed [StepWidth-1:0] step_low;
  always_comb begin
    case (wave_kind_i)
      WaveFocused: step_low = -StepWidth'(2);
      WavePlane: step_low = -StepWidth'(2050);
      default: step_low = -StepWidth'(4098);
    endcase
  end

  for (genvar l = 0; l < RootLanes; l++) begin : g_step_check
    logic signed [StepWidth-1:0] step;
    assign step = write_step_o[l];

    property p_step_range;
      @(posedge clk_i) disable iff (!rst_ni)
        write_valid_o && !write_init_o |-> step >= step_low && step <= 4098;
    endproperty
    a_step_range :
    assert property (p_step_range);
  end
`endif

endmodule
