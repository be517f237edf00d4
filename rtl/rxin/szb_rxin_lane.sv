// Szolnok-BF AFE lane receiver

module szb_rxin_lane #(
    parameter type axis_req_t = szb_pkg::szb_axis_req_t,
    parameter type axis_rsp_t = szb_pkg::szb_axis_rsp_t,
    localparam int unsigned Channels = szb_pkg::ChannelsPerLane,
    localparam int unsigned SampleWidth = szb_pkg::SampleWidth,
    localparam int unsigned GroupDepth = 8,
    localparam int unsigned GroupWidth = Channels * SampleWidth + 2,
    localparam int unsigned WordIndexWidth = $clog2(Channels),
    localparam int unsigned MarkerPeriodLog2 = 6,
    localparam int unsigned CountWidth = $clog2(GroupDepth + 1),
    localparam int unsigned GroupCycles = szb_pkg::SlotsPerFrame,
    localparam int unsigned LostLimit = 15,
    localparam int unsigned SinceWidth = $clog2(LostLimit + 1)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  axis_req_t                                 lane_req_i,
    output axis_rsp_t                                 lane_rsp_o,
    input  logic                                      restart_i,
    input  logic                                      pop_slot_i,
    input  logic                                      align_i,
    input  logic                                      rejoin_i,
    input  logic                                      confirm_i,
    output logic                                      ready_o,
    output logic                                      sync_o,
    output logic                                      group_valid_o,
    output logic      [Channels-1:0][SampleWidth-1:0] group_o,
    output logic                                      error_o
);

  typedef enum logic {
    FrameHunt,
    FrameBody
  } frame_state_e;

  typedef enum logic {
    LaneWait,
    LaneSync
  } lane_state_e;

  frame_state_e frame_state_q;
  lane_state_e lane_state_q;
  logic [WordIndexWidth-1:0] word_q;
  logic [MarkerPeriodLog2-1:0] phase_q;
  logic [Channels-2:0][SampleWidth-1:0] stage_q;
  logic [SinceWidth-1:0] since_q;
  logic filled_q;
  logic trusted_q;
  logic tready_q;

  logic accept;
  logic overflow;
  logic word_error;
  logic framing_error;
  logic group_end;
  logic late;
  logic late_fill;
  logic early_fill;
  logic fill;
  logic lost_error;
  logic marker_in_place;
  logic push_group;
  logic push_fill;
  logic underrun;
  logic error;
  logic hold;
  logic first_word;
  logic last_word;
  logic expect_user;
  logic marker_start;
  logic push;
  logic pop;
  logic head_marked;
  logic head_filler;
  logic [GroupWidth-1:0] push_data;
  logic [GroupWidth-1:0] head_data;
  logic fifo_full;
  logic fifo_empty;
  logic [CountWidth-1:0] fifo_count;
  logic [CountWidth-1:0] count_next;

  // Check each word. A restart of the time base empties the lane and sends it
  // back to the hunt for a marker, as after reset, and the word of that cycle
  // is dropped.
  assign accept = lane_req_i.tvalid && tready_q;

  // Count a word refused for a full FIFO only. Tready is also low in reset
  // and in the first cycle after it, and a word offered then simply waits.
  assign overflow = lane_req_i.tvalid && !tready_q && fifo_full;
  assign first_word = (word_q == '0);
  assign last_word = (word_q == WordIndexWidth'(Channels - 1));
  assign expect_user = first_word && (phase_q == '0);
  assign word_error = accept && (frame_state_q == FrameBody) &&
      ((lane_req_i.tuser != expect_user) || (lane_req_i.tlast != last_word));
  assign underrun = pop_slot_i && (lane_state_q == LaneSync) && fifo_empty;

  // A marked first word after an error starts the next group at once, so a
  // dropped group costs one event and not two.
  assign marker_start = accept && lane_req_i.tuser && !lane_req_i.tlast &&
      ((frame_state_q == FrameHunt) || first_word);
  assign marker_in_place = accept && (frame_state_q == FrameBody) && expect_user &&
      lane_req_i.tuser && !lane_req_i.tlast;

  // Find a lost group by its arrival. A group that has not ended LostLimit
  // cycles after the one before it is replaced by a filler group, which
  // keeps the lane aligned and zeroes that one sample. A marker one group
  // early is the same loss seen first at the marker.
  assign group_end = accept && (frame_state_q == FrameBody) && last_word;
  assign late = (frame_state_q == FrameBody) && !group_end && (since_q == SinceWidth'(LostLimit));
  assign late_fill = late && !filled_q && (phase_q != '0);
  assign early_fill = word_error && marker_start && !filled_q &&
      (phase_q == MarkerPeriodLog2'((1 << MarkerPeriodLog2) - 1));
  assign fill = late_fill || early_fill;
  assign lost_error = (late && !late_fill) || (fill && fifo_full);
  assign framing_error = word_error && !early_fill;
  assign error = overflow || framing_error || underrun || lost_error;

  // Assemble groups
  assign push_group = group_end && !error && !restart_i && trusted_q;
  assign push_fill = fill && !error && !restart_i && trusted_q;
  assign push = push_group || push_fill;
  assign push_data = push_fill ? {1'b0, 1'b1, {(GroupWidth - 2) {1'b0}}} :
      {(phase_q == '0), 1'b0, lane_req_i.tdata[SampleWidth-1:0], stage_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_state_q <= FrameHunt;
      word_q <= '0;
      phase_q <= '0;
      stage_q <= '0;
    end else if (restart_i) begin
      frame_state_q <= FrameHunt;
      word_q <= '0;
      phase_q <= '0;
    end else if (error || early_fill) begin
      if (marker_start) begin
        frame_state_q <= FrameBody;
        word_q <= WordIndexWidth'(1);
        phase_q <= '0;
        stage_q[0] <= lane_req_i.tdata[SampleWidth-1:0];
      end else begin
        frame_state_q <= FrameHunt;
        word_q <= '0;
      end
    end else begin
      if (late_fill) begin
        phase_q <= phase_q + 1'b1;
      end
      if (accept) begin
        if (frame_state_q == FrameHunt) begin
          if (marker_start) begin
            frame_state_q <= FrameBody;
            word_q <= WordIndexWidth'(1);
            phase_q <= '0;
            stage_q[0] <= lane_req_i.tdata[SampleWidth-1:0];
          end
        end else begin
          word_q <= word_q + 1'b1;
          if (last_word) begin
            phase_q <= phase_q + 1'b1;
          end else begin
            stage_q[word_q] <= lane_req_i.tdata[SampleWidth-1:0];
          end
        end
      end
    end
  end

  // Time group arrivals. A filler stands for a group that ended GroupCycles
  // after the previous one, so the next group is timed from there.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q  <= '0;
      filled_q <= 1'b0;
    end else if (restart_i) begin
      since_q  <= '0;
      filled_q <= 1'b0;
    end else if (marker_start || group_end) begin
      since_q  <= SinceWidth'(1);
      filled_q <= early_fill;
    end else if (late_fill) begin
      since_q  <= SinceWidth'(LostLimit + 1 - GroupCycles);
      filled_q <= 1'b1;
    end else if (since_q != SinceWidth'(LostLimit)) begin
      since_q <= since_q + 1'b1;
    end
  end

  // Trust a marker at once only while the receiver is unlocked. A lane that
  // rejoins a locked receiver queues nothing until a second marker comes
  // exactly one marker period after the first, so a stray tuser cannot
  // place it one or more samples off.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trusted_q <= 1'b0;
    end else if (restart_i) begin
      trusted_q <= 1'b0;
    end else if ((error || (frame_state_q == FrameHunt)) && marker_start) begin
      trusted_q <= !confirm_i;
    end else if (marker_in_place && !error) begin
      trusted_q <= 1'b1;
    end
  end

  // Queue complete groups
  szb_fifo #(
      .Depth(GroupDepth),
      .Width(GroupWidth)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(error || restart_i),
      .push_i (push),
      .wdata_i(push_data),
      .full_o (fifo_full),
      .pop_i  (pop),
      .rdata_o(head_data),
      .empty_o(fifo_empty),
      .count_o(fifo_count)
  );

  assign head_marked = head_data[GroupWidth-1];
  assign head_filler = head_data[GroupWidth-2];

  // Hold a marked head outside the marker frames
  assign hold = pop_slot_i && (lane_state_q == LaneSync) && !fifo_empty && head_marked && !rejoin_i;

  // Pop each frame, join on a marker
  assign pop = pop_slot_i && !error && !restart_i && !hold && !fifo_empty &&
      ((lane_state_q == LaneSync) || ((align_i || rejoin_i) && head_marked));

  assign ready_o = (lane_state_q == LaneWait) && head_marked && (fifo_count >= CountWidth'(2));
  assign sync_o = (lane_state_q == LaneSync);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_state_q <= LaneWait;
    end else if (error || hold || restart_i) begin
      lane_state_q <= LaneWait;
    end else if (pop) begin
      lane_state_q <= LaneSync;
    end
  end

  // Hold the popped group
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_o <= 1'b0;
      group_o <= '0;
    end else if (pop_slot_i) begin
      group_valid_o <= pop && !head_filler;
      if (pop) begin
        group_o <= head_data[GroupWidth-3:0];
      end
    end
  end

  // Drive tready from the next occupancy
  assign count_next = fifo_count + CountWidth'(push) - CountWidth'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tready_q <= 1'b0;
    end else if (error || restart_i) begin
      tready_q <= 1'b1;
    end else begin
      tready_q <= (count_next != CountWidth'(GroupDepth));
    end
  end

  always_comb begin
    lane_rsp_o = '0;
    lane_rsp_o.tready = tready_q;
  end

  // Count nothing that a restart of the time base causes
  assign error_o = (error || fill) && !restart_i;

`ifndef SYNTHESIS
  property p_push_room;
    @(posedge clk_i) disable iff (!rst_ni) push |-> !fifo_full;
  endproperty
  property p_pop_data;
    @(posedge clk_i) disable iff (!rst_ni) pop |-> !fifo_empty;
  endproperty
  property p_ready_matches_room;
    @(posedge clk_i) disable iff (!rst_ni) tready_q |-> !fifo_full;
  endproperty
  property p_pop_only_in_slot;
    @(posedge clk_i) disable iff (!rst_ni) pop |-> pop_slot_i;
  endproperty
  property p_join_on_marker;
    @(posedge clk_i) disable iff (!rst_ni) pop && (lane_state_q == LaneWait) |-> head_marked;
  endproperty
  property p_no_pop_with_error;
    @(posedge clk_i) disable iff (!rst_ni) error |-> !pop && !push;
  endproperty
  property p_one_filler_in_a_row;
    @(posedge clk_i) disable iff (!rst_ni) push_fill |-> !filled_q;
  endproperty
  property p_filler_pops_in_sync;
    @(posedge clk_i) disable iff (!rst_ni) pop && head_filler |-> (lane_state_q == LaneSync);
  endproperty
  property p_trusted_before_push;
    @(posedge clk_i) disable iff (!rst_ni) push |-> trusted_q;
  endproperty
  property p_marker_pops_in_marker_frame;
    @(posedge clk_i) disable iff (!rst_ni) pop && head_marked |-> align_i || rejoin_i;
  endproperty
  a_push_room :
  assert property (p_push_room);
  a_pop_data :
  assert property (p_pop_data);
  a_ready_matches_room :
  assert property (p_ready_matches_room);
  a_pop_only_in_slot :
  assert property (p_pop_only_in_slot);
  a_join_on_marker :
  assert property (p_join_on_marker);
  a_no_pop_with_error :
  assert property (p_no_pop_with_error);
  a_marker_pops_in_marker_frame :
  assert property (p_marker_pops_in_marker_frame);
  a_one_filler_in_a_row :
  assert property (p_one_filler_in_a_row);
  a_filler_pops_in_sync :
  assert property (p_filler_pops_in_sync);
  a_trusted_before_push :
  assert property (p_trusted_before_push);
`endif

endmodule
