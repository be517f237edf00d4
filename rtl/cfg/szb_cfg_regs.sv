// Control, commit and status registers

module szb_cfg_regs
  import szb_pkg::*;
#(
    parameter szb_cfg_t Cfg = SzbCfgFull
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Register access, answered one cycle later
    input  logic                                       access_i,
    input  logic                                       write_i,
    input  logic                  [               5:0] word_i,
    input  logic                  [              31:0] wdata_i,
    input  logic                  [               3:0] strb_i,
    output logic                  [              31:0] rdata_o,
    output logic                                       error_o,
    input  logic                                       refused_i,
    // Commit queue
    output logic                                       push_o,
    output logic                                       fetch_image_o,
    output logic                                       fetch_list_o,
    output logic                                       group_o,
    output logic                  [               7:0] tag_o,
    output logic                  [      AxiAddrW-1:0] image_addr_o,
    output logic                  [              15:0] image_words_o,
    output logic                  [      AxiAddrW-1:0] list_addr_o,
    output logic                  [              12:0] list_entries_o,
    input  logic                                       full_i,
    input  logic                                       busy_i,
    input  logic                                       waiting_i,
    input  logic                                       swap_pending_i,
    input  logic                  [               7:0] result_tag_i,
    input  logic                  [               4:0] result_code_i,
    input  logic                                       result_valid_i,
    input  logic                  [               7:0] result_count_i,
    input  logic                                       commit_done_i,
    input  logic                                       commit_fail_i,
    input  logic                                       probe_change_i,
    // Bank and sequencer state
    input  logic                                       active_bank_i,
    input  logic                                       bank_valid_i,
    input  logic                                       holdoff_i,
    input  logic                  [  ProbeIdWidth-1:0] probe_id_i,
    input  logic                                       running_i,
    input  logic                                       group_open_i,
    input  logic                  [              31:0] firing_count_i,
    output logic                                       run_req_o,
    output logic                                       stop_req_o,
    // Status and events
    input  logic                                       rx_locked_i,
    input  logic                                       rx_lane_error_i,
    input  logic                                       delay_range_i,
    input  logic                                       sum_sat_i,
    input  logic                  [  Cfg.NumBeams-1:0] cmp_sat_i,
    input  logic                                       dma_idle_i,
    input  logic                                       dma_halted_i,
    input  logic                                       dma_line_done_i,
    input  logic                                       dma_line_drop_i,
    input  logic                                       dma_halt_i,
    input  logic                                       tx_fault_i,
    output logic                                       irq_o,
    // Transmit safety
    input  szb_safe_limits_t                           safe_limits_i,
    input  szb_safe_cause_t                            tx_cause_i,
    input  logic                                       tx_violation_i,
    input  logic                  [              23:0] tx_duty_used_i,
    output logic                                       tx_enable_o,
    output logic                                       tx_kick_o,
    output logic                                       tx_clear_o,
    // Cascade
    output szb_role_e                                  role_o,
    output logic                                       role_write_o,
    input  logic                                       synced_i,
    input  logic                                       link_up_i,
    input  szb_casc_leaf_status_t                      peer_leaf_i,
    input  szb_casc_root_status_t                      peer_root_i,
    input  logic                  [CommitTagWidth-1:0] active_tag_i,
    input  szb_casc_cause_t                            casc_cause_i,
    input  szb_casc_cause_t                            seq_cause_i,
    input  logic                  [      MaxBeams-1:0] casc_miss_i,
    input  logic                                       casc_drop_i,
    output logic                                       casc_error_o,
    output logic                                       casc_stop_o,
    output logic                                       casc_abort_o,
    output logic                                       casc_fault_o
);

  // Word addresses
  localparam logic [5:0] WordId = 6'h00;
  localparam logic [5:0] WordBuild = 6'h01;
  localparam logic [5:0] WordCtrl = 6'h02;
  localparam logic [5:0] WordStatus = 6'h03;
  localparam logic [5:0] WordSticky = 6'h04;
  localparam logic [5:0] WordIrqStatus = 6'h05;
  localparam logic [5:0] WordIrqEnable = 6'h06;
  localparam logic [5:0] WordCommit = 6'h08;
  localparam logic [5:0] WordImageAddrLo = 6'h09;
  localparam logic [5:0] WordImageAddrHi = 6'h0A;
  localparam logic [5:0] WordImageWords = 6'h0B;
  localparam logic [5:0] WordListAddrLo = 6'h0C;
  localparam logic [5:0] WordListAddrHi = 6'h0D;
  localparam logic [5:0] WordListEntries = 6'h0E;
  localparam logic [5:0] WordCommitResult = 6'h0F;
  localparam logic [5:0] WordRefusedCount = 6'h10;
  localparam logic [5:0] WordCommitFullCount = 6'h11;
  localparam logic [5:0] WordFiringCount = 6'h14;
  localparam logic [5:0] WordSumSatCount = 6'h15;
  localparam logic [5:0] WordCmpSatCount = 6'h16;
  localparam logic [5:0] WordTxCtrl = 6'h18;
  localparam logic [5:0] WordTxKick = 6'h19;
  localparam logic [5:0] WordTxClear = 6'h1A;
  localparam logic [5:0] WordTxStatus = 6'h1B;
  localparam logic [5:0] WordTxDutyUsed = 6'h1C;
  localparam logic [5:0] WordTxLimits = 6'h1D;
  localparam logic [5:0] WordTxDutyMax = 6'h1E;
  localparam logic [5:0] WordTxWatchdog = 6'h1F;
  localparam logic [5:0] WordCascCtrl = 6'h20;
  localparam logic [5:0] WordCascStatus = 6'h21;
  localparam logic [5:0] WordCascCause = 6'h22;
  localparam logic [5:0] WordCascMissCount = 6'h23;
  localparam logic [5:0] WordCascDropCount = 6'h24;

  localparam logic [31:0] KickKey = 32'h4B49_434B;
  localparam logic [31:0] ClearKey = 32'h434C_5246;

  localparam int unsigned IrqBits = 10;
  localparam int unsigned CauseBits = $bits(szb_casc_cause_t);
  // Causes that stop a running root after the line
  localparam szb_casc_cause_t StopCauses = '{
      link_loss: 1'b1,
      peer_unhealthy: 1'b1,
      frame_window: 1'b1,
      sync_error: 1'b1,
      default: 1'b0
  };
  localparam int unsigned StickyBits = 4;
  localparam logic [31:0] BuildValue = {
    8'(Cfg.NumTxProfiles), 4'b0, 4'(Cfg.NumBeams), 8'(Cfg.NumLanes), 8'(Cfg.NumChannels)
  };

  logic [31:0] strobe_mask;
  logic [31:0] wdata;
  logic do_write;
  logic do_read;
  logic ctrl_run;
  logic ctrl_stop;
  logic run_refused;
  logic commit_refused;
  logic key_refused;
  logic read_only;
  logic known;
  logic write_ok;
  logic tx_violation_q;
  logic clear_late;

  logic [31:0] image_addr_lo_q;
  logic [7:0] image_addr_hi_q;
  logic [15:0] image_words_q;
  logic [31:0] list_addr_lo_q;
  logic [7:0] list_addr_hi_q;
  logic [12:0] list_entries_q;
  logic [StickyBits-1:0] sticky_q;
  logic [IrqBits-1:0] irq_status_q;
  logic [IrqBits-1:0] irq_enable_q;
  logic [IrqBits-1:0] irq_events;
  logic [31:0] refused_count_q;
  logic [31:0] full_count_q;
  logic [31:0] sum_sat_count_q;
  logic [31:0] cmp_sat_count_q;
  logic [32:0] cmp_sat_sum;
  logic [$clog2(Cfg.NumBeams+1)-1:0] cmp_sat_events;
  logic [StickyBits-1:0] sticky_events;
  logic stop_waiting_q;
  logic tx_fault_q;
  logic tx_enable_q;
  logic run_q;
  logic stop_q;
  logic irq_q;
  logic [31:0] rdata_q;
  logic error_q;
  logic [31:0] status;

  // Cascade
  szb_role_e role_q;
  logic [1:0] role_wdata;
  logic role_write_q;
  logic casc_refused;
  logic peer_ok_q;
  logic peer_bad_q;
  logic casc_run_ok;
  szb_casc_cause_t cause_q;
  szb_casc_cause_t cause_events;
  logic casc_stop_q;
  logic casc_abort_q;
  logic casc_fault_q;
  logic [31:0] miss_count_q;
  logic [31:0] drop_count_q;
  logic [32:0] miss_sum;
  logic [$clog2(MaxBeams+1)-1:0] miss_events;
  logic [31:0] casc_status;

  // Apply byte strobes
  for (genvar b = 0; b < 4; b++) begin : g_strobe
    assign strobe_mask[8*b+:8] = {8{strb_i[b]}};
  end
  assign wdata = wdata_i & strobe_mask;

  // Classify the access
  always_comb begin
    known = 1'b1;
    read_only = 1'b0;
    unique case (word_i)
      WordId, WordBuild, WordStatus, WordCommitResult, WordFiringCount: read_only = 1'b1;
      WordTxStatus, WordTxDutyUsed, WordTxLimits, WordTxDutyMax, WordTxWatchdog: read_only = 1'b1;
      WordTxCtrl, WordTxKick, WordTxClear: ;
      WordCtrl, WordSticky, WordIrqStatus, WordIrqEnable, WordCommit: ;
      WordImageAddrLo, WordImageAddrHi, WordImageWords: ;
      WordListAddrLo, WordListAddrHi, WordListEntries: ;
      WordRefusedCount, WordCommitFullCount, WordSumSatCount, WordCmpSatCount: ;
      WordCascStatus: read_only = 1'b1;
      WordCascCtrl, WordCascCause, WordCascMissCount, WordCascDropCount: ;
      default: known = 1'b0;
    endcase
  end

  // Take RUN with STOP as a STOP, and refuse RUN while a STOP waits for its boundary
  assign ctrl_run = (word_i == WordCtrl) && wdata[0] && !wdata[1];
  assign ctrl_stop = (word_i == WordCtrl) && wdata[1];
  assign run_refused = ctrl_run && (holdoff_i || !bank_valid_i || tx_fault_i || stop_waiting_q
      || (role_q == RoleLeaf) || ((role_q == RoleRoot) && !casc_run_ok));
  assign commit_refused = (word_i == WordCommit) && full_i;

  // Take a key only when it is whole, and a clear only when no violation persisted in the cycle
  // before. The violation is registered here so that no port of the unit drives the clear. The
  // safety unit drops a clear that meets a violation in its own cycle, so such a write is
  // answered with PSLVERR too.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_violation_q <= 1'b0;
    end else begin
      tx_violation_q <= tx_violation_i;
    end
  end

  assign key_refused = ((word_i == WordTxKick) && (wdata != KickKey))
      || ((word_i == WordTxClear) && ((wdata != ClearKey) || tx_violation_q));
  assign clear_late = (word_i == WordTxClear) && tx_violation_i;
  assign write_ok = access_i && write_i && known && !read_only;
  assign do_write = write_ok && !run_refused && !commit_refused && !key_refused && !casc_refused;
  assign do_read = access_i && !write_i && known;

  // Queue a commit with the fetch registers as they stand
  assign push_o = do_write && (word_i == WordCommit);
  assign fetch_image_o = wdata[0];
  assign fetch_list_o = wdata[1];
  assign group_o = wdata[2];
  assign tag_o = wdata[15:8];
  assign image_addr_o = {image_addr_hi_q, image_addr_lo_q};
  assign image_words_o = image_words_q;
  assign list_addr_o = {list_addr_hi_q, list_addr_lo_q};
  assign list_entries_o = list_entries_q;

  // Pass kicks and clears to the safety unit in the access cycle. They are decoded apart from
  // the RUN and COMMIT refusals, which cannot apply to them, to keep the transmit fault and the
  // queue state off these outputs.
  assign tx_enable_o = tx_enable_q;
  assign tx_kick_o = write_ok && (word_i == WordTxKick) && (wdata == KickKey);
  assign tx_clear_o = write_ok && (word_i == WordTxClear) && (wdata == ClearKey) && !tx_violation_q;

  // Collect the interrupt events
  assign irq_events = {
    |cause_events,
    probe_change_i,
    tx_fault_i && !tx_fault_q,
    delay_range_i,
    rx_lane_error_i,
    dma_line_drop_i,
    dma_halt_i,
    dma_line_done_i,
    commit_fail_i,
    commit_done_i
  };

  // Write the registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      image_addr_lo_q <= '0;
      image_addr_hi_q <= '0;
      image_words_q   <= '0;
      list_addr_lo_q  <= '0;
      list_addr_hi_q  <= '0;
      list_entries_q  <= '0;
      irq_enable_q    <= '0;
      tx_enable_q     <= 1'b0;
      run_q           <= 1'b0;
      stop_q          <= 1'b0;
      stop_waiting_q  <= 1'b0;
    end else begin
      run_q          <= do_write && ctrl_run;
      stop_q         <= do_write && ctrl_stop;
      stop_waiting_q <= running_i && (stop_waiting_q || (do_write && ctrl_stop));
      if (do_write) begin
        unique case (word_i)
          WordIrqEnable:
          irq_enable_q <= (irq_enable_q & ~strobe_mask[IrqBits-1:0]) | wdata[IrqBits-1:0];
          WordImageAddrLo: image_addr_lo_q <= (image_addr_lo_q & ~strobe_mask) | wdata;
          WordImageAddrHi: image_addr_hi_q <= (image_addr_hi_q & ~strobe_mask[7:0]) | wdata[7:0];
          WordImageWords: image_words_q <= (image_words_q & ~strobe_mask[15:0]) | wdata[15:0];
          WordListAddrLo: list_addr_lo_q <= (list_addr_lo_q & ~strobe_mask) | wdata;
          WordListAddrHi: list_addr_hi_q <= (list_addr_hi_q & ~strobe_mask[7:0]) | wdata[7:0];
          WordListEntries: list_entries_q <= (list_entries_q & ~strobe_mask[12:0]) | wdata[12:0];
          WordTxCtrl: tx_enable_q <= (tx_enable_q & ~strobe_mask[0]) | wdata[0];
          default: ;
        endcase
      end
    end
  end

  // Set events over clears in the same cycle
  assign sticky_events = {|cmp_sat_i, rx_lane_error_i, sum_sat_i, delay_range_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sticky_q     <= '0;
      irq_status_q <= '0;
      tx_fault_q   <= 1'b0;
      irq_q        <= 1'b0;
    end else begin
      tx_fault_q <= tx_fault_i;
      if (do_write && word_i == WordSticky) begin
        sticky_q <= (sticky_q & ~wdata[StickyBits-1:0]) | sticky_events;
      end else begin
        sticky_q <= sticky_q | sticky_events;
      end
      if (do_write && word_i == WordIrqStatus) begin
        irq_status_q <= (irq_status_q & ~wdata[IrqBits-1:0]) | irq_events;
      end else begin
        irq_status_q <= irq_status_q | irq_events;
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  // Add every beam's compound saturation of the cycle
  always_comb begin
    cmp_sat_events = '0;
    for (int beam = 0; beam < Cfg.NumBeams; beam++) begin
      cmp_sat_events = cmp_sat_events + $bits(cmp_sat_events)'(cmp_sat_i[beam]);
    end
  end

  assign cmp_sat_sum = 33'(cmp_sat_count_q) + 33'(cmp_sat_events);

  // Count refusals and saturations
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_count_q <= '0;
      full_count_q    <= '0;
      sum_sat_count_q <= '0;
      cmp_sat_count_q <= '0;
    end else begin
      if (do_write && word_i == WordRefusedCount) begin
        refused_count_q <= '0;
      end else if (refused_i && !(&refused_count_q)) begin
        refused_count_q <= refused_count_q + 1'b1;
      end
      if (do_write && word_i == WordCommitFullCount) begin
        full_count_q <= '0;
      end else if (access_i && write_i && commit_refused && !(&full_count_q)) begin
        full_count_q <= full_count_q + 1'b1;
      end
      if (do_write && word_i == WordSumSatCount) begin
        sum_sat_count_q <= '0;
      end else if (sum_sat_i && !(&sum_sat_count_q)) begin
        sum_sat_count_q <= sum_sat_count_q + 1'b1;
      end
      if (do_write && word_i == WordCmpSatCount) begin
        cmp_sat_count_q <= '0;
      end else if (cmp_sat_sum[32]) begin
        cmp_sat_count_q <= '1;
      end else begin
        cmp_sat_count_q <= cmp_sat_sum[31:0];
      end
    end
  end

  // Gather the status
  assign status = {
    8'b0,
    probe_id_i,
    3'b0,
    group_open_i,
    tx_fault_i,
    sticky_q[0],
    swap_pending_i,
    waiting_i,
    busy_i,
    dma_halted_i,
    dma_idle_i,
    rx_locked_i,
    holdoff_i,
    bank_valid_i,
    active_bank_i,
    running_i
  };

  // Answer the access
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
      error_q <= 1'b0;
    end else if (access_i) begin
      error_q <= !known
          || (write_i && (read_only || run_refused || commit_refused || key_refused || clear_late
          || casc_refused));
      rdata_q <= '0;
      if (do_read) begin
        unique case (word_i)
          WordId: rdata_q <= BlockId;
          WordBuild: rdata_q <= BuildValue;
          WordStatus: rdata_q <= status;
          WordSticky: rdata_q <= 32'(sticky_q);
          WordIrqStatus: rdata_q <= 32'(irq_status_q);
          WordIrqEnable: rdata_q <= 32'(irq_enable_q);
          WordImageAddrLo: rdata_q <= image_addr_lo_q;
          WordImageAddrHi: rdata_q <= 32'(image_addr_hi_q);
          WordImageWords: rdata_q <= 32'(image_words_q);
          WordListAddrLo: rdata_q <= list_addr_lo_q;
          WordListAddrHi: rdata_q <= 32'(list_addr_hi_q);
          WordListEntries: rdata_q <= 32'(list_entries_q);
          WordCommitResult:
          rdata_q <= {result_count_i, 7'b0, result_valid_i, 3'b0, result_code_i, result_tag_i};
          WordRefusedCount: rdata_q <= refused_count_q;
          WordCommitFullCount: rdata_q <= full_count_q;
          WordFiringCount: rdata_q <= firing_count_i;
          WordSumSatCount: rdata_q <= sum_sat_count_q;
          WordCmpSatCount: rdata_q <= cmp_sat_count_q;
          WordTxCtrl: rdata_q <= 32'(tx_enable_q);
          WordTxStatus: rdata_q <= {22'b0, tx_violation_i, tx_fault_i, 3'b0, tx_cause_i};
          WordTxDutyUsed: rdata_q <= 32'(tx_duty_used_i);
          WordTxLimits:
          rdata_q <= {
            safe_limits_i.duty_block_log2,
            safe_limits_i.duty_blocks,
            2'b0,
            safe_limits_i.hv_max,
            safe_limits_i.burst_max
          };
          WordTxDutyMax: rdata_q <= 32'(safe_limits_i.duty_max);
          WordTxWatchdog: rdata_q <= 32'(safe_limits_i.watchdog_timeout);
          WordCascCtrl: rdata_q <= 32'(role_q);
          WordCascStatus: rdata_q <= casc_status;
          WordCascCause: rdata_q <= 32'(cause_q);
          WordCascMissCount: rdata_q <= miss_count_q;
          WordCascDropCount: rdata_q <= drop_count_q;
          default: rdata_q <= '0;
        endcase
      end
    end
  end

  assign rdata_o = rdata_q;
  assign error_o = error_q;
  assign run_req_o = run_q;
  assign stop_req_o = stop_q;
  assign irq_o = irq_q;

  // Take the role only while the sequencer is idle, and never the reserved value 3. The write
  // itself clears SYNCED and the pending state of the commit logic.
  assign role_wdata = strb_i[0] ? wdata_i[1:0] : role_q;
  assign casc_refused = (word_i == WordCascCtrl) && (running_i || (role_wdata == 2'd3));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      role_q       <= RoleSingle;
      role_write_q <= 1'b0;
    end else begin
      role_write_q <= do_write && (word_i == WordCascCtrl);
      if (do_write && word_i == WordCascCtrl) begin
        role_q <= szb_role_e'(role_wdata);
      end
    end
  end

  assign role_o = role_q;
  assign role_write_o = role_write_q;

  // Judge the leaf's latest status for RUN and for PEER_UNHEALTHY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_ok_q  <= 1'b0;
      peer_bad_q <= 1'b0;
    end else begin
      peer_ok_q <= peer_leaf_i.synced && !peer_leaf_i.fault && !peer_leaf_i.holdoff
          && !peer_leaf_i.casc_error && peer_leaf_i.start_ready && peer_leaf_i.active_valid
          && (peer_leaf_i.active_tag == active_tag_i);
      peer_bad_q <= (role_q == RoleRoot) && running_i && (peer_leaf_i.fault
          || peer_leaf_i.holdoff || peer_leaf_i.casc_error || !peer_leaf_i.synced);
    end
  end

  assign casc_run_ok = peer_ok_q && synced_i && link_up_i && (cause_q == '0);

  // Collect the cascade causes, setting over clears in the same cycle
  always_comb begin
    cause_events = casc_cause_i | seq_cause_i;
    cause_events.peer_unhealthy = casc_cause_i.peer_unhealthy || peer_bad_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_q      <= '0;
      casc_stop_q  <= 1'b0;
      casc_abort_q <= 1'b0;
      casc_fault_q <= 1'b0;
    end else begin
      if (do_write && word_i == WordCascCause) begin
        cause_q <= (cause_q & ~wdata[CauseBits-1:0]) | cause_events;
      end else begin
        cause_q <= cause_q | cause_events;
      end
      casc_stop_q <= (role_q == RoleRoot) && ((cause_q & StopCauses) != '0);
      casc_abort_q <= (role_q == RoleRoot) && ((cause_q & StopCauses) != '0) && peer_leaf_i.holdoff;
      casc_fault_q <= (role_q == RoleRoot) && ((cause_q & StopCauses) != '0) && peer_leaf_i.fault;
    end
  end

  assign casc_error_o = (cause_q != '0);
  assign casc_stop_o  = casc_stop_q;
  assign casc_abort_o = casc_abort_q;
  assign casc_fault_o = casc_fault_q;

  // Count the root's missed beam samples and the sender's dropped frames
  always_comb begin
    miss_events = '0;
    for (int beam = 0; beam < MaxBeams; beam++) begin
      miss_events = miss_events + $bits(miss_events)'(casc_miss_i[beam]);
    end
  end

  assign miss_sum = 33'(miss_count_q) + 33'(miss_events);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_count_q <= '0;
      drop_count_q <= '0;
    end else begin
      if (do_write && word_i == WordCascMissCount) begin
        miss_count_q <= '0;
      end else if (miss_sum[32]) begin
        miss_count_q <= '1;
      end else begin
        miss_count_q <= miss_sum[31:0];
      end
      if (do_write && word_i == WordCascDropCount) begin
        drop_count_q <= '0;
      end else if (casc_drop_i && !(&drop_count_q)) begin
        drop_count_q <= drop_count_q + 1'b1;
      end
    end
  end

  // Show the own state and the latest status of the other chip
  always_comb begin
    casc_status = '0;
    casc_status[0] = synced_i;
    casc_status[1] = link_up_i;
    casc_status[31:24] = active_tag_i;
    if (role_q == RoleRoot) begin
      casc_status[2] = peer_leaf_i.synced;
      casc_status[3] = !(peer_leaf_i.fault || peer_leaf_i.holdoff || peer_leaf_i.casc_error);
      casc_status[4] = peer_leaf_i.start_ready;
      casc_status[5] = peer_leaf_i.pending_valid;
      casc_status[6] = peer_leaf_i.active_valid;
      casc_status[15:8] = peer_leaf_i.active_tag;
      casc_status[23:16] = peer_leaf_i.pending_tag;
    end else if (role_q == RoleLeaf) begin
      casc_status[2] = peer_root_i.synced;
      casc_status[7] = peer_root_i.running;
    end
  end

`ifndef SYNTHESIS
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */
  // A refused commit leaves the queue alone
  property p_refused_commit;
    @(posedge clk_i) disable iff (!rst_ni) commit_refused |-> !push_o;
  endproperty
  a_refused_commit :
  assert property (p_refused_commit);

  // RUN never passes under the holdoff, a transmit fault or a waiting STOP
  property p_run_not_held;
    @(posedge clk_i) disable iff (!rst_ni) run_q |-> $past(
        !holdoff_i && bank_valid_i && !tx_fault_i && !stop_waiting_q
    ) && !stop_q;
  endproperty
  a_run_not_held :
  assert property (p_run_not_held);

  // A clear reaches the safety unit only after a cycle with no violation
  property p_clear_clean;
    @(posedge clk_i) disable iff (!rst_ni) tx_clear_o |-> !$past(
        tx_violation_i
    );
  endproperty
  a_clear_clean :
  assert property (p_clear_clean);

  // RUN never passes on a leaf, nor on a root without the cascade condition
  property p_run_cascade;
    @(posedge clk_i) disable iff (!rst_ni) run_q |-> $past(
        role_q != RoleLeaf && (role_q != RoleRoot || casc_run_ok)
    );
  endproperty
  a_run_cascade :
  assert property (p_run_cascade);

  // The role changes only by an accepted write while the sequencer is idle
  property p_role_idle;
    @(posedge clk_i) disable iff (!rst_ni) $changed(
        role_q
    ) |-> $past(
        do_write && word_i == WordCascCtrl && !running_i
    );
  endproperty
  a_role_idle :
  assert property (p_role_idle);

  // A cascade stop comes only from a cause of a root
  property p_stop_cause;
    @(posedge clk_i) disable iff (!rst_ni) casc_stop_o |-> $past(
        role_q == RoleRoot && (cause_q & StopCauses) != '0
    );
  endproperty
  a_stop_cause :
  assert property (p_stop_cause);

  // The separate decode of the keys agrees with the write decode
  property p_key_decode;
    @(posedge clk_i) disable iff (!rst_ni)
      (tx_kick_o == (do_write && word_i == WordTxKick))
          && (tx_clear_o == (do_write && word_i == WordTxClear));
  endproperty
  a_key_decode :
  assert property (p_key_decode);
`endif

endmodule
