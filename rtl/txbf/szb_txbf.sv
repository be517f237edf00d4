// Transmit beamformer

module szb_txbf
  import szb_pkg::*;
#(
    parameter szb_cfg_t Cfg = SzbCfgFull,
    localparam int unsigned NumChannels = Cfg.NumChannels
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  szb_time_t                          time_i,
    // Only the announcement and the start frame are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  szb_firing_t                        firing_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  szb_load_t                          load_i,
    output logic        [NumChannels-1:0][1:0] code_o,
    output logic        [            1:0]      hv_o
);

  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumGroups = NumChannels / GroupSize;
  localparam int unsigned SegmentWidth = 16;
  localparam int unsigned SegmentIndexWidth = $clog2(TxSegments);
  localparam int unsigned ElemWidth = $clog2(NumChannels);
  localparam int unsigned PairWidth = ElemWidth - 1;
  localparam int unsigned NumPairs = NumChannels / 2;
  localparam int unsigned MapWidth = 8;
  localparam int unsigned MapWords = NumChannels / 4;
  localparam int unsigned EnableWords = (NumChannels + WordWidth - 1) / WordWidth;
  localparam int unsigned EnableBits = (NumChannels < WordWidth) ? NumChannels : WordWidth;
  localparam int unsigned LaunchStage = 4;
  localparam int unsigned CoverStages = 6;

  localparam logic [LoadAddrWidth-1:0] DelayAddr = LoadAddrWidth'(LoadTxBase + TxWordDelay);
  localparam logic [LoadAddrWidth-1:0] EnableAddr = LoadAddrWidth'(LoadTxBase + TxWordEnable);
  localparam logic [LoadAddrWidth-1:0] WaveAddr = LoadAddrWidth'(LoadTxBase + TxWordWave);
  localparam logic [LoadAddrWidth-1:0] ControlAddr = LoadAddrWidth'(LoadTxBase + TxWordControl);
  localparam logic [LoadAddrWidth-1:0] MapAddr = LoadAddrWidth'(ImgMapBase);

  // Profile as loaded
  logic [NumChannels-1:0][MapWidth-1:0] map_q;
  logic [NumChannels-1:0] elem_enable_q;
  logic [TxSegments-1:0][SegmentWidth-1:0] wave_q;
  logic [1:0] hv_level_q;

  // Scatter through the element map
  logic pass_q;
  logic [PairWidth-1:0] pass_pair_q;
  logic scatter_a_valid_q;
  logic scatter_a_enable_q;
  logic [PairWidth-1:0] scatter_a_pair_q;
  logic [1:0][TxDelayWidth-1:0] scatter_a_value_q;
  logic scatter_b_valid_q;
  logic scatter_b_enable_q;
  logic [1:0][MapWidth-1:0] scatter_b_channel_q;
  logic [1:0][TxDelayWidth-1:0] scatter_b_value_q;
  logic [NumChannels-1:0][TxDelayWidth-1:0] delay_q;
  logic [NumChannels-1:0] enable_q;

  // Firing start
  logic armed_q;
  logic [FrameWidth-1:0] start_frame_q;
  logic start;
  logic [CoverStages-1:0] start_q;
  logic [2:0] turn_q;

  // Channel groups
  logic [NumGroups-1:0][SegmentIndexWidth-1:0] port_addr;
  logic [NumGroups-1:0][SegmentWidth-1:0] port_data;
  logic [NumGroups-1:0][GroupSize-1:0] busy;

  // HV request
  logic transmitting;
  logic [1:0] hv_request;
  logic [1:0] hv_q;

  logic load_delay;
  logic [LoadAddrWidth-1:0] delay_offset;
  logic [LoadAddrWidth-1:0] map_offset;
  logic [LoadAddrWidth-1:0] enable_offset;
  logic [LoadAddrWidth-1:0] wave_offset;

  assign delay_offset = load_i.addr - DelayAddr;
  assign map_offset = load_i.addr - MapAddr;
  assign enable_offset = load_i.addr - EnableAddr;
  assign wave_offset = load_i.addr - WaveAddr;
  assign load_delay = load_i.valid && load_i.addr >= DelayAddr
      && delay_offset < LoadAddrWidth'(NumPairs);

  // Capture the map, the element enables, the waveform and the HV level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_q         <= '0;
      elem_enable_q <= '0;
      wave_q        <= '0;
      hv_level_q    <= '0;
    end else if (load_i.valid) begin
      if (load_i.addr >= MapAddr && map_offset < LoadAddrWidth'(MapWords)) begin
        for (int i = 0; i < 4; i++) begin
          map_q[4*map_offset[ElemWidth-3:0]+i] <= load_i.data[MapWidth*i+:MapWidth];
        end
      end
      if (load_i.addr >= EnableAddr && enable_offset < LoadAddrWidth'(EnableWords)) begin
        for (int w = 0; w < EnableWords; w++) begin
          if (enable_offset == LoadAddrWidth'(w)) begin
            elem_enable_q[WordWidth*w+:EnableBits] <= load_i.data[EnableBits-1:0];
          end
        end
      end
      if (load_i.addr >= WaveAddr && wave_offset < LoadAddrWidth'(TxSegments / 2)) begin
        wave_q[2*wave_offset[SegmentIndexWidth-2:0]]   <= load_i.data[SegmentWidth-1:0];
        wave_q[2*wave_offset[SegmentIndexWidth-2:0]+1] <= load_i.data[WordWidth-1:SegmentWidth];
      end
      if (load_i.addr == ControlAddr) begin
        hv_level_q <= load_i.data[1:0];
      end
    end
  end

  // Walk the element enables once the profile is in, two elements per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q      <= 1'b0;
      pass_pair_q <= '0;
    end else if (firing_i.valid) begin
      pass_q      <= 1'b0;
      pass_pair_q <= '0;
    end else if (load_i.valid && load_i.addr == ControlAddr) begin
      pass_q      <= 1'b1;
      pass_pair_q <= '0;
    end else if (pass_q) begin
      pass_pair_q <= pass_pair_q + 1'b1;
      if (pass_pair_q == PairWidth'(NumPairs - 1)) begin
        pass_q <= 1'b0;
      end
    end
  end

  // Take a delay word or a pair of enables
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scatter_a_valid_q  <= 1'b0;
      scatter_a_enable_q <= 1'b0;
      scatter_a_pair_q   <= '0;
      scatter_a_value_q  <= '0;
    end else if (load_delay) begin
      scatter_a_valid_q    <= 1'b1;
      scatter_a_enable_q   <= 1'b0;
      scatter_a_pair_q     <= delay_offset[PairWidth-1:0];
      scatter_a_value_q[0] <= load_i.data[TxDelayWidth-1:0];
      scatter_a_value_q[1] <= load_i.data[SegmentWidth+:TxDelayWidth];
    end else if (pass_q) begin
      scatter_a_valid_q    <= 1'b1;
      scatter_a_enable_q   <= 1'b1;
      scatter_a_pair_q     <= pass_pair_q;
      scatter_a_value_q[0] <= TxDelayWidth'(elem_enable_q[{pass_pair_q, 1'b0}]);
      scatter_a_value_q[1] <= TxDelayWidth'(elem_enable_q[{pass_pair_q, 1'b1}]);
    end else begin
      scatter_a_valid_q <= 1'b0;
    end
  end

  // Look up the channels of the pair
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scatter_b_valid_q   <= 1'b0;
      scatter_b_enable_q  <= 1'b0;
      scatter_b_channel_q <= '0;
      scatter_b_value_q   <= '0;
    end else begin
      scatter_b_valid_q      <= scatter_a_valid_q;
      scatter_b_enable_q     <= scatter_a_enable_q;
      scatter_b_channel_q[0] <= map_q[{scatter_a_pair_q, 1'b0}];
      scatter_b_channel_q[1] <= map_q[{scatter_a_pair_q, 1'b1}];
      scatter_b_value_q      <= scatter_a_value_q;
    end
  end

  // Write the channel registers, the odd element last
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_q  <= '0;
      enable_q <= '0;
    end else if (firing_i.valid) begin
      enable_q <= '0;
    end else if (scatter_b_valid_q) begin
      for (int c = 0; c < NumChannels; c++) begin
        for (int k = 0; k < 2; k++) begin
          if (scatter_b_channel_q[k] == MapWidth'(c)) begin
            if (scatter_b_enable_q) begin
              enable_q[c] <= scatter_b_value_q[k][0];
            end else begin
              delay_q[c] <= scatter_b_value_q[k];
            end
          end
        end
      end
    end
  end

  // Arm at the announcement and start in slot 0 of the start frame
  assign start = armed_q && time_i.slot == '0 && time_i.frame == start_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q       <= 1'b0;
      start_frame_q <= '0;
      start_q       <= '0;
    end else if (firing_i.valid) begin
      armed_q       <= 1'b1;
      start_frame_q <= firing_i.start_frame;
      start_q       <= '0;
    end else begin
      if (start) begin
        armed_q <= 1'b0;
      end
      start_q <= {start_q[CoverStages-2:0], start};
    end
  end

  // Give each channel of a group its turn at the waveform port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
    end else begin
      turn_q <= turn_q + 1'b1;
    end
  end

  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    assign port_data[g] = wave_q[port_addr[g]];

    szb_txbf_group u_group (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .launch_i       (start_q[LaunchStage]),
        .cut_i          (firing_i.valid),
        .delay_i        (delay_q[GroupSize*g+:GroupSize]),
        .enable_i       (enable_q[GroupSize*g+:GroupSize]),
        .first_segment_i(wave_q[0]),
        .turn_i         (turn_q),
        .port_addr_o    (port_addr[g]),
        .port_data_i    (port_data[g]),
        .code_o         (code_o[GroupSize*g+:GroupSize]),
        .busy_o         (busy[g])
    );
  end

  // Request the HV level from the start until the last channel is done
  assign transmitting = (|start_q) || (|busy);
  assign hv_request   = transmitting ? hv_level_q : 2'd0;

  // Register the request for szb_safe
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hv_q <= '0;
    end else begin
      hv_q <= hv_request;
    end
  end

  assign hv_o = hv_q;

`ifndef SYNTHESIS
  // Channels come in whole groups
  initial begin
    assert (NumChannels % GroupSize == 0);
  end

  // A firing starts only after its announcement
  property p_start_armed;
    @(posedge clk_i) disable iff (!rst_ni) start |-> armed_q;
  endproperty
  a_start_armed :
  assert property (p_start_armed);

  // The scatter of one firing ends before its start
  property p_scatter_before_start;
    @(posedge clk_i) disable iff (!rst_ni) start_q[LaunchStage] |-> !pass_q && !scatter_b_valid_q;
  endproperty
  a_scatter_before_start :
  assert property (p_scatter_before_start);

  // The HV output is the request of the cycle before
  property p_hv_registered;
    @(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> hv_o == $past(
        hv_request
    );
  endproperty
  a_hv_registered :
  assert property (p_hv_registered);

  // No HV level after a cycle with no firing in progress
  property p_hv_idle;
    @(posedge clk_i) disable iff (!rst_ni) !transmitting |=> hv_o == 2'd0;
  endproperty
  a_hv_idle :
  assert property (p_hv_idle);

  // An announcement ends the HV request of the cut transmit two cycles later
  property p_hv_cut;
    @(posedge clk_i) disable iff (!rst_ni) firing_i.valid |=> ##1 hv_o == 2'd0;
  endproperty
  a_hv_cut :
  assert property (p_hv_cut);
`endif

endmodule
