// Szolnok-BF receiver

module szb_rxin #(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull,
    parameter type axis_req_t = szb_pkg::szb_axis_req_t,
    parameter type axis_rsp_t = szb_pkg::szb_axis_rsp_t
) (
    input  logic                                                                      clk_i,
    // Assertions disable on the reset that the flops take asynchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  szb_pkg::szb_time_t                                                        time_i,
    input  logic                                                                      restart_i,
    input  axis_req_t             [       Cfg.NumLanes-1:0]                           lane_req_i,
    output axis_rsp_t             [       Cfg.NumLanes-1:0]                           lane_rsp_o,
    input  szb_pkg::szb_firing_t                                                      firing_i,
    input  szb_pkg::szb_load_t                                                        load_i,
    input  logic                                                                      load_done_i,
    output logic                                                                      elem_valid_o,
    output logic signed           [    Cfg.NumChannels-1:0][szb_pkg::SampleWidth-1:0] elem_sample_o,
    output logic                  [szb_pkg::FrameWidth-1:0]                           elem_index_o,
    output logic                                                                      elem_error_o,
    output logic                                                                      locked_o,
    output logic                                                                      lane_error_o,
    input  szb_pkg::szb_reg_req_t                                                     reg_req_i,
    output szb_pkg::szb_reg_rsp_t                                                     reg_rsp_o
);

  localparam int unsigned NumLanes = Cfg.NumLanes;
  localparam int unsigned Channels = szb_pkg::ChannelsPerLane;
  localparam int unsigned SampleWidth = szb_pkg::SampleWidth;
  localparam int unsigned FrameWidth = szb_pkg::FrameWidth;
  localparam int unsigned ChannelWidth = $clog2(Channels);
  localparam int unsigned MarkerPeriodLog2 = 6;
  localparam int unsigned SatCountWidth = 16;
  localparam int unsigned ShiftWidth = 4;
  localparam logic [FrameWidth-1:0] PresentDelay = 2;

  logic pop_slot;
  logic align;
  logic rejoin;
  logic marker_frame;
  logic [NumLanes-1:0] lane_ready;
  logic [NumLanes-1:0] lane_sync;
  logic [NumLanes-1:0] lane_error;
  logic [NumLanes-1:0] group_valid;
  logic [NumLanes-1:0][Channels-1:0][SampleWidth-1:0] group;

  assign pop_slot = (time_i.slot == '0);

  // Align and track the lock. A restart of the time base drops the lock as a
  // reset does, because the lock phase and index count in the old frames.
  logic locked_q;
  logic [FrameWidth-1:0] lock_index_q;
  logic [MarkerPeriodLog2-1:0] lock_phase_q;

  assign align = pop_slot && !restart_i && !locked_q && (&lane_ready);
  assign marker_frame = pop_slot && !restart_i && locked_q &&
      (time_i.frame[MarkerPeriodLog2-1:0] == lock_phase_q);
  assign rejoin = marker_frame && (|lane_sync);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      lock_index_q <= '0;
      lock_phase_q <= '0;
    end else if (restart_i) begin
      locked_q <= 1'b0;
      lock_index_q <= '0;
      lock_phase_q <= '0;
    end else if (align) begin
      locked_q <= 1'b1;
      lock_index_q <= time_i.frame + PresentDelay;
      lock_phase_q <= time_i.frame[MarkerPeriodLog2-1:0];
    end else if (locked_q && !(|lane_sync)) begin
      locked_q <= 1'b0;
    end
  end

  assign locked_o = locked_q;

  // Flag the first marker period after an alignment. A lane aligned on a
  // stray tuser cannot be told apart until its next marker, which comes
  // within this period.
  logic settle_q;
  logic [NumLanes-1:0] group_clean;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= 1'b0;
    end else if (restart_i) begin
      settle_q <= 1'b0;
    end else if (pop_slot) begin
      settle_q <= align || (settle_q && locked_q && !marker_frame);
    end
  end

  assign group_clean = settle_q ? '0 : group_valid;

  // Frame and queue each lane
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    szb_rxin_lane #(
        .axis_req_t(axis_req_t),
        .axis_rsp_t(axis_rsp_t)
    ) u_lane (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .lane_req_i   (lane_req_i[lane]),
        .lane_rsp_o   (lane_rsp_o[lane]),
        .restart_i    (restart_i),
        .pop_slot_i   (pop_slot),
        .align_i      (align),
        .rejoin_i     (rejoin),
        .confirm_i    (locked_q),
        .ready_o      (lane_ready[lane]),
        .sync_o       (lane_sync[lane]),
        .group_valid_o(group_valid[lane]),
        .group_o      (group[lane]),
        .error_o      (lane_error[lane])
    );
  end

  // Decode registers
  logic track;
  logic [ShiftWidth-1:0] shift;
  logic [NumLanes-1:0] dc_write;
  logic [ChannelWidth-1:0] dc_channel;
  logic signed [SampleWidth-1:0] dc_value;
  logic sat_clear;
  logic [ChannelWidth-1:0] read_channel;
  logic [NumLanes-1:0][SampleWidth-1:0] read_est;
  logic [NumLanes-1:0][SatCountWidth-1:0] read_sat;

  szb_rxin_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .reg_req_i     (reg_req_i),
      .reg_rsp_o     (reg_rsp_o),
      .locked_i      (locked_q),
      .sync_i        (lane_sync),
      .lock_index_i  (lock_index_q),
      .lane_error_i  (lane_error),
      .track_o       (track),
      .shift_o       (shift),
      .dc_write_o    (dc_write),
      .dc_channel_o  (dc_channel),
      .dc_value_o    (dc_value),
      .sat_clear_o   (sat_clear),
      .read_channel_o(read_channel),
      .read_est_i    (read_est),
      .read_sat_i    (read_sat),
      .lane_error_o  (lane_error_o)
  );

  // Remove DC per lane
  logic [NumLanes-1:0] chan_valid;
  logic [NumLanes-1:0][ChannelWidth-1:0] chan_index;
  logic [NumLanes-1:0] chan_bank;
  logic signed [NumLanes-1:0][SampleWidth-1:0] chan_sample;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_dc
    szb_rxin_dc u_dc (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .start_i       (pop_slot && !restart_i),
        .stop_i        (restart_i),
        .bank_i        (time_i.frame[0]),
        .group_valid_i (group_valid[lane]),
        .group_i       (group[lane]),
        .track_i       (track),
        .shift_i       (shift),
        .dc_write_i    (dc_write[lane]),
        .dc_channel_i  (dc_channel),
        .dc_value_i    (dc_value),
        .sat_clear_i   (sat_clear),
        .read_channel_i(read_channel),
        .read_est_o    (read_est[lane]),
        .read_sat_o    (read_sat[lane]),
        .out_valid_o   (chan_valid[lane]),
        .out_channel_o (chan_index[lane]),
        .out_bank_o    (chan_bank[lane]),
        .out_sample_o  (chan_sample[lane])
    );
  end

  // Mask, map and present
  szb_rxin_map #(
      .Cfg(Cfg)
  ) u_map (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .time_i       (time_i),
      .restart_i    (restart_i),
      .chan_valid_i (chan_valid[0]),
      .chan_index_i (chan_index[0]),
      .chan_bank_i  (chan_bank[0]),
      .chan_sample_i(chan_sample),
      .group_valid_i(group_clean),
      .firing_i     (firing_i),
      .load_i       (load_i),
      .load_done_i  (load_done_i),
      .elem_valid_o (elem_valid_o),
      .elem_sample_o(elem_sample_o),
      .elem_index_o (elem_index_o),
      .elem_error_o (elem_error_o)
  );

