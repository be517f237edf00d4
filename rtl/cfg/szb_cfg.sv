// Configuration unit

module szb_cfg
  import szb_pkg::*;
#(
    parameter szb_cfg_t Cfg = SzbCfgFull,
    parameter type apb_req_t = szb_apb_req_t,
    parameter type apb_rsp_t = szb_apb_rsp_t
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  apb_req_t                                   apb_req_i,
    output apb_rsp_t                                   apb_rsp_o,
    input  logic                  [               7:0] probe_id_i,
    input  szb_safe_limits_t                           safe_limits_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The time base is part of the unit interface but not needed here
    input  szb_time_t                                  time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Sequencer
    output logic                                       run_req_o,
    output logic                                       stop_req_o,
    output logic                                       holdoff_o,
    output logic                                       bank_valid_o,
    output logic                                       active_bank_o,
    output logic                  [              12:0] list_length_o,
    input  szb_list_req_t                              list_rd_req_i,
    output szb_list_rsp_t                              list_rd_rsp_o,
    output logic                                       swap_req_o,
    input  logic                                       swap_ack_i,
    input  logic                                       boundary_i,
    input  logic                                       seq_idle_i,
    input  logic                                       running_i,
    input  logic                                       group_open_i,
    input  logic                  [              31:0] firing_count_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The loader needs only the profiles and the bank of the firing
    input  szb_firing_t                                firing_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output szb_load_t                                  load_o,
    output logic                                       load_done_o,
    // DMA
    output szb_fetch_req_t                             fetch_req_o,
    input  logic                                       fetch_ack_i,
    input  logic                                       fetch_beat_valid_i,
    input  logic                  [             127:0] fetch_beat_data_i,
    output logic                                       fetch_beat_ready_o,
    input  logic                                       fetch_done_i,
    input  logic                                       fetch_error_i,
    output szb_reg_req_t                               dma_reg_req_o,
    input  szb_reg_rsp_t                               dma_reg_rsp_i,
    output szb_reg_req_t                               rx_reg_req_o,
    input  szb_reg_rsp_t                               rx_reg_rsp_i,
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
    input  szb_safe_cause_t                            tx_cause_i,
    input  logic                                       tx_violation_i,
    input  logic                  [              23:0] duty_used_i,
    output logic                                       tx_enable_o,
    output logic                                       tx_kick_o,
    output logic                                       tx_clear_o,
    // Cascade
    output szb_role_e                                  role_o,
    output logic                                       role_write_o,
    input  logic                                       synced_i,
    input  logic                                       quiet_i,
    input  szb_casc_cause_t                            seq_cause_i,
    input  logic                                       list_rd_pending_i,
    output logic                  [CommitTagWidth-1:0] active_tag_o,
    output logic                                       active_valid_o,
    output logic                  [CommitTagWidth-1:0] pending_tag_o,
    output logic                                       pending_valid_o,
    output logic                  [              12:0] pending_length_o,
    output logic                                       casc_stop_o,
    output logic                                       casc_abort_o,
    output logic                                       casc_fault_o,
    input  logic                                       link_up_i,
    input  szb_casc_leaf_status_t                      peer_leaf_i,
    input  szb_casc_root_status_t                      peer_root_i,
    input  szb_casc_cause_t                            casc_cause_i,
    input  logic                  [      MaxBeams-1:0] casc_miss_i,
    input  logic                                       casc_drop_i,
    output szb_casc_leaf_status_t                      leaf_status_o,
    output szb_casc_root_status_t                      root_status_o
);

  localparam int unsigned ImageAddrWidth = $clog2(Cfg.ImageWords);
  localparam int unsigned ListAddrWidth = $clog2(Cfg.ListDepth);

  // Register access
  logic reg_access;
  logic reg_write;
  logic [5:0] reg_word;
  logic [31:0] reg_wdata;
  logic [3:0] reg_strb;
  logic [31:0] reg_rdata;
  logic reg_error;
  logic refused;

  // Commit queue
  logic push;
  logic fetch_image;
  logic fetch_list;
  logic group;
  logic [7:0] tag;
  logic [AxiAddrW-1:0] image_addr;
  logic [15:0] image_words;
  logic [AxiAddrW-1:0] list_addr;
  logic [12:0] list_entries;
  logic full;
  logic busy;
  logic waiting;
  logic [7:0] result_tag;
  logic [4:0] result_code;
  logic result_valid;
  logic [7:0] result_count;
  logic commit_done;
  logic commit_fail;
  logic probe_change;
  logic run_req;
  logic stop_req;
  logic active_bank;
  logic bank_valid;
  logic holdoff;
  logic swap_req;
  logic swap_pending;

  // Validator
  logic valid_start;
  logic validating;
  logic valid_group_swap;
  logic valid_image_req;
  logic [ImageAddrWidth-1:0] valid_image_addr;
  logic valid_list_req;
  logic [11:0] valid_list_index;
  logic valid_busy;
  logic valid_swap_ok;
  logic valid_done;
  szb_val_code_e valid_code;

  // Inactive bank ports
  logic window_image_req;
  logic window_image_we;
  logic [ImageAddrWidth-1:0] window_image_addr;
  logic [31:0] window_image_wdata;
  logic window_list_req;
  logic window_list_we;
  logic [ListAddrWidth-1:0] window_list_index;
  logic [63:0] window_list_wdata;
  logic commit_image_req;
  logic commit_image_we;
  logic [ImageAddrWidth-1:0] commit_image_addr;
  logic [31:0] commit_image_wdata;
  logic commit_list_req;
  logic commit_list_we;
  logic [ListAddrWidth-1:0] commit_list_index;
  logic [63:0] commit_list_wdata;
  logic image_req;
  logic image_we;
  logic [ImageAddrWidth-1:0] image_addr_mux;
  logic [31:0] image_wdata;
  logic [31:0] image_rdata;
  logic list_req;
  logic list_we;
  logic [ListAddrWidth-1:0] list_index;
  logic [63:0] list_wdata;
  logic [63:0] list_rdata;

  // Loader and sequencer reads
  logic load_req;
  logic [ImageAddrWidth-1:0] load_addr;
  logic [31:0] load_rdata;
  logic loader_busy;
  logic [63:0] seq_rdata;
  logic seq_valid_q;
  logic pending_read;
  logic pending_read_q;
  szb_list_rsp_t list_rsp_q;

  // Cascade
  szb_role_e role;
  logic role_write;
  logic [CommitTagWidth-1:0] active_tag;
  logic active_valid;
  logic [CommitTagWidth-1:0] pending_tag;
  logic pending_valid;
  logic casc_error;
  szb_casc_leaf_status_t leaf_status_q;
  szb_casc_root_status_t root_status_q;

  szb_cfg_apb #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_apb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .apb_req_i    (apb_req_i),
      .apb_rsp_o    (apb_rsp_o),
      .reg_access_o (reg_access),
      .reg_write_o  (reg_write),
      .reg_word_o   (reg_word),
      .reg_wdata_o  (reg_wdata),
      .reg_strb_o   (reg_strb),
      .reg_rdata_i  (reg_rdata),
      .reg_error_i  (reg_error),
      .refused_o    (refused),
      .dma_reg_req_o(dma_reg_req_o),
      .dma_reg_rsp_i(dma_reg_rsp_i),
      .rx_reg_req_o (rx_reg_req_o),
      .rx_reg_rsp_i (rx_reg_rsp_i),
      .locked_i     (busy),
      .image_req_o  (window_image_req),
      .image_we_o   (window_image_we),
      .image_addr_o (window_image_addr),
      .image_wdata_o(window_image_wdata),
      .image_rdata_i(image_rdata),
      .list_req_o   (window_list_req),
      .list_we_o    (window_list_we),
      .list_index_o (window_list_index),
      .list_wdata_o (window_list_wdata),
      .list_rdata_i (list_rdata)
  );

  szb_cfg_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .access_i       (reg_access),
      .write_i        (reg_write),
      .word_i         (reg_word),
      .wdata_i        (reg_wdata),
      .strb_i         (reg_strb),
      .rdata_o        (reg_rdata),
      .error_o        (reg_error),
      .refused_i      (refused),
      .push_o         (push),
      .fetch_image_o  (fetch_image),
      .fetch_list_o   (fetch_list),
      .group_o        (group),
      .tag_o          (tag),
      .image_addr_o   (image_addr),
      .image_words_o  (image_words),
      .list_addr_o    (list_addr),
      .list_entries_o (list_entries),
      .full_i         (full),
      .busy_i         (busy),
      .waiting_i      (waiting),
      .swap_pending_i (swap_pending),
      .result_tag_i   (result_tag),
      .result_code_i  (result_code),
      .result_valid_i (result_valid),
      .result_count_i (result_count),
      .commit_done_i  (commit_done),
      .commit_fail_i  (commit_fail),
      .probe_change_i (probe_change),
      .active_bank_i  (active_bank),
      .bank_valid_i   (bank_valid),
      .holdoff_i      (holdoff),
      .probe_id_i     (probe_id_i),
      .running_i      (running_i),
      .group_open_i   (group_open_i),
      .firing_count_i (firing_count_i),
      .run_req_o      (run_req),
      .stop_req_o     (stop_req),
      .rx_locked_i    (rx_locked_i),
      .rx_lane_error_i(rx_lane_error_i),
      .delay_range_i  (delay_range_i),
      .sum_sat_i      (sum_sat_i),
      .cmp_sat_i      (cmp_sat_i),
      .dma_idle_i     (dma_idle_i),
      .dma_halted_i   (dma_halted_i),
      .dma_line_done_i(dma_line_done_i),
      .dma_line_drop_i(dma_line_drop_i),
      .dma_halt_i     (dma_halt_i),
      .tx_fault_i     (tx_fault_i),
      .irq_o          (irq_o),
      .safe_limits_i  (safe_limits_i),
      .tx_cause_i     (tx_cause_i),
      .tx_violation_i (tx_violation_i),
      .tx_duty_used_i (duty_used_i),
      .tx_enable_o    (tx_enable_o),
      .tx_kick_o      (tx_kick_o),
      .tx_clear_o     (tx_clear_o),
      .role_o         (role),
      .role_write_o   (role_write),
      .synced_i       (synced_i),
      .link_up_i      (link_up_i),
      .peer_leaf_i    (peer_leaf_i),
      .peer_root_i    (peer_root_i),
      .active_tag_i   (active_tag),
      .casc_cause_i   (casc_cause_i),
      .seq_cause_i    (seq_cause_i),
      .casc_miss_i    (casc_miss_i),
      .casc_drop_i    (casc_drop_i),
      .casc_error_o   (casc_error),
      .casc_stop_o    (casc_stop_o),
      .casc_abort_o   (casc_abort_o),
      .casc_fault_o   (casc_fault_o)
  );

  szb_cfg_commit #(
      .Cfg(Cfg)
  ) u_commit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .push_i            (push),
      .fetch_image_i     (fetch_image),
      .fetch_list_i      (fetch_list),
      .group_i           (group),
      .tag_i             (tag),
      .image_addr_i      (image_addr),
      .image_words_i     (image_words),
      .list_addr_i       (list_addr),
      .list_entries_i    (list_entries),
      .full_o            (full),
      .busy_o            (busy),
      .waiting_o         (waiting),
      .probe_id_i        (probe_id_i),
      .run_req_i         (run_req),
      .seq_idle_i        (seq_idle_i),
      .swap_ack_i        (swap_ack_i),
      .boundary_i        (boundary_i),
      .group_open_i      (group_open_i),
      .loader_busy_i     (loader_busy),
      .swap_req_o        (swap_req),
      .swap_pending_o    (swap_pending),
      .active_bank_o     (active_bank),
      .bank_valid_o      (bank_valid),
      .holdoff_o         (holdoff),
      .list_length_o     (list_length_o),
      .fetch_req_o       (fetch_req_o),
      .fetch_ack_i       (fetch_ack_i),
      .fetch_beat_valid_i(fetch_beat_valid_i),
      .fetch_beat_data_i (fetch_beat_data_i),
      .fetch_beat_ready_o(fetch_beat_ready_o),
      .fetch_done_i      (fetch_done_i),
      .fetch_error_i     (fetch_error_i),
      .image_req_o       (commit_image_req),
      .image_we_o        (commit_image_we),
      .image_addr_o      (commit_image_addr),
      .image_wdata_o     (commit_image_wdata),
      .length_i          (image_rdata[12:0]),
      .list_req_o        (commit_list_req),
      .list_we_o         (commit_list_we),
      .list_index_o      (commit_list_index),
      .list_wdata_o      (commit_list_wdata),
      .valid_start_o     (valid_start),
      .validating_o      (validating),
      .valid_group_swap_o(valid_group_swap),
      .valid_done_i      (valid_done),
      .valid_code_i      (valid_code),
      .valid_swap_ok_i   (valid_swap_ok),
      .result_tag_o      (result_tag),
      .result_code_o     (result_code),
      .result_valid_o    (result_valid),
      .result_count_o    (result_count),
      .done_o            (commit_done),
      .fail_o            (commit_fail),
      .probe_change_o    (probe_change),
      .role_i            (role),
      .role_write_i      (role_write),
      .peer_leaf_i       (peer_leaf_i),
      .active_tag_o      (active_tag),
      .active_valid_o    (active_valid),
      .pending_tag_o     (pending_tag),
      .pending_valid_o   (pending_valid),
      .pending_length_o  (pending_length_o)
  );

  szb_valid #(
      .Cfg(Cfg)
  ) u_valid (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (valid_start),
      .group_swap_i (valid_group_swap),
      .probe_id_i   (probe_id_i),
      .safe_limits_i(safe_limits_i),
      .duty_used_i  (duty_used_i),
      .img_req_o    (valid_image_req),
      .img_addr_o   (valid_image_addr),
      .img_rdata_i  (image_rdata),
      .list_req_o   (valid_list_req),
      .list_index_o (valid_list_index),
      .list_rdata_i (list_rdata),
      .busy_o       (valid_busy),
      .done_o       (valid_done),
      .code_o       (valid_code),
      .swap_ok_o    (valid_swap_ok)
  );

  // Give the inactive bank to the validator, the command or the windows
  always_comb begin
    if (validating) begin
      image_req      = valid_image_req;
      image_we       = 1'b0;
      image_addr_mux = valid_image_addr;
      image_wdata    = '0;
      list_req       = valid_list_req;
      list_we        = 1'b0;
      list_index     = ListAddrWidth'(valid_list_index);
      list_wdata     = '0;
    end else if (busy) begin
      image_req      = commit_image_req;
      image_we       = commit_image_we;
      image_addr_mux = commit_image_addr;
      image_wdata    = commit_image_wdata;
      list_req       = commit_list_req;
      list_we        = commit_list_we;
      list_index     = commit_list_index;
      list_wdata     = commit_list_wdata;
      // A leaf checks an announcement of its pending tag against the pending list
      if (pending_read) begin
        list_req   = 1'b1;
        list_we    = 1'b0;
        list_index = ListAddrWidth'(list_rd_req_i.index);
      end
    end else begin
      image_req      = window_image_req;
      image_we       = window_image_we;
      image_addr_mux = window_image_addr;
      image_wdata    = window_image_wdata;
      list_req       = window_list_req;
      list_we        = window_list_we;
      list_index     = window_list_index;
      list_wdata     = window_list_wdata;
    end
  end

  // A leaf's line tag names the root's bank, while its loader reads its own active bank
  logic load_bank;
  assign load_bank = (role == RoleLeaf) ? active_bank : firing_i.bank;

  szb_cfg_loader #(
      .Cfg(Cfg)
  ) u_loader (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (firing_i.valid),
      .tx_profile_i (firing_i.tx_profile),
      .rx_profile_i (firing_i.rx_profile),
      .bank_i       (load_bank),
      .active_bank_i(active_bank),
      .ram_req_o    (load_req),
      .ram_addr_o   (load_addr),
      .ram_rdata_i  (load_rdata),
      .load_o       (load_o),
      .load_done_o  (load_done_o),
      .busy_o       (loader_busy)
  );

  szb_cfg_banks #(
      .Cfg(Cfg)
  ) u_banks (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .active_bank_i(active_bank),
      .load_req_i   (load_req),
      .load_addr_i  (load_addr),
      .load_rdata_o (load_rdata),
      .seq_req_i    (list_rd_req_i.valid && !pending_read),
      .seq_index_i  (ListAddrWidth'(list_rd_req_i.index)),
      .seq_rdata_o  (seq_rdata),
      .image_req_i  (image_req),
      .image_we_i   (image_we),
      .image_addr_i (image_addr_mux),
      .image_wdata_i(image_wdata),
      .image_rdata_o(image_rdata),
      .list_req_i   (list_req),
      .list_we_i    (list_we),
      .list_index_i (list_index),
      .list_wdata_i (list_wdata),
      .list_rdata_o (list_rdata)
  );

  // Answer list reads two cycles after the request, from the pending list when asked
  assign pending_read = list_rd_req_i.valid && list_rd_pending_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_valid_q    <= '0;
      pending_read_q <= 1'b0;
      list_rsp_q     <= '0;
    end else begin
      seq_valid_q      <= list_rd_req_i.valid;
      pending_read_q   <= pending_read;
      list_rsp_q.valid <= seq_valid_q;
      if (seq_valid_q) begin
        list_rsp_q.entry <= pending_read_q ? list_rdata : seq_rdata;
      end
    end
  end

  // Compose the status words that the link sends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaf_status_q <= '0;
      root_status_q <= '0;
    end else begin
      leaf_status_q.synced        <= synced_i;
      leaf_status_q.fault         <= tx_fault_i;
      leaf_status_q.holdoff       <= holdoff;
      leaf_status_q.casc_error    <= casc_error;
      leaf_status_q.start_ready   <= active_valid && quiet_i;
      leaf_status_q.pending_valid <= pending_valid;
      leaf_status_q.active_valid  <= active_valid;
      leaf_status_q.pending_tag   <= pending_tag;
      leaf_status_q.active_tag    <= active_tag;
      root_status_q.synced        <= synced_i;
      root_status_q.running       <= running_i;
    end
  end

  assign leaf_status_o = leaf_status_q;
  assign root_status_o = root_status_q;
  assign role_o = role;
  assign role_write_o = role_write;
  assign active_tag_o = active_tag;
  assign active_valid_o = active_valid;
  assign pending_tag_o = pending_tag;
  assign pending_valid_o = pending_valid;

  assign list_rd_rsp_o = list_rsp_q;
  assign run_req_o = run_req;
  assign stop_req_o = stop_req;
  assign holdoff_o = holdoff;
  assign bank_valid_o = bank_valid;
  assign active_bank_o = active_bank;
  assign swap_req_o = swap_req;

`ifndef SYNTHESIS
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */
  // The validator owns the inactive bank while it runs
  property p_validator_exclusive;
    @(posedge clk_i) disable iff (!rst_ni) (valid_image_req || valid_list_req) |-> validating;
  endproperty
  a_validator_exclusive :
  assert property (p_validator_exclusive);

  property p_validator_busy;
    @(posedge clk_i) disable iff (!rst_ni) valid_busy |-> validating;
  endproperty
  a_validator_busy :
  assert property (p_validator_busy);

  // The sequencer reads answer in exactly two cycles
  property p_list_latency;
    @(posedge clk_i) disable iff (!rst_ni) list_rd_req_i.valid |-> ##2 list_rd_rsp_o.valid;
  endproperty
  a_list_latency :
  assert property (p_list_latency);

  // A leaf reads the pending list only while its command waits for the swap
  property p_pending_read;
    @(posedge clk_i) disable iff (!rst_ni) pending_read |-> pending_valid && !validating
        && !commit_list_req && role == RoleLeaf;
  endproperty
  a_pending_read :
  assert property (p_pending_read);

  // The windows are idle while a command holds the bank
  property p_window_idle_when_busy;
    @(posedge clk_i) disable iff (!rst_ni) busy |-> !(window_image_req || window_list_req);
  endproperty
  a_window_idle_when_busy :
  assert property (p_window_idle_when_busy);
`endif

endmodule
