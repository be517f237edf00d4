// Bank swap proof harness

module szb_bank_swap_formal
  import szb_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          push_i,
    input logic                          fetch_image_i,
    input logic                          fetch_list_i,
    input logic                          group_i,
    input logic                  [  7:0] tag_i,
    input logic                  [ 39:0] image_addr_i,
    input logic                  [ 15:0] image_words_i,
    input logic                  [ 39:0] list_addr_i,
    input logic                  [ 12:0] list_entries_i,
    input logic                  [  7:0] probe_id_i,
    input logic                          run_req_i,
    input logic                          stop_req_i,
    input logic                          tx_fault_i,
    input logic                          loader_busy_i,
    input szb_safe_limits_t              limits_i,
    input logic                  [ 63:0] list_entry_i,
    input logic                          fetch_ack_i,
    input logic                          fetch_beat_valid_i,
    input logic                  [127:0] fetch_beat_data_i,
    input logic                          fetch_done_i,
    input logic                          fetch_error_i,
    input logic                  [ 12:0] length_i,
    input logic                          valid_done_i,
    input szb_val_code_e                 valid_code_i,
    input logic                          valid_swap_ok_i,
    input logic                          role_write_i,
    input logic                          sync_i,
    input szb_casc_announce_t            announce_i,
    input logic                          peer_running_i,
    input szb_casc_leaf_status_t         peer_leaf_i,
    input logic                  [  7:0] watch_tag_i
);

  // The role of the task, constant from reset
`ifdef LEAF
  localparam szb_role_e Role = RoleLeaf;
`elsif ROOT
  localparam szb_role_e Role = RoleRoot;