`ifndef SYNTHESIS
  logic [NumLanes-1:0] lane_error_last_q;
  logic [1:0] locked_history_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_error_last_q <= '0;
      locked_history_q  <= '0;
    end else begin
      lane_error_last_q <= lane_error;
      if (time_i.slot == szb_pkg::SlotWidth'(1)) begin
        locked_history_q <= {locked_history_q[0], locked_q};
      end
    end
  end

  property p_sync_needs_lock;
    @(posedge clk_i) disable iff (!rst_ni) (|lane_sync) |-> locked_q;
  endproperty
  property p_align_all_lanes;
    @(posedge clk_i) disable iff (!rst_ni) align |=> (lane_sync == ~lane_error_last_q);
  endproperty
  property p_lanes_in_step;
    @(posedge clk_i) disable iff (!rst_ni)
        (chan_valid == {NumLanes{chan_valid[0]}}) && (chan_index == {NumLanes{chan_index[0]}}) &&
        (chan_bank == {NumLanes{chan_bank[0]}});
  endproperty
  property p_clean_vector_locked;
    @(posedge clk_i) disable iff (!rst_ni) elem_valid_o && !elem_error_o |-> locked_history_q[1];
  endproperty
  // Check from the second edge of reset. A reset that starts low without an
  // edge, as random initialization gives, reaches the flops at the first edge.
  property p_no_tready_in_reset;
    @(posedge clk_i) !rst_ni ##1 !rst_ni |-> (lane_rsp_o == '0);
  endproperty
  a_sync_needs_lock :
  assert property (p_sync_needs_lock);
  a_align_all_lanes :
  assert property (p_align_all_lanes);
  a_lanes_in_step :
  assert property (p_lanes_in_step);
  a_clean_vector_locked :
  assert property (p_clean_vector_locked);
  a_no_tready_in_reset :
  assert property (p_no_tready_in_reset);
`endif

endmodule
