// Szolnok-BF channel mask and element map

module szb_rxin_map #(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull,
    localparam int unsigned NumChannels = Cfg.NumChannels,
    localparam int unsigned NumLanes = Cfg.NumLanes,
    localparam int unsigned NumSlices = NumChannels / szb_pkg::ElemsPerSlice,
    localparam int unsigned SampleWidth = szb_pkg::SampleWidth,
    localparam int unsigned FrameWidth = szb_pkg::FrameWidth,
    localparam int unsigned LaneChannelWidth = $clog2(szb_pkg::ChannelsPerLane),
    localparam int unsigned ChannelWidth = $clog2(NumChannels),
    localparam int unsigned LowWidth = 4,
    localparam int unsigned GroupSize = 16,
    localparam int unsigned NumGroups = NumChannels / GroupSize,
    localparam int unsigned GroupWidth = (NumGroups > 1) ? $clog2(NumGroups) : 1,
    localparam int unsigned MapBytesPerWord = 4,
    localparam int unsigned MaskBitsPerWord = 32,
    localparam int unsigned MapWords = (NumChannels + MapBytesPerWord - 1) / MapBytesPerWord,
    localparam int unsigned MaskWords = (NumChannels + MaskBitsPerWord - 1) / MaskBitsPerWord,
    localparam int unsigned ElemSlotWidth = $clog2(szb_pkg::ElemsPerSlice)
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  szb_pkg::szb_time_t                                           time_i,
    input  logic                                                         restart_i,
    input  logic                                                         chan_valid_i,
    input  logic                 [LaneChannelWidth-1:0]                  chan_index_i,
    input  logic                                                         chan_bank_i,
    input  logic signed          [        NumLanes-1:0][SampleWidth-1:0] chan_sample_i,
    input  logic                 [        NumLanes-1:0]                  group_valid_i,
    // Only valid and start_frame of the firing matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  szb_pkg::szb_firing_t                                         firing_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  szb_pkg::szb_load_t                                           load_i,
    input  logic                                                         load_done_i,
    output logic                                                         elem_valid_o,
    output logic signed          [     NumChannels-1:0][SampleWidth-1:0] elem_sample_o,
    output logic                 [      FrameWidth-1:0]                  elem_index_o,
    output logic                                                         elem_error_o
);

  localparam int unsigned LastSlot = szb_pkg::SlotsPerFrame - 1;
  localparam logic [FrameWidth-1:0] SelectLead = 2;

  logic slot_first;
  logic slot_last;

  assign slot_first = (time_i.slot == '0);
  assign slot_last  = (time_i.slot == szb_pkg::SlotWidth'(LastSlot));

  // Write the channel vector, two banks
  logic signed [1:0][NumChannels-1:0][SampleWidth-1:0] vector_q;

  always_ff @(posedge clk_i) begin
    if (chan_valid_i) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        vector_q[chan_bank_i][lane*szb_pkg::ChannelsPerLane+int'(chan_index_i)] <=
            chan_sample_i[lane];
      end
    end
  end

  // Load the shadow map and mask
  logic [NumChannels-1:0][ChannelWidth-1:0] shadow_map_q;
  logic [NumChannels-1:0] shadow_mask_q;
  logic [NumChannels-1:0][ChannelWidth-1:0] active_map_q;
  logic [NumChannels-1:0] active_mask_q;
  logic map_word;
  logic mask_word;
  logic [szb_pkg::LoadAddrWidth-1:0] map_offset;
  logic [szb_pkg::LoadAddrWidth-1:0] mask_offset;

  assign map_word = load_i.valid && (load_i.addr >= szb_pkg::LoadAddrWidth'(szb_pkg::ImgMapBase)) &&
      (load_i.addr < szb_pkg::LoadAddrWidth'(szb_pkg::ImgMapBase + MapWords));
  assign mask_word = load_i.valid &&
      (load_i.addr >= szb_pkg::LoadAddrWidth'(szb_pkg::ImgMaskBase)) &&
      (load_i.addr < szb_pkg::LoadAddrWidth'(szb_pkg::ImgMaskBase + MaskWords));
  assign map_offset = load_i.addr - szb_pkg::LoadAddrWidth'(szb_pkg::ImgMapBase);
  assign mask_offset = load_i.addr - szb_pkg::LoadAddrWidth'(szb_pkg::ImgMaskBase);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int elem = 0; elem < NumChannels; elem++) begin
        shadow_map_q[elem] <= ChannelWidth'(elem);
      end
      shadow_mask_q <= '0;
    end else begin
      for (int elem = 0; elem < NumChannels; elem++) begin
        if (map_word && (int'(map_offset) == elem / MapBytesPerWord)) begin
          shadow_map_q[elem] <= load_i.data[8*(elem%MapBytesPerWord)+:ChannelWidth];
        end
      end
      for (int channel = 0; channel < NumChannels; channel++) begin
        if (mask_word && (int'(mask_offset) == channel / MaskBitsPerWord)) begin
          shadow_mask_q[channel] <= load_i.data[channel%MaskBitsPerWord];
        end
      end
    end
  end

  // Arm and apply the shadow copy
  logic firing_seen_q;
  logic armed_q;
  logic [FrameWidth-1:0] start_early_q;
  logic [FrameWidth-1:0] until_start_q;
  logic apply;

  assign apply = slot_last && armed_q && !until_start_q[FrameWidth-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      firing_seen_q <= 1'b0;
      armed_q <= 1'b0;
      start_early_q <= '0;
      until_start_q <= '0;
    end else begin
      if (firing_i.valid) begin
        firing_seen_q <= 1'b1;
        armed_q <= 1'b0;
        start_early_q <= firing_i.start_frame - SelectLead;
      end else if (load_done_i && firing_seen_q) begin
        firing_seen_q <= 1'b0;
        armed_q <= 1'b1;
      end else if (apply) begin
        armed_q <= 1'b0;
      end
      until_start_q <= time_i.frame - start_early_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int elem = 0; elem < NumChannels; elem++) begin
        active_map_q[elem] <= ChannelWidth'(elem);
      end
      active_mask_q <= '0;
    end else if (apply) begin
      active_map_q  <= shadow_map_q;
      active_mask_q <= shadow_mask_q;
    end
  end

  // Read map entries
  logic sel0_valid_q;
  logic [ElemSlotWidth-1:0] sel0_elem_q;
  logic [NumSlices-1:0][ChannelWidth-1:0] sel0_channel_q;
  logic [ElemSlotWidth-1:0] slot_elem;

  assign slot_elem = time_i.slot[ElemSlotWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel0_valid_q <= 1'b0;
      sel0_elem_q <= '0;
      sel0_channel_q <= '0;
    end else begin
      sel0_valid_q <= (time_i.slot < szb_pkg::SlotWidth'(szb_pkg::ElemsPerSlice));
      sel0_elem_q  <= slot_elem;
      for (int slice = 0; slice < NumSlices; slice++) begin
        sel0_channel_q[slice] <= active_map_q[slice*szb_pkg::ElemsPerSlice+int'(slot_elem)];
      end
    end
  end

  // Select and mask within groups
  logic sel1_valid_q;
  logic [ElemSlotWidth-1:0] sel1_elem_q;
  logic [NumSlices-1:0][GroupWidth-1:0] sel1_group_q;
  logic signed [NumSlices-1:0][NumGroups-1:0][SampleWidth-1:0] sel1_sample_q;
  logic read_bank;

  assign read_bank = !time_i.frame[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel1_valid_q  <= 1'b0;
      sel1_elem_q   <= '0;
      sel1_group_q  <= '0;
      sel1_sample_q <= '0;
    end else begin
      sel1_valid_q <= sel0_valid_q;
      sel1_elem_q  <= sel0_elem_q;
      for (int slice = 0; slice < NumSlices; slice++) begin
        if (NumGroups > 1) begin
          sel1_group_q[slice] <= GroupWidth'(sel0_channel_q[slice] >> LowWidth);
        end else begin
          sel1_group_q[slice] <= '0;
        end
        for (int group = 0; group < NumGroups; group++) begin
          if (active_mask_q[group*GroupSize+int'(sel0_channel_q[slice][LowWidth-1:0])]) begin
            sel1_sample_q[slice][group] <=
                vector_q[read_bank][group*GroupSize+int'(sel0_channel_q[slice][LowWidth-1:0])];
          end else begin
            sel1_sample_q[slice][group] <= '0;
          end
        end
      end
    end
  end

  // Select the group
  logic signed [NumChannels-1:0][SampleWidth-1:0] elem_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elem_q <= '0;
    end else if (sel1_valid_q) begin
      for (int slice = 0; slice < NumSlices; slice++) begin
        elem_q[slice*szb_pkg::ElemsPerSlice+int'(sel1_elem_q)] <=
            sel1_sample_q[slice][sel1_group_q[slice]];
      end
    end
  end

  // Carry the vector error
  logic error_popped_q;
  logic error_selected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_popped_q   <= 1'b1;
      error_selected_q <= 1'b1;
    end else if (restart_i) begin
      error_popped_q   <= 1'b1;
      error_selected_q <= 1'b1;
    end else if (time_i.slot == szb_pkg::SlotWidth'(1)) begin
      error_popped_q   <= !(&group_valid_i);
      error_selected_q <= error_popped_q;
    end
  end

  // Present in slot 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elem_valid_o <= 1'b0;
      elem_index_o <= '0;
      elem_error_o <= 1'b1;
    end else begin
      elem_valid_o <= slot_last;
      if (slot_last) begin
        elem_index_o <= time_i.frame + 1'b1;
        elem_error_o <= error_selected_q;
      end
    end
  end

  assign elem_sample_o = elem_q;

`ifndef SYNTHESIS
  property p_valid_in_slot_zero;
    @(posedge clk_i) disable iff (!rst_ni) elem_valid_o |-> slot_first;
  endproperty
  property p_apply_at_start;
    @(posedge clk_i) disable iff (!rst_ni) apply |-> (time_i.frame == start_early_q);
  endproperty
  property p_no_firing_while_armed;
    @(posedge clk_i) disable iff (!rst_ni) firing_i.valid |-> !armed_q;
  endproperty
  property p_channel_write_in_order;
    @(posedge clk_i) disable iff (!rst_ni)
        chan_valid_i && (chan_index_i == '0) |-> (time_i.slot == szb_pkg::SlotWidth'(3));
  endproperty
  // A vector due in the cycle of a restart keeps its index in the old frame
  // count, where the coarse delay decoded its ring write
  property p_index_is_frame;
    @(posedge clk_i) disable iff (!rst_ni)
        elem_valid_o && !restart_i |-> (elem_index_o == time_i.frame);
  endproperty
  a_valid_in_slot_zero :
  assert property (p_valid_in_slot_zero);
  a_apply_at_start :
  assert property (p_apply_at_start);
  a_no_firing_while_armed :
  assert property (p_no_firing_while_armed);
  a_channel_write_in_order :
  assert property (p_channel_write_in_order);
  a_index_is_frame :
  assert property (p_index_is_frame);
  initial begin
    assert (NumChannels % GroupSize == 0);
    assert (NumChannels == NumLanes * szb_pkg::ChannelsPerLane);
  end
`endif

endmodule
