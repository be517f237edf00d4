// Commit queue and bank control

module szb_cfg_commit
  import szb_pkg::*;
#(
    parameter szb_cfg_t Cfg = SzbCfgFull,
    localparam int unsigned ImageAddrWidth = $clog2(Cfg.ImageWords),
    localparam int unsigned ListAddrWidth = $clog2(Cfg.ListDepth)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Command queue
    input  logic                                       push_i,
    input  logic                                       fetch_image_i,
    input  logic                                       fetch_list_i,
    input  logic                                       group_i,
    input  logic                  [               7:0] tag_i,
    input  logic                  [      AxiAddrW-1:0] image_addr_i,
    input  logic                  [              15:0] image_words_i,
    input  logic                  [      AxiAddrW-1:0] list_addr_i,
    input  logic                  [              12:0] list_entries_i,
    output logic                                       full_o,
    output logic                                       busy_o,
    output logic                                       waiting_o,
    // Probe and sequencer
    input  logic                  [  ProbeIdWidth-1:0] probe_id_i,
    input  logic                                       run_req_i,
    input  logic                                       seq_idle_i,
    input  logic                                       swap_ack_i,
    input  logic                                       boundary_i,
    input  logic                                       group_open_i,
    input  logic                                       loader_busy_i,
    output logic                                       swap_req_o,
    output logic                                       swap_pending_o,
    output logic                                       active_bank_o,
    output logic                                       bank_valid_o,
    output logic                                       holdoff_o,
    output logic                  [              12:0] list_length_o,
    // Table fetch
    output szb_fetch_req_t                             fetch_req_o,
    input  logic                                       fetch_ack_i,
    input  logic                                       fetch_beat_valid_i,
    input  logic                  [      AxiDataW-1:0] fetch_beat_data_i,
    output logic                                       fetch_beat_ready_o,
    input  logic                                       fetch_done_i,
    input  logic                                       fetch_error_i,
    // Inactive bank port
    output logic                                       image_req_o,
    output logic                                       image_we_o,
    output logic                  [ImageAddrWidth-1:0] image_addr_o,
    output logic                  [              31:0] image_wdata_o,
    input  logic                  [              12:0] length_i,
    output logic                                       list_req_o,
    output logic                                       list_we_o,
    output logic                  [ ListAddrWidth-1:0] list_index_o,
    output logic                  [              63:0] list_wdata_o,
    // Validator
    output logic                                       valid_start_o,
    output logic                                       validating_o,
    output logic                                       valid_group_swap_o,
    input  logic                                       valid_done_i,
    input  szb_val_code_e                              valid_code_i,
    input  logic                                       valid_swap_ok_i,
    // Result
    output logic                  [               7:0] result_tag_o,
    output logic                  [               4:0] result_code_o,
    output logic                                       result_valid_o,
    output logic                  [               7:0] result_count_o,
    output logic                                       done_o,
    output logic                                       fail_o,
    output logic                                       probe_change_o,
    // Cascade
    input  szb_role_e                                  role_i,
    input  logic                                       role_write_i,
    input  szb_casc_leaf_status_t                      peer_leaf_i,
    output logic                  [CommitTagWidth-1:0] active_tag_o,
    output logic                                       active_valid_o,
    output logic                  [CommitTagWidth-1:0] pending_tag_o,
    output logic                                       pending_valid_o,
    output logic                  [              12:0] pending_length_o
);

  localparam int unsigned WordsPerBeat = AxiDataW / 32;
  localparam int unsigned EntriesPerBeat = AxiDataW / 64;
  localparam int unsigned LengthWord = 3;
  // The duty estimate behind a validator result is the safety unit's state this many cycles
  // before the result (its output register, the swap total, the swap flag and the result).
  localparam int unsigned DutySampleAge = 4;
  // The duty check counts the old bank's firings up to the latest swap: the firing in progress
  // and the next one by default, and up to 15 more of a group with the GROUP bit.
  localparam int unsigned BoundaryWidth = 5;
  localparam logic [BoundaryWidth-1:0] LatestSwap = BoundaryWidth'(2);
  localparam logic [BoundaryWidth-1:0] LatestGroupSwap = BoundaryWidth'(17);
  // The validator's live duty across a swap lags the safety unit by one cycle less than its
  // result, so taken this many cycles after a boundary it holds the state of the cycle after it
  localparam int unsigned EvalDelay = DutySampleAge;
  // Cycles after reset until a probe change can be told: the two synchronizer stages and probe_q
  localparam int unsigned ProbeSettle = 3;

  typedef struct packed {
    logic                fetch_image;
    logic                fetch_list;
    logic                group;
    logic [7:0]          tag;
    logic [AxiAddrW-1:0] image_addr;
    logic [15:0]         image_words;
    logic [AxiAddrW-1:0] list_addr;
    logic [12:0]         list_entries;
  } command_t;

  typedef enum logic [3:0] {
    StIdle,
    StImageReq,
    StImageData,
    StListReq,
    StListData,
    StValidate,
    StValidWait,
    StLength,
    StLengthWait,
    StSwap
  } state_e;

  state_e state_q;
  state_e state_d;
  command_t push_command;
  command_t exec_q;
  command_t wait_q;
  logic exec_valid_q;
  logic wait_valid_q;
  logic finish;
  logic fail;
  szb_val_code_e fail_code;

  logic image_too_long;
  logic list_too_long;
  logic fetch_active;
  logic fetch_list;
  logic [AxiDataW-1:0] beat_q;
  logic beat_valid_q;
  logic [1:0] part_q;
  logic last_part;
  logic [15:0] count_q;
  logic [15:0] total_q;
  logic fetch_done_q;
  logic fetch_error_q;
  logic write_part;
  logic fetch_finished;

  logic active_bank_q;
  logic bank_valid_q;
  logic holdoff_q;
  logic [12:0] list_length_q;
  logic [12:0] pending_length_q;
  logic [ProbeIdWidth-1:0] probe_q;
  logic [ProbeSettle-1:0] probe_settle_q;
  logic probe_change;
  logic probe_stale_q;
  logic run_pending_q;
  logic group_open_q;
  logic swap;
  logic [DutySampleAge-1:0] boundary_history_q;
  logic [BoundaryWidth-1:0] latest_swap;
  logic [BoundaryWidth-1:0] sample_boundaries;
  logic [BoundaryWidth-1:0] boundaries_next;
  logic [BoundaryWidth-1:0] boundaries_q;
  logic swap_pending;
  logic swap_ready;
  logic idle_swap;
  logic leaf;
  logic root;
  logic revalidate;
  logic role_stale_q;
  logic peer_match_q;
  logic [CommitTagWidth-1:0] active_tag_q;
  logic active_valid_q;
  logic group_swap;
  logic eval_point;
  logic [1:0] pass_cover;
  logic [1:0] eval_cover;
  logic [1:0] cover_q;
  logic leaf_covered;

  logic [7:0] result_tag_q;
  logic [4:0] result_code_q;
  logic result_valid_q;
  logic [7:0] result_count_q;
  logic done_q;
  logic fail_q;
  logic probe_change_q;

  // Queue the command
  assign push_command = '{
          fetch_image: fetch_image_i,
          fetch_list: fetch_list_i,
          group: group_i,
          tag: tag_i,
          image_addr: image_addr_i,
          image_words: image_words_i,
          list_addr: list_addr_i,
          list_entries: list_entries_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exec_q       <= '0;
      wait_q       <= '0;
      exec_valid_q <= 1'b0;
      wait_valid_q <= 1'b0;
    end else begin
      if (finish) begin
        exec_q       <= wait_q;
        exec_valid_q <= wait_valid_q;
        wait_valid_q <= 1'b0;
        if (push_i) begin
          if (wait_valid_q) begin
            wait_q       <= push_command;
            wait_valid_q <= 1'b1;
          end else begin
            exec_q       <= push_command;
            exec_valid_q <= 1'b1;
          end
        end
      end else if (push_i) begin
        if (!exec_valid_q) begin
          exec_q       <= push_command;
          exec_valid_q <= 1'b1;
        end else begin
          wait_q       <= push_command;
          wait_valid_q <= 1'b1;
        end
      end
    end
  end

  assign full_o = exec_valid_q && wait_valid_q;
  assign busy_o = exec_valid_q;
  assign waiting_o = wait_valid_q;

  // Check the fetch sizes before anything is written
  assign image_too_long = exec_q.fetch_image && (32'(exec_q.image_words) > Cfg.ImageWords);
  assign list_too_long = exec_q.fetch_list && (32'(exec_q.list_entries) > Cfg.ListDepth);

  // Validate a passed command again when the latest boundary of its duty check passes without
  // the swap, or after a role write, which clears the pending state. A leaf's check holds at
  // every boundary, so a leaf waits for its announced swap.
  assign leaf = (role_i == RoleLeaf);
  assign root = (role_i == RoleRoot);
  assign revalidate = role_write_i || (!leaf && boundaries_next == latest_swap);

  // A validation that a role write meets runs again after it, so that every pass that waits
  // for its swap was checked in the current role
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      role_stale_q <= 1'b0;
    end else if (role_write_i && (state_q == StValidate || state_q == StValidWait)) begin
      role_stale_q <= 1'b1;
    end else if (state_q == StValidate) begin
      role_stale_q <= 1'b0;
    end
  end

  // Sequence the command
  always_comb begin
    state_d   = state_q;
    finish    = 1'b0;
    fail      = 1'b0;
    fail_code = ValFetchError;
    unique case (state_q)
      StIdle: begin
        if (exec_valid_q) begin
          if (image_too_long || list_too_long) begin
            fail = 1'b1;
          end else if (exec_q.fetch_image && exec_q.image_words != '0) begin
            state_d = StImageReq;
          end else if (exec_q.fetch_list && exec_q.list_entries != '0) begin
            state_d = StListReq;
          end else begin
            state_d = StValidate;
          end
        end
      end

      StImageReq: begin
        if (fetch_ack_i) begin
          state_d = StImageData;
        end
      end

      StImageData: begin
        if (fetch_finished) begin
          if (fetch_error_q) begin
            fail = 1'b1;
          end else if (exec_q.fetch_list && exec_q.list_entries != '0) begin
            state_d = StListReq;
          end else begin
            state_d = StValidate;
          end
        end
      end

      StListReq: begin
        if (fetch_ack_i) begin
          state_d = StListData;
        end
      end

      StListData: begin
        if (fetch_finished) begin
          if (fetch_error_q) begin
            fail = 1'b1;
          end else begin
            state_d = StValidate;
          end
        end
      end

      StValidate: state_d = StValidWait;

      StValidWait: begin
        if (valid_done_i) begin
          if (valid_code_i == ValPass) begin
            state_d = (role_stale_q || role_write_i) ? StValidate : StLength;
          end else begin
            fail      = 1'b1;
            fail_code = valid_code_i;
          end
        end
      end

      StLength: state_d = role_write_i ? StValidate : StLengthWait;

      StLengthWait: state_d = revalidate ? StValidate : StSwap;

      // Check the duty again when the latest boundary of the check passes without the swap
      StSwap: begin
        if (swap) begin
          finish  = 1'b1;
          state_d = StIdle;
        end else if (revalidate) begin
          state_d = StValidate;
        end
      end

      default: state_d = StIdle;
    endcase

    if (fail) begin
      finish  = 1'b1;
      state_d = StIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else begin
      state_q <= state_d;
    end
  end

  // Request the table fetch
  assign fetch_list   = (state_q == StListReq) || (state_q == StListData);
  assign fetch_active = (state_q == StImageData) || (state_q == StListData);

  always_comb begin
    fetch_req_o = '0;
    if (state_q == StImageReq) begin
      fetch_req_o.valid = 1'b1;
      fetch_req_o.addr  = exec_q.image_addr;
      fetch_req_o.beats = 16'((17'(exec_q.image_words) + 17'(WordsPerBeat - 1)) >> 2);
    end else if (state_q == StListReq) begin
      fetch_req_o.valid   = 1'b1;
      fetch_req_o.addr    = exec_q.list_addr;
      fetch_req_o.beats   = (16'(exec_q.list_entries) + 16'(EntriesPerBeat - 1)) >> 1;
      fetch_req_o.to_list = 1'b1;
    end
  end

  // Take the next beat while the last part of the current one is written
  assign fetch_beat_ready_o = fetch_active && (!beat_valid_q || last_part);
  assign last_part = fetch_list ? (part_q == 2'(EntriesPerBeat - 1))
      : (part_q == 2'(WordsPerBeat - 1));
  assign write_part = beat_valid_q && !fetch_error_q && (count_q < total_q);
  assign fetch_finished = fetch_done_q && !beat_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q        <= '0;
      beat_valid_q  <= 1'b0;
      part_q        <= '0;
      count_q       <= '0;
      total_q       <= '0;
      fetch_done_q  <= 1'b0;
      fetch_error_q <= 1'b0;
    end else begin
      if (state_q == StImageReq || state_q == StListReq) begin
        count_q       <= '0;
        total_q       <= fetch_list ? 16'(exec_q.list_entries) : exec_q.image_words;
        fetch_done_q  <= 1'b0;
        fetch_error_q <= 1'b0;
        beat_valid_q  <= 1'b0;
      end else if (fetch_active) begin
        if (fetch_done_i) begin
          fetch_done_q <= 1'b1;
        end

        // Drop the rest of the fetch after an error
        if (fetch_error_i) begin
          fetch_error_q <= 1'b1;
          beat_valid_q  <= 1'b0;
        end else if (fetch_beat_valid_i && fetch_beat_ready_o) begin
          beat_q       <= fetch_beat_data_i;
          beat_valid_q <= 1'b1;
          part_q       <= '0;
        end else if (beat_valid_q) begin
          part_q <= part_q + 1'b1;
          if (last_part || fetch_error_q || count_q >= total_q) begin
            beat_valid_q <= 1'b0;
          end
        end

        if (write_part && !fetch_error_i) begin
          count_q <= count_q + 1'b1;
        end
      end
    end
  end

  // Drive the inactive bank port
  always_comb begin
    image_req_o   = 1'b0;
    image_we_o    = 1'b0;
    image_addr_o  = ImageAddrWidth'(LengthWord);
    image_wdata_o = beat_q[32*part_q+:32];
    list_req_o    = 1'b0;
    list_we_o     = 1'b0;
    list_index_o  = ListAddrWidth'(count_q);
    list_wdata_o  = beat_q[64*part_q[0]+:64];
    if (state_q == StImageData) begin
      image_req_o  = write_part && !fetch_error_i;
      image_we_o   = 1'b1;
      image_addr_o = ImageAddrWidth'(count_q);
    end else if (state_q == StListData) begin
      list_req_o = write_part && !fetch_error_i;
      list_we_o  = 1'b1;
    end else if (state_q == StLength) begin
      image_req_o = 1'b1;
    end
  end

  assign valid_start_o = (state_q == StValidate);
  assign validating_o = (state_q == StValidate) || (state_q == StValidWait);
  assign valid_group_swap_o = group_swap;

  // Watch the probe. The synchronizer in front shows its reset value for its first two cycles,
  // so the compare waits until both it and probe_q hold a sampled identifier.
  assign probe_change = probe_settle_q[ProbeSettle-1] && (probe_id_i != probe_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_q        <= '0;
      probe_settle_q <= '0;
    end else begin
      probe_q        <= probe_id_i;
      probe_settle_q <= {probe_settle_q[ProbeSettle-2:0], 1'b1};
    end
  end

  // Keep an idle swap off the RUN cycle and the next one, when the sequencer may be leaving idle.
  // A RUN that the sequencer turns down then cannot hold the swap back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_pending_q <= 1'b0;
    end else begin
      run_pending_q <= run_req_i;
    end
  end

  // Count the sequencer boundaries from the cycle of the duty estimate that the validator
  // checked. The check covers the old-bank firings up to its latest swap, so that boundary
  // passing without the swap sends the command back to the validator.
  assign group_swap  = exec_q.group && !leaf;
  assign latest_swap = group_swap ? LatestGroupSwap : LatestSwap;

  always_comb begin
    sample_boundaries = BoundaryWidth'(boundary_i);
    for (int age = 0; age < DutySampleAge; age++) begin
      if (boundary_history_q[age] && sample_boundaries != latest_swap) begin
        sample_boundaries = sample_boundaries + 1'b1;
      end
    end
  end

  assign boundaries_next = (boundary_i && boundaries_q != latest_swap) ? boundaries_q + 1'b1
      : boundaries_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boundary_history_q <= '0;
      boundaries_q       <= '0;
    end else begin
      boundary_history_q <= {boundary_history_q[DutySampleAge-2:0], boundary_i};
      if (state_q == StValidWait && valid_done_i) begin
        boundaries_q <= sample_boundaries;
      end else if (state_q inside {StLength, StLengthWait, StSwap}) begin
        boundaries_q <= boundaries_next;
      end else begin
        boundaries_q <= '0;
      end
    end
  end

  // Swap at a boundary, or at once while the sequencer is idle. A GROUP command asks only while
  // no group is open, so its swap never cuts one. The group state is taken a cycle late, which
  // is exact at a boundary because it changes only at boundaries and announcements.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_open_q <= 1'b0;
    end else begin
      group_open_q <= group_open_i;
    end
  end

  // A root asks for the swap at a boundary only while the leaf's latest status shows the same
  // tag pending. A leaf follows the root's announcements, so the GROUP bit does not hold it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_match_q <= 1'b0;
    end else begin
      peer_match_q <= peer_leaf_i.pending_valid && (peer_leaf_i.pending_tag == exec_q.tag);
    end
  end

  // Cover a leaf's boundaries with duty checks: bit 0 for its next boundary, bit 1 for the one
  // after. A check covers the first two boundaries after the estimate it takes, which counts the
  // old firings of both. The pass covers those after its own estimate, and at every boundary the
  // check of the estimate one cycle after it replaces the older ones.
  assign eval_point = boundary_history_q[EvalDelay-1];
  assign eval_cover = boundary_i ? {1'b0, valid_swap_ok_i} : {2{valid_swap_ok_i}};

  always_comb begin
    unique case (sample_boundaries)
      BoundaryWidth'(0): pass_cover = 2'b11;
      BoundaryWidth'(1): pass_cover = 2'b01;
      default: pass_cover = 2'b00;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cover_q <= '0;
    end else if (state_q == StValidWait && valid_done_i) begin
      cover_q <= pass_cover;
    end else if (state_q inside {StLength, StLengthWait, StSwap}) begin
      if (eval_point) begin
        cover_q <= eval_cover;
      end else if (boundary_i) begin
        cover_q <= {1'b0, cover_q[1]};
      end
    end else begin
      cover_q <= '0;
    end
  end

  // A leaf shows its pending tag, and takes an announcement of it, only while its next boundary
  // is covered
  assign leaf_covered = !leaf || cover_q[0];

  assign swap_pending = (state_q == StSwap);
  assign swap_ready = swap_pending && (leaf || !(exec_q.group && group_open_q));
  assign swap_req_o = swap_ready && (!root || peer_match_q) && leaf_covered;
  assign swap_pending_o = swap_pending;
  assign idle_swap = swap_ready && seq_idle_i && !run_pending_q && !run_req_i && !loader_busy_i;
  // The acknowledge of a root or a leaf answers the request of the cycle before, taken with the
  // leaf's status or the leaf's cover of that cycle. A leaf's check can end in the cycle before
  // its boundary, and the cover it replaces still covers that boundary.
  assign swap = (swap_ack_i && (root || leaf ? swap_pending : swap_req_o)) || idle_swap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_bank_q    <= 1'b0;
      bank_valid_q     <= 1'b0;
      holdoff_q        <= 1'b1;
      list_length_q    <= '0;
      pending_length_q <= '0;
      active_tag_q     <= '0;
      active_valid_q   <= 1'b0;
      probe_stale_q    <= 1'b0;
    end else begin
      if (state_q == StLengthWait) begin
        pending_length_q <= length_i;
      end

      if (swap) begin
        active_bank_q  <= !active_bank_q;
        bank_valid_q   <= 1'b1;
        list_length_q  <= pending_length_q;
        active_tag_q   <= exec_q.tag;
        active_valid_q <= 1'b1;
      end

      // Release the holdoff only for a bank checked against the current probe
      if (probe_change) begin
        holdoff_q     <= 1'b1;
        probe_stale_q <= 1'b1;
      end else begin
        if (swap && !probe_stale_q) begin
          holdoff_q <= 1'b0;
        end
        if (state_q == StValidate) begin
          probe_stale_q <= 1'b0;
        end
      end
    end
  end

  assign active_bank_o = active_bank_q;
  assign bank_valid_o = bank_valid_q;
  assign holdoff_o = holdoff_q;
  assign list_length_o = list_length_q;
  assign active_tag_o = active_tag_q;
  assign active_valid_o = active_valid_q;
  assign pending_tag_o = exec_q.tag;
  assign pending_valid_o = swap_pending && leaf_covered;
  assign pending_length_o = pending_length_q;

  // The health fields of the leaf's status belong to the RUN rule
  logic unused_peer;
  assign unused_peer = ^{peer_leaf_i.synced, peer_leaf_i.fault, peer_leaf_i.holdoff,
      peer_leaf_i.casc_error, peer_leaf_i.start_ready, peer_leaf_i.active_valid,
      peer_leaf_i.active_tag};

  // Post the result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_tag_q   <= '0;
      result_code_q  <= '0;
      result_valid_q <= 1'b0;
      result_count_q <= '0;
      done_q         <= 1'b0;
      fail_q         <= 1'b0;
      probe_change_q <= 1'b0;
    end else begin
      done_q         <= swap;
      fail_q         <= fail;
      probe_change_q <= probe_change;
      if (finish) begin
        result_tag_q   <= exec_q.tag;
        result_code_q  <= fail ? fail_code : ValPass;
        result_valid_q <= 1'b1;
        result_count_q <= result_count_q + 1'b1;
      end
    end
  end

  assign result_tag_o = result_tag_q;
  assign result_code_o = result_code_q;
  assign result_valid_o = result_valid_q;
  assign result_count_o = result_count_q;
  assign done_o = done_q;
  assign fail_o = fail_q;
  assign probe_change_o = probe_change_q;

`ifndef SYNTHESIS
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */
  // The queue holds at most two commands
  property p_queue_order;
    @(posedge clk_i) disable iff (!rst_ni) wait_valid_q |-> exec_valid_q;
  endproperty
  a_queue_order :
  assert property (p_queue_order);

  property p_no_push_when_full;
    @(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o;
  endproperty
  a_no_push_when_full :
  assert property (p_no_push_when_full);

  // Property 1: the bank swaps only at a boundary or while idle, after a pass
  property p_swap_after_pass;
    @(posedge clk_i) disable iff (!rst_ni) $changed(
        active_bank_q
    ) |-> $past(
        (swap_pending && swap_ack_i && boundary_i) || (swap_ready && seq_idle_i)
    );
  endproperty
  a_swap_after_pass :
  assert property (p_swap_after_pass);

  property p_swap_request_after_pass;
    @(posedge clk_i) disable iff (!rst_ni) $rose(
        swap_pending
    ) |-> $past(
        valid_done_i && valid_code_i == ValPass, 3
    );
  endproperty
  a_swap_request_after_pass :
  assert property (p_swap_request_after_pass);

  // Restate property 1 as single expressions for the proof tools
  logic past_bank_q;
  logic past_swap_allowed_q;
  logic pass_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_bank_q         <= 1'b0;
      past_swap_allowed_q <= 1'b0;
      pass_seen_q         <= 1'b0;
    end else begin
      past_bank_q <= active_bank_q;
      past_swap_allowed_q <= (swap_pending && swap_ack_i && boundary_i)
          || (swap_ready && seq_idle_i);
      if (state_q == StValidWait && valid_done_i && valid_code_i == ValPass) begin
        pass_seen_q <= 1'b1;
      end else if (swap || state_q == StValidate) begin
        pass_seen_q <= 1'b0;
      end
    end
  end

  a_swap_flat :
  assert property (@(posedge clk_i) !rst_ni || past_bank_q == active_bank_q || past_swap_allowed_q);

  a_pass_flat :
  assert property (@(posedge clk_i) !rst_ni || !swap_ready || pass_seen_q);

  // A running root swaps only while the leaf shows the same tag pending
  property p_root_swap_equal_tags;
    @(posedge clk_i) disable iff (!rst_ni) root && swap && swap_ack_i |-> $past(
        peer_match_q && swap_req_o
    );
  endproperty
  a_root_swap_equal_tags :
  assert property (p_root_swap_equal_tags);

  // A leaf swaps on its own only while idle and the root is not running
  property p_leaf_swap_own;
    @(posedge clk_i) disable iff (!rst_ni) leaf && swap |-> swap_ack_i || seq_idle_i;
  endproperty
  a_leaf_swap_own :
  assert property (p_leaf_swap_own);

  // The active tag names the command of the latest swap
  property p_active_tag;
    @(posedge clk_i) disable iff (!rst_ni) swap |=> active_valid_q && active_tag_q == $past(
        exec_q.tag
    );
  endproperty
  a_active_tag :
  assert property (p_active_tag);

  // A swap never follows a check that counted too few old-bank firings
  property p_swap_by_latest_boundary;
    @(posedge clk_i) disable iff (!rst_ni) swap && !leaf |-> boundaries_q != latest_swap;
  endproperty
  a_swap_by_latest_boundary :
  assert property (p_swap_by_latest_boundary);

  // A leaf swaps at a boundary only when a check covers it
  property p_leaf_swap_covered;
    @(posedge clk_i) disable iff (!rst_ni) leaf && swap && swap_ack_i |-> $past(cover_q[0]);
  endproperty
  a_leaf_swap_covered :
  assert property (p_leaf_swap_covered);

  // A leaf's boundaries are a PRI apart, never two within one check delay
  property p_leaf_boundary_spacing;
    @(posedge clk_i) disable iff (!rst_ni) leaf && boundary_i |-> !(|boundary_history_q);
  endproperty
  a_leaf_boundary_spacing :
  assert property (p_leaf_boundary_spacing);

  // A GROUP command never swaps in the middle of a group
  property p_group_swap_closed;
    @(posedge clk_i) disable iff (!rst_ni) swap && exec_q.group && !leaf |-> !group_open_i;
  endproperty
  a_group_swap_closed :
  assert property (p_group_swap_closed);

  // An acknowledge answers a pending swap at a boundary
  property p_ack_with_request;
    @(posedge clk_i) disable iff (!rst_ni)
      swap_ack_i |-> boundary_i && (root ? swap_pending && $past(
        swap_req_o
    ) : swap_req_o);
  endproperty
  a_ack_with_request :
  assert property (p_ack_with_request);

  // The fetch request holds until acknowledged
  property p_fetch_hold;
    @(posedge clk_i) disable iff (!rst_ni)
      fetch_req_o.valid && !fetch_ack_i |=> fetch_req_o.valid && $stable(
        fetch_req_o
    );
  endproperty
  a_fetch_hold :
  assert property (p_fetch_hold);

  // A fetch ends only after its request
  property p_done_in_fetch;
    @(posedge clk_i) disable iff (!rst_ni) fetch_done_i |-> fetch_active;
  endproperty
  a_done_in_fetch :
  assert property (p_done_in_fetch);

  // The validator answers only when started
  property p_done_when_validating;
    @(posedge clk_i) disable iff (!rst_ni) valid_done_i |-> state_q == StValidWait;
  endproperty
  a_done_when_validating :
  assert property (p_done_when_validating);
`endif

endmodule
