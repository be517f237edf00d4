// Beam summation and gain

module szb_sum #(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull,
    localparam int unsigned NumSlices = Cfg.NumChannels / szb_pkg::ElemsPerSlice
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    // The sample schedule needs no time base here
    /* verilator lint_off UNUSEDSIGNAL */
    input szb_pkg::szb_time_t   time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // The transmit profile of the firing is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input szb_pkg::szb_firing_t firing_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input szb_pkg::szb_load_t   load_i,
    input logic                 load_done_i,

    input logic part_valid_i,
    // Only the position flags and the depth of the line record are used
    /* verilator lint_off UNUSEDSIGNAL */
    input szb_pkg::szb_line_t part_line_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic signed [NumSlices-1:0][Cfg.NumBeams-1:0][szb_pkg::PartialWidth-1:0] part_sum_i,
    input logic [Cfg.NumBeams-1:0] part_delay_range_i,
    input logic part_rx_error_i,
    input logic [1:0] tx_flags_i,

    // Cascade
    input  szb_pkg::szb_role_e    role_i,
    input  logic                  casc_flag_i,
    output szb_pkg::szb_casc_sum_t casc_sum_o,
    output szb_pkg::szb_casc_sum_t casc_key_o,
    input  szb_pkg::szb_casc_leaf_t casc_leaf_i,

    output szb_pkg::szb_beam_t [Cfg.NumBeams-1:0] beam_o,
    output logic                                  sat_o
);

  import szb_pkg::*;

  localparam int unsigned NumBeams = Cfg.NumBeams;
  localparam int unsigned TreeLevels = (NumSlices > 1) ? $clog2(NumSlices) : 0;
  localparam int unsigned TreeWidth = PartialWidth + TreeLevels;
  localparam int unsigned GainIndexWidth = $clog2(GainPoints);
  localparam int unsigned GainFracWidth = 8;
  localparam int unsigned GainStepWidth = GainWidth + 1;
  localparam int unsigned GainProductWidth = GainStepWidth + GainFracWidth + 1;
  localparam int unsigned ScaledWidth = BeamSumWidth + GainWidth + 1;
  localparam int unsigned GainFraction = 12;
  localparam int unsigned RoundedWidth = ScaledWidth - GainFraction;
  localparam logic [LoadAddrWidth-1:0] CountAddr = LoadAddrWidth'(LoadRxBase + RxWordDepth);
  localparam logic [LoadAddrWidth-1:0] ShiftAddr = LoadAddrWidth'(LoadRxBase + RxWordLatency);
  localparam logic [LoadAddrWidth-1:0] GainAddr = LoadAddrWidth'(LoadRxBase + RxWordGain);
  localparam logic [LoadAddrWidth-1:0] GainLastAddr = GainAddr + LoadAddrWidth'(GainPoints / 2 - 1);

  // Stage numbers, counted from the partials. A root registers the leaf sums
  // before it adds them in the saturation stage, so it asks for them three
  // cycles before its tree sum is ready. Where the tree is too shallow for
  // that, a root holds its partials for RootDelay cycles, which lengthens only
  // the root's line latency.
  localparam int unsigned KeyLead = CascMatchLatency + 1;
  localparam int unsigned RootDelay = (TreeLevels > KeyLead) ? 0 : KeyLead + 1 - TreeLevels;
  localparam int unsigned KeyCycle = TreeLevels + RootDelay - KeyLead;
  localparam int unsigned SatStage = TreeLevels + 1;
  localparam int unsigned GainStage = 3;
  localparam int unsigned ScaleStage = ((SatStage > GainStage) ? SatStage : GainStage) + 1;
  localparam int unsigned RoundStage = ScaleStage + 1;
  localparam int unsigned OutStage = RoundStage + 1;

  localparam int unsigned TotalWidth =
      ((TreeWidth > CascSumWidth) ? TreeWidth : CascSumWidth) + 1;
  localparam logic signed [TotalWidth-1:0] SumMax = TotalWidth'((1 << (BeamSumWidth - 1)) - 1);
  localparam logic signed [TotalWidth-1:0] SumMin = -TotalWidth'(1 << (BeamSumWidth - 1));
  localparam logic signed [RoundedWidth-1:0] RfMax = RoundedWidth'((1 << (RfWidth - 1)) - 1);
  localparam logic signed [RoundedWidth-1:0] RfMin = -RoundedWidth'(1 << (RfWidth - 1));

  logic [OutStage-1:0] stage_q;
  logic [OutStage:0] stage;

  // Firing, count and gain curve of the lines that follow
  logic [31:0] firing_number_q;
  logic [FrameWidth-1:0] start_frame_q;
  logic [LineIndexWidth-1:0] line_index_q;
  logic [2:0] beam_count_q;
  logic [ProfileIndexWidth-1:0] rx_profile_q;
  logic bank_q;
  logic [DepthWidth-1:0] count_q;
  szb_cpos_e cpos_q;
  logic [ShiftWidth-1:0] shift_q;
  logic [GainWidth-1:0] gain_curve_q[GainPoints];
  logic loading_q;

  // Line record of the sample in flight
  logic line_first_q;
  logic line_last_q;
  logic [DepthWidth-1:0] depth_q;
  logic [NumBeams-1:0] range_q;
  logic rx_error_q;

  // Cascade role and the flags it adds
  logic is_root;
  logic is_leaf;
  logic casc_flag;
  logic [NumBeams-1:0] beam_valid;
  logic [NumBeams-1:0] leaf_match;
  szb_casc_leaf_t leaf_q;
  logic pipe_valid;
  // The gain curve ends before the top depth bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DepthWidth-1:0] pipe_depth;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [NumSlices-1:0][NumBeams-1:0][PartialWidth-1:0] pipe_sum;
  logic [KeyCycle:1] key_stage_q;
  logic [NumBeams-1:0] miss_line_q;
  logic [NumBeams-1:0] miss_so_far;
  szb_flags_t [NumBeams-1:0] leaf_flags_q;
  logic [NumBeams-1:0] leaf_range_line_q;
  logic [NumBeams-1:0] leaf_range_so_far;
  szb_casc_sum_t casc_sum_q;
  szb_casc_sum_t casc_key;

  // Gain interpolation
  logic [GainWidth-1:0] gain_low_q;
  logic [GainWidth-1:0] gain_high_q;
  logic [GainFracWidth-1:0] gain_frac_q;
  logic signed [GainProductWidth-1:0] gain_step_q;
  logic [GainWidth-1:0] gain_q;

  // Per-beam sum, scale and output
  logic [NumBeams-1:0] tree_valid;
  logic signed [TreeWidth-1:0] tree_sum[NumBeams];
  logic signed [BeamSumWidth-1:0] sum_q[NumBeams];
  logic [NumBeams-1:0] sum_sat_q;
  logic signed [ScaledWidth-1:0] scaled_q[NumBeams];
  logic signed [RoundedWidth-1:0] rounded_q[NumBeams];
  logic [NumBeams-1:0] sat_line_q;
  logic [NumBeams-1:0] range_line_q;
  logic [NumBeams-1:0] sat_event;
  logic [NumBeams-1:0] sat_so_far;
  logic [NumBeams-1:0] range_so_far;
  logic [RfWidth-1:0] rf[NumBeams];
  szb_flags_t [NumBeams-1:0] line_flags;
  logic [NumBeams-1:0] sat_pending_q;
  logic sat_q;
  szb_beam_t [NumBeams-1:0] beam_q;

  // Track the pipeline stages of the sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= stage[OutStage-1:0];
    end
  end

  assign stage = {stage_q, pipe_valid};

  // Hold a root's partials where its tree is shallow
  if (RootDelay == 0) begin : g_no_hold
    assign pipe_valid = part_valid_i;
    assign pipe_depth = part_line_i.depth;
    assign pipe_sum   = part_sum_i;
  end else begin : g_hold
    logic [RootDelay-1:0] hold_valid_q;
    logic signed [NumSlices-1:0][NumBeams-1:0][PartialWidth-1:0] hold_sum_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_valid_q <= '0;
        hold_sum_q   <= '0;
      end else begin
        hold_valid_q <= RootDelay'({hold_valid_q, part_valid_i && is_root});
        if (part_valid_i) hold_sum_q <= part_sum_i;
      end
    end

    assign pipe_valid = is_root ? hold_valid_q[RootDelay-1] : part_valid_i;
    assign pipe_depth = is_root ? depth_q : part_line_i.depth;
    assign pipe_sum   = is_root ? hold_sum_q : part_sum_i;
  end

  // Count the cycles to the root's key
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) key_stage_q <= '0;
    else key_stage_q <= KeyCycle'({key_stage_q, part_valid_i});
  end

  // Capture the firing and the receive profile words
  logic [GainIndexWidth-2:0] gain_word;
  assign gain_word = (GainIndexWidth - 1)'(load_i.addr - GainAddr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      firing_number_q <= '0;
      start_frame_q <= '0;
      line_index_q <= '0;
      beam_count_q <= '0;
      rx_profile_q <= '0;
      bank_q <= 1'b0;
      count_q <= '0;
      cpos_q <= PosSingle;
      shift_q <= '0;
      gain_curve_q <= '{default: '0};
      loading_q <= 1'b0;
    end else begin
      if (firing_i.valid) begin
        firing_number_q <= firing_i.firing;
        start_frame_q <= firing_i.start_frame;
        line_index_q <= firing_i.line;
        beam_count_q <= firing_i.beam_count;
        rx_profile_q <= firing_i.rx_profile;
        bank_q <= firing_i.bank;
        cpos_q <= firing_i.cpos;
        loading_q <= 1'b1;
      end else if (load_done_i) begin
        loading_q <= 1'b0;
      end
      if (load_i.valid && load_i.addr == CountAddr) begin
        count_q <= load_i.data[31:16];
      end
      if (load_i.valid && load_i.addr == ShiftAddr) begin
        shift_q <= load_i.data[RxShiftLsb+:ShiftWidth];
      end
      if (load_i.valid && load_i.addr >= GainAddr && load_i.addr <= GainLastAddr) begin
        gain_curve_q[{gain_word, 1'b0}] <= load_i.data[15:0];
        gain_curve_q[{gain_word, 1'b1}] <= load_i.data[31:16];
      end
    end
  end

  // Hold the line record while the sample is in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_first_q <= 1'b0;
      line_last_q <= 1'b0;
      depth_q <= '0;
      range_q <= '0;
      rx_error_q <= 1'b0;
    end else if (part_valid_i) begin
      line_first_q <= part_line_i.first;
      line_last_q <= part_line_i.last;
      depth_q <= part_line_i.depth;
      range_q <= part_delay_range_i;
      rx_error_q <= part_rx_error_i;
    end
  end

  // Interpolate the gain between breakpoints, holding the last one
  logic [GainIndexWidth-1:0] gain_index;
  logic [GainIndexWidth-1:0] gain_next_index;
  assign gain_index = pipe_depth[GainFracWidth+:GainIndexWidth];
  assign gain_next_index = (gain_index == '1) ? gain_index : gain_index + 1'b1;

  logic signed [GainStepWidth-1:0] gain_step;
  logic signed [  GainFracWidth:0] gain_frac;
  assign gain_step = GainStepWidth'(gain_high_q) - GainStepWidth'(gain_low_q);
  assign gain_frac = {1'b0, gain_frac_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_low_q <= '0;
      gain_high_q <= '0;
      gain_frac_q <= '0;
      gain_step_q <= '0;
      gain_q <= '0;
    end else begin
      if (pipe_valid) begin
        gain_low_q  <= gain_curve_q[gain_index];
        gain_high_q <= gain_curve_q[gain_next_index];
        gain_frac_q <= pipe_depth[GainFracWidth-1:0];
      end
      if (stage[1]) begin
        gain_step_q <= GainProductWidth'(gain_step) * GainProductWidth'(gain_frac);
      end
      if (stage[2]) begin
        gain_q <= gain_low_q + GainWidth'(gain_step_q >>> GainFracWidth);
      end
    end
  end

  // Register the role, which changes only between lines, to keep the port off
  // the adders. A cascade stop counts only in a cascade.
  szb_role_e role_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) role_q <= RoleSingle;
    else role_q <= role_i;
  end

  assign is_root = (role_q == RoleRoot);
  assign is_leaf = (role_q == RoleLeaf);
  assign casc_flag = casc_flag_i && (role_q != RoleSingle);

  // Add the slices of each beam
  for (genvar b = 0; b < NumBeams; b++) begin : g_beam
    logic [NumSlices-1:0][PartialWidth-1:0] slice_part;
    logic signed [CascSumWidth-1:0] leaf_sum;
    logic signed [TotalWidth-1:0] total;
    logic signed [ScaledWidth-1:0] sum_wide;
    logic signed [ScaledWidth-1:0] gain_wide;
    logic signed [ScaledWidth-1:0] scaled_rounded;

    for (genvar s = 0; s < NumSlices; s++) begin : g_slice
      assign slice_part[s] = pipe_sum[s][b];
    end

    szb_sum_tree #(
        .NumInputs (NumSlices),
        .InputWidth(PartialWidth)
    ) u_tree (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(pipe_valid),
        .data_i (slice_part),
        .valid_o(tree_valid[b]),
        .sum_o  (tree_sum[b])
    );

    assign leaf_sum = leaf_q.sum[b];
    assign total = TotalWidth'(tree_sum[b]) + TotalWidth'(leaf_sum);
    assign sum_wide = ScaledWidth'(sum_q[b]);
    assign gain_wide = ScaledWidth'({1'b0, gain_q});
    assign scaled_rounded = scaled_q[b] + ScaledWidth'(1 << (GainFraction - 1));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sum_q[b] <= '0;
        sum_sat_q[b] <= 1'b0;
        scaled_q[b] <= '0;
        rounded_q[b] <= '0;
      end else begin
        // Add the leaf sum and saturate to 20 bits
        if (tree_valid[b]) begin
          sum_sat_q[b] <= (total > SumMax) || (total < SumMin);
          if (total > SumMax) sum_q[b] <= BeamSumWidth'(SumMax);
          else if (total < SumMin) sum_q[b] <= BeamSumWidth'(SumMin);
          else sum_q[b] <= BeamSumWidth'(total);
        end

        // Apply the gain and round
        if (stage[ScaleStage-1]) begin
          scaled_q[b] <= sum_wide * gain_wide;
        end
        if (stage[RoundStage-1]) begin
          rounded_q[b] <= RoundedWidth'(scaled_rounded >>> GainFraction);
        end
      end
    end
  end

  // Key the root's sample for the link FIFO
  always_comb begin
    for (int b = 0; b < NumBeams; b++) beam_valid[b] = (b < int'(beam_count_q));
    casc_key = '0;
    casc_key.valid = is_root && key_stage_q[KeyCycle];
    casc_key.first = line_first_q;
    casc_key.last = line_last_q;
    casc_key.depth = depth_q;
    casc_key.firing = firing_number_q;
    casc_key.bank = bank_q;
    casc_key.beam_valid[NumBeams-1:0] = beam_valid;
  end

  // Register the leaf sums, a beam without a match adds zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaf_q <= '0;
    end else begin
      leaf_q <= '0;
      for (int b = 0; b < NumBeams; b++) begin
        if (is_root && casc_leaf_i.match[b]) begin
          leaf_q.match[b] <= 1'b1;
          leaf_q.sum[b]   <= casc_leaf_i.sum[b];
          leaf_q.flags[b] <= casc_leaf_i.flags[b];
        end
      end
    end
  end

  assign leaf_match = leaf_q.match[NumBeams-1:0];

  // Collect the misses and the leaf flags of the root's line
  always_comb begin
    for (int b = 0; b < NumBeams; b++) begin
      miss_so_far[b] = (is_root && stage[TreeLevels] && beam_valid[b] && !leaf_match[b])
          || (!line_first_q && miss_line_q[b]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_line_q  <= '0;
      leaf_flags_q <= '0;
    end else if (stage[TreeLevels]) begin
      miss_line_q <= miss_so_far;
      for (int b = 0; b < NumBeams; b++) begin
        leaf_flags_q[b] <= leaf_q.flags[b];
      end
    end
  end

  // Hand the leaf's exact sums to the link
  always_comb begin
    for (int b = 0; b < NumBeams; b++) begin
      leaf_range_so_far[b] = range_q[b] || (!line_first_q && leaf_range_line_q[b]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      casc_sum_q <= '0;
      leaf_range_line_q <= '0;
    end else begin
      casc_sum_q.valid <= 1'b0;
      if (tree_valid[0]) begin
        leaf_range_line_q <= leaf_range_so_far;
      end
      if (is_leaf && tree_valid[0]) begin
        casc_sum_q.valid <= 1'b1;
        casc_sum_q.first <= line_first_q;
        casc_sum_q.last <= line_last_q;
        casc_sum_q.depth <= depth_q;
        casc_sum_q.firing <= firing_number_q;
        casc_sum_q.bank <= bank_q;
        casc_sum_q.beam_valid <= '0;
        casc_sum_q.sum <= '0;
        casc_sum_q.flags <= '0;
        for (int b = 0; b < NumBeams; b++) begin
          casc_sum_q.beam_valid[b] <= beam_valid[b];
          casc_sum_q.sum[b] <= beam_valid[b] ? CascSumWidth'(tree_sum[b]) : '0;
          if (line_last_q && beam_valid[b]) begin
            casc_sum_q.flags[b].rx_error <= rx_error_q;
            casc_sum_q.flags[b].delay_range <= leaf_range_so_far[b];
            casc_sum_q.flags[b].tx_fault <= tx_flags_i[0];
            casc_sum_q.flags[b].tx_aborted <= tx_flags_i[1];
            casc_sum_q.flags[b].casc_error <= casc_flag;
          end
        end
      end
    end
  end

  // Saturate to 16 bits and collect the line flags
  always_comb begin
    for (int b = 0; b < NumBeams; b++) begin
      sat_event[b] = stage[OutStage-1] && !is_leaf && (b < int'(beam_count_q))
          && (sum_sat_q[b] || rounded_q[b] > RfMax || rounded_q[b] < RfMin);
      sat_so_far[b] = sat_event[b] || (!line_first_q && sat_line_q[b]);
      range_so_far[b] = range_q[b] || (!line_first_q && range_line_q[b]);
      if (rounded_q[b] > RfMax) rf[b] = RfMax[RfWidth-1:0];
      else if (rounded_q[b] < RfMin) rf[b] = RfMin[RfWidth-1:0];
      else rf[b] = rounded_q[b][RfWidth-1:0];
    end
  end

  // Build the flags of the line's last sample
  always_comb begin
    for (int b = 0; b < NumBeams; b++) begin
      line_flags[b] = '0;
      line_flags[b].rx_error = rx_error_q;
      line_flags[b].delay_range = range_so_far[b];
      line_flags[b].sum_sat = sat_so_far[b];
      line_flags[b].tx_fault = tx_flags_i[0];
      line_flags[b].tx_aborted = tx_flags_i[1];
      line_flags[b].casc_error = casc_flag || (is_root && miss_line_q[b]);
      line_flags[b].cascaded = is_root;
      line_flags[b] = line_flags[b] | leaf_flags_q[b];
    end
  end

  // Drive the beam samples

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beam_q <= '0;
      sat_line_q <= '0;
      range_line_q <= '0;
    end else begin
      for (int b = 0; b < NumBeams; b++) begin
        beam_q[b].valid <= 1'b0;
        if (stage[OutStage-1]) begin
          sat_line_q[b] <= sat_so_far[b];
          range_line_q[b] <= range_so_far[b];

          beam_q[b].valid <= !is_leaf && (b < int'(beam_count_q));
          beam_q[b].first <= line_first_q;
          beam_q[b].last <= line_last_q;
          beam_q[b].data <= {{(WordWidth - RfWidth) {1'b0}}, rf[b]};
          beam_q[b].tag.firing <= firing_number_q;
          beam_q[b].tag.frame <= start_frame_q;
          beam_q[b].tag.line <= line_index_q;
          beam_q[b].tag.beam <= 2'(b);
          beam_q[b].tag.bank <= bank_q;
          beam_q[b].tag.rx_profile <= rx_profile_q;
          beam_q[b].tag.format <= FmtRf;
          beam_q[b].tag.decim <= '0;
          beam_q[b].tag.count <= count_q;
          beam_q[b].tag.cpos <= cpos_q;
          beam_q[b].tag.shift <= shift_q;
          beam_q[b].tag.group_size <= GroupSizeWidth'(1);
          beam_q[b].flags <= '0;
          if (line_last_q) begin
            beam_q[b].flags <= line_flags[b];
          end
        end
      end
    end
  end

  // Send one pulse per saturated beam sample, one per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_pending_q <= '0;
      sat_q <= 1'b0;
    end else begin
      sat_pending_q <= (sat_pending_q & (sat_pending_q - 1'b1)) | sat_event;
      sat_q <= (sat_pending_q != '0);
    end
  end

  assign beam_o = beam_q;
  assign sat_o = sat_q;
  assign casc_sum_o = casc_sum_q;
  assign casc_key_o = casc_key;

`ifndef SYNTHESIS
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */

  // One sample per frame, never while the profile loads
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pipe_valid |-> stage_q[OutStage-1:0] == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      part_valid_i |-> key_stage_q == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) part_valid_i |-> !loading_q);

  // A new firing never retags a sample in flight
  assert property (@(posedge clk_i) disable iff (!rst_ni) firing_i.valid |-> stage_q == '0);

  // Stages line up
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tree_valid == {NumBeams{stage[TreeLevels]}});

  // Every sample carries the bank of the last firing announcement
  logic firing_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) firing_bank_q <= 1'b0;
    else if (firing_i.valid) firing_bank_q <= firing_i.bank;
  end

  for (genvar b = 0; b < NumBeams; b++) begin : g_bank_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        beam_q[b].valid |-> beam_q[b].tag.bank == firing_bank_q);
  end

  // A leaf sends its sums to the link only, a root asks for the leaf sums
  assert property (@(posedge clk_i) disable iff (!rst_ni) casc_sum_o.valid |-> $past(is_leaf));
  assert property (@(posedge clk_i) disable iff (!rst_ni) casc_key_o.valid |-> is_root);
  for (genvar b = 0; b < NumBeams; b++) begin : g_role_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        beam_q[b].valid |-> !$past(is_leaf));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        beam_q[b].valid && beam_q[b].last |-> beam_q[b].flags.cascaded == $past(is_root));
  end

  // The interpolated gain stays between its breakpoints
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage[GainStage] |->
          (gain_q >= gain_low_q && gain_q <= gain_high_q)
          || (gain_q <= gain_low_q && gain_q >= gain_high_q));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