`else
  localparam szb_role_e Role = RoleSingle;
`endif

  localparam szb_cfg_t Cfg = '{
      NumChannels: 16,
      NumLanes: 2,
      NumBeams: 2,
      RingDepth: 1024,
      NumTxProfiles: 16,
      NumRxProfiles: 16,
      ImageWords: 4096,
      ListDepth: 16,
      AxiAddrWidth: 40,
      AxiDataWidth: 128,
      AxiIdWidth: 4,
      OutBufBeats: 512,
      ApbAddrWidth: 18,
      AccDepth: 4096
  };
  localparam int unsigned ImageAddrWidth = $clog2(Cfg.ImageWords);
  localparam int unsigned ListAddrWidth = $clog2(Cfg.ListDepth);

  // Commit logic outputs
  logic full;
  logic busy;
  logic waiting;
  logic swap_req;
  logic swap_pending;
  logic valid_group_swap;
  logic active_bank;
  logic bank_valid;
  logic holdoff;
  logic [12:0] list_length;
  szb_fetch_req_t fetch_req;
  logic fetch_beat_ready;
  logic image_req;
  logic image_we;
  logic [ImageAddrWidth-1:0] image_addr;
  logic [31:0] image_wdata;
  logic list_req;
  logic list_we;
  logic [ListAddrWidth-1:0] list_index;
  logic [63:0] list_wdata;
  logic valid_start;
  logic validating;
  logic [7:0] result_tag;
  logic [4:0] result_code;
  logic result_valid;
  logic [7:0] result_count;
  logic done;
  logic fail;
  logic probe_change;

  // Sequencer outputs
  szb_time_t time_base;
  szb_list_req_t list_rd_req;
  szb_list_rsp_t list_rd_rsp;
  logic swap_ack;
  szb_firing_t firing;
  logic boundary;
  logic seq_idle;
  logic running;
  logic [31:0] firing_count;
  logic [1:0] tx_flags;
  logic group_open;
  logic group_cut;

  // Cascade outputs
  logic [7:0] active_tag;
  logic active_valid;
  logic [7:0] pending_tag;
  logic pending_valid;
  logic [12:0] pending_length;
  logic synced;
  logic restart;
  szb_casc_cause_t seq_cause;
  szb_casc_announce_t announce;
  logic list_rd_pending;
  logic casc_flag;
  logic casc_running;
  logic quiet;

  szb_cfg_commit #(
      .Cfg(Cfg)
  ) u_commit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .push_i            (push_i),
      .fetch_image_i     (fetch_image_i),
      .fetch_list_i      (fetch_list_i),
      .group_i           (group_i),
      .tag_i             (tag_i),
      .image_addr_i      (image_addr_i),
      .image_words_i     (image_words_i),
      .list_addr_i       (list_addr_i),
      .list_entries_i    (list_entries_i),
      .full_o            (full),
      .busy_o            (busy),
      .waiting_o         (waiting),
      .probe_id_i        (probe_id_i),
      .run_req_i         (run_req_i),
      .seq_idle_i        (seq_idle),
      .swap_ack_i        (swap_ack),
      .boundary_i        (boundary),
      .group_open_i      (group_open),
      .loader_busy_i     (loader_busy_i),
      .swap_req_o        (swap_req),
      .swap_pending_o    (swap_pending),
      .active_bank_o     (active_bank),
      .bank_valid_o      (bank_valid),
      .holdoff_o         (holdoff),
      .list_length_o     (list_length),
      .fetch_req_o       (fetch_req),
      .fetch_ack_i       (fetch_ack_i),
      .fetch_beat_valid_i(fetch_beat_valid_i),
      .fetch_beat_data_i (fetch_beat_data_i),
      .fetch_beat_ready_o(fetch_beat_ready),
      .fetch_done_i      (fetch_done_i),
      .fetch_error_i     (fetch_error_i),
      .image_req_o       (image_req),
      .image_we_o        (image_we),
      .image_addr_o      (image_addr),
      .image_wdata_o     (image_wdata),
      .length_i          (length_i),
      .list_req_o        (list_req),
      .list_we_o         (list_we),
      .list_index_o      (list_index),
      .list_wdata_o      (list_wdata),
      .valid_start_o     (valid_start),
      .validating_o      (validating),
      .valid_group_swap_o(valid_group_swap),
      .valid_done_i      (valid_done_i),
      .valid_code_i      (valid_code_i),
      .valid_swap_ok_i   (valid_swap_ok_i),
      .result_tag_o      (result_tag),
      .result_code_o     (result_code),
      .result_valid_o    (result_valid),
      .result_count_o    (result_count),
      .done_o            (done),
      .fail_o            (fail),
      .probe_change_o    (probe_change),
      .role_i            (Role),
      .role_write_i      (role_write_i),
      .peer_leaf_i       (peer_leaf_i),
      .active_tag_o      (active_tag),
      .active_valid_o    (active_valid),
      .pending_tag_o     (pending_tag),
      .pending_valid_o   (pending_valid),
      .pending_length_o  (pending_length)
  );

  szb_seq #(
      .Cfg(Cfg)
  ) u_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .time_o           (time_base),
      .run_req_i        (run_req_i),
      .stop_req_i       (stop_req_i),
      .holdoff_i        (holdoff),
      .tx_fault_i       (tx_fault_i),
      .safe_limits_i    (limits_i),
      .bank_valid_i     (bank_valid),
      .active_bank_i    (active_bank),
      .list_length_i    (list_length),
      .list_rd_req_o    (list_rd_req),
      .list_rd_rsp_i    (list_rd_rsp),
      .swap_req_i       (swap_req),
      .swap_ack_o       (swap_ack),
      .firing_o         (firing),
      .boundary_o       (boundary),
      .seq_idle_o       (seq_idle),
      .running_o        (running),
      .firing_count_o   (firing_count),
      .tx_flags_o       (tx_flags),
      .group_open_o     (group_open),
      .group_cut_o      (group_cut),
      .role_i           (Role),
      .role_write_i     (role_write_i),
      .sync_i           (sync_i),
      .synced_o         (synced),
      .restart_o        (restart),
      .restart_req_o    (),
      .cause_o          (seq_cause),
      .announce_o       (announce),
      .announce_i       (announce_i),
      .peer_running_i   (peer_running_i),
      .active_tag_i     (active_tag),
      .active_valid_i   (active_valid),
      .pending_tag_i    (pending_tag),
      .pending_valid_i  (pending_valid),
      .pending_length_i (pending_length),
      .list_rd_pending_o(list_rd_pending),
      .casc_stop_i      (1'b0),
      .casc_abort_i     (1'b0),
      .casc_fault_i     (1'b0),
      .casc_flag_o      (casc_flag),
      .casc_running_o   (casc_running),
      .quiet_o          (quiet)
  );

  // Start in reset, and hold the limits out of reset (Top-level ports)
  logic started_q = 1'b0;
  szb_safe_limits_t limits_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    limits_q  <= limits_i;
  end

  always_comb begin
    assume (rst_ni == started_q);
    if (rst_ni) assume (limits_i == limits_q);
  end

  // Answer the list read after two cycles (Configuration and sequencer)
  logic [1:0] list_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_read_q <= '0;
    end else begin
      list_read_q <= {list_read_q[0], list_rd_req.valid};
    end
  end

  assign list_rd_rsp.valid = list_read_q[1];
  assign list_rd_rsp.entry = list_entry_i;

  // Write the role register only while the sequencer is idle (Registers)
  always_comb begin
    if (rst_ni && role_write_i) assume (!running);
  end

  // Announcements come from the link, each after the last word of its frame, so two are at
  // least a frame of link words apart (Link frames)
  logic [4:0] announce_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      announce_gap_q <= '1;
    end else if (announce_i.valid) begin
      announce_gap_q <= '0;
    end else if (announce_gap_q != '1) begin
      announce_gap_q <= announce_gap_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni && announce_i.valid) assume (announce_gap_q == '1);
  end

  // Push a commit only while the queue has room
  always_comb begin
    if (rst_ni && push_i) assume (!full);
  end

  // Answer the table fetch
  // A request is acknowledged, beats and done come only inside the fetch, the error only
  // with done, and a beat holds until taken (Configuration and DMA).
  logic fetch_open_q;
  logic beat_hold_q;
  logic [127:0] beat_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_open_q <= 1'b0;
      beat_hold_q  <= 1'b0;
      beat_data_q  <= '0;
    end else begin
      if (fetch_ack_i) fetch_open_q <= 1'b1;
      if (fetch_done_i) fetch_open_q <= 1'b0;
      beat_hold_q <= fetch_beat_valid_i && !fetch_beat_ready;
      beat_data_q <= fetch_beat_data_i;
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (fetch_ack_i) assume (fetch_req.valid && !fetch_open_q);
      if (fetch_beat_valid_i || fetch_done_i) assume (fetch_open_q);
      if (fetch_error_i) assume (fetch_done_i);
      if (beat_hold_q) assume (fetch_beat_valid_i && fetch_beat_data_i == beat_data_q);
    end
  end

  // Answer each validator start once, a cycle or more later
  logic valid_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_open_q <= 1'b0;
    end else if (valid_start) begin
      valid_open_q <= 1'b1;
    end else if (valid_done_i) begin
      valid_open_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_ni && valid_done_i) assume (valid_open_q && !valid_start);
  end

  // Observe the swap
  // Keep the bank of the last cycle, whether that cycle was a boundary that acknowledged
  // the swap or an idle one, and whether a pass came since the last validator start.
  logic bank_q;
  logic at_boundary_q;
  logic idle_q;
  logic pass_q;
  logic group_swap_q;
  logic group_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q        <= 1'b0;
      at_boundary_q <= 1'b0;
      idle_q        <= 1'b0;
      pass_q        <= 1'b0;
      group_swap_q  <= 1'b0;
      group_open_q  <= 1'b0;
    end else begin
      bank_q        <= active_bank;
      at_boundary_q <= boundary && swap_ack;
      idle_q        <= seq_idle;
      group_swap_q  <= valid_group_swap;
      group_open_q  <= group_open;
      if (valid_start || active_bank != bank_q) begin
        pass_q <= 1'b0;
      end
      if (valid_open_q && valid_done_i && valid_code_i == ValPass) begin
        pass_q <= 1'b1;
      end
    end
  end

  // Property 1: the bank swaps only at a firing boundary that acknowledged it, or while
  // the sequencer is idle and stays idle, and only after a validator pass. A leaf's idle
  // follows the root's status, which may show RUNNING in the cycle after the swap.
  a_swap_at_boundary :
  assert property (@(posedge clk_i) !rst_ni || active_bank == bank_q || at_boundary_q ||
      (idle_q && (seq_idle || Role == RoleLeaf)));

  a_swap_after_pass :
  assert property (@(posedge clk_i) !rst_ni || active_bank == bank_q || pass_q);

  // A GROUP command never swaps with a group open, and a cut closes an open group at a
  // boundary
  a_group_swap_closed :
  assert property (@(posedge clk_i) !rst_ni || Role == RoleLeaf || active_bank == bank_q ||
      !group_swap_q || !group_open_q);

  a_cut_with_group :
  assert property (@(posedge clk_i) !rst_ni || !group_cut || (group_open && boundary));

  // Property 1 on a leaf: the bank swaps at a boundary only after an announcement of the
  // pending tag, or while the leaf is idle and the root's status showed RUNNING clear. The
  // watched tag is any constant, so the proof holds for every tag. A boundary answers the
  // announcements before it, except one that arrived while the leaf was checking another
  // (CheckCycles before the boundary at most), which waits for the next boundary.
  localparam int unsigned CheckCycles = 8;

  logic [7:0] watch_q;
  logic announced_q;
  logic [3:0] announce_age_q;
  logic leaf_swap_q;
  logic peer_running_q;
  logic peer_running_past_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_tag_i;
  end

  always_comb begin
    if (rst_ni) assume (watch_tag_i == watch_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      announced_q         <= 1'b0;
      announce_age_q      <= '1;
      leaf_swap_q         <= 1'b0;
      peer_running_q      <= 1'b0;
      peer_running_past_q <= 1'b0;
    end else begin
      if (announce_i.valid && announce_i.tag == watch_tag_i) begin
        announced_q    <= 1'b1;
        announce_age_q <= '0;
      end else begin
        if (announce_age_q != '1) announce_age_q <= announce_age_q + 1'b1;
        if (boundary && announce_age_q >= 4'(CheckCycles)) announced_q <= 1'b0;
      end
      leaf_swap_q <= boundary && swap_ack && swap_pending &&
          (pending_tag != watch_tag_i || announced_q);
      peer_running_q <= peer_running_i;
      peer_running_past_q <= peer_running_q;
    end
  end

  a_leaf_swap_announced :
  assert property (@(posedge clk_i) !rst_ni || Role != RoleLeaf || active_bank == bank_q ||
      leaf_swap_q || (idle_q && !peer_running_past_q));

`ifdef LEAF
  // Auxiliary invariants for the induction of the leaf task
  // The harness cannot name the state types of szb_seq and szb_cfg_commit, so their codes
  // are repeated here. A changed code fails the proof rather than passing it.
  localparam logic [2:0] SeqArmed = 3'd1;
  localparam logic [2:0] SeqSwap = 3'd3;
  localparam logic [2:0] SeqRead = 3'd4;
  localparam logic [2:0] SeqFetch = 3'd5;
  localparam logic [2:0] SeqCheck = 3'd6;
  localparam logic [3:0] CommitIdle = 4'd0;
  localparam logic [3:0] CommitLength = 4'd7;
  localparam logic [3:0] CommitLengthWait = 4'd8;
  localparam logic [3:0] CommitSwap = 4'd9;

  logic checking;
  logic [3:0] age_bound;

  assign checking = u_seq.state_q inside {SeqCheck, SeqRead, SeqFetch, SeqSwap};

  // Bound the age of an announcement that arrived during the check, which starts with the take
  always_comb begin
    unique case (u_seq.state_q)
      SeqCheck: age_bound = 4'd0;
      SeqRead: age_bound = 4'd1;
      SeqFetch: age_bound = 4'd3;
      default: age_bound = 4'd4;
    endcase
  end

  a_leaf_never_armed :
  assert property (@(posedge clk_i) !rst_ni || u_seq.state_q != SeqArmed);

  a_leaf_read_answered :
  assert property (@(posedge clk_i) !rst_ni ||
      (u_seq.state_q == SeqFetch ? list_read_q inside {2'b01, 2'b10} :
       u_seq.state_q inside {SeqCheck, SeqRead, SeqSwap} ? list_read_q == 2'b00 : 1'b1));

  a_leaf_play_announced :
  assert property (@(posedge clk_i) !rst_ni || !checking || u_seq.play_q.tag != watch_q ||
      announced_q);

  a_leaf_held_announced :
  assert property (@(posedge clk_i) !rst_ni || !u_seq.held_valid_q ||
      u_seq.held_q.tag != watch_q || (announced_q && (!checking || announce_age_q <= age_bound)));

  a_leaf_pending_kept :
  assert property (@(posedge clk_i) !rst_ni ||
      !(u_seq.state_q inside {SeqRead, SeqFetch, SeqSwap}) || !u_seq.tag_pending_q ||
      (swap_pending && pending_tag == u_seq.play_q.tag));

  a_valid_open :
  assert property (@(posedge clk_i) !rst_ni || !valid_open_q || validating);

  a_exec_held :
  assert property (@(posedge clk_i) !rst_ni || u_commit.state_q == CommitIdle ||
      u_commit.exec_valid_q);

  a_pass_kept :
  assert property (@(posedge clk_i) !rst_ni ||
      !(u_commit.state_q inside {CommitLength, CommitLengthWait, CommitSwap}) || pass_q);
`endif

`ifdef ROOT
  // A root swaps at a boundary only when the leaf's status showed the pending tag in the
  // cycle from which the boundary took the request (two cycles before the acknowledge)
  logic [2:0] peer_match_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_match_q <= '0;
    end else begin
      peer_match_q <= {
        peer_match_q[1:0], peer_leaf_i.pending_valid && peer_leaf_i.pending_tag == pending_tag
      };
    end
  end

  a_root_swap_equal_tags :
  assert property (@(posedge clk_i) !rst_ni || Role != RoleRoot || active_bank == bank_q ||
      !at_boundary_q || peer_match_q[2]);
`endif

  // Only a root announces
  a_no_announce :
  assert property (@(posedge clk_i) !rst_ni || Role == RoleRoot || !announce.valid);

`ifndef LEAF
  // Reach an idle swap, a swap at the first boundary and one at a later boundary
  c_swap_at_boundary :
  cover property (@(posedge clk_i) rst_ni && active_bank != bank_q && at_boundary_q);

  c_swap_idle :
  cover property (@(posedge clk_i) rst_ni && active_bank != bank_q && idle_q);

  c_swap_after_firing :
  cover property (@(posedge clk_i) rst_ni && active_bank != bank_q && at_boundary_q &&
      firing_count != '0);

  // Reach a cut
  c_group_cut :
  cover property (@(posedge clk_i) rst_ni && group_cut);
`else
  // Reach a leaf's idle swap, its swap at an announced boundary and a firing after it
  c_leaf_swap_idle :
  cover property (@(posedge clk_i) rst_ni && active_bank != bank_q && idle_q);

  c_leaf_swap :
  cover property (@(posedge clk_i) rst_ni && active_bank != bank_q && leaf_swap_q);

  c_leaf_firing :
  cover property (@(posedge clk_i) rst_ni && firing.valid && firing_count != '0);
`endif

endmodule
