// Cascade control testbench

module tb_casc;
  import szb_pkg::*;

  localparam szb_cfg_t Cfg = SzbCfgReduced;
  localparam int ImageWords = Cfg.ImageWords;
  localparam int UsedWords = image_used_words(Cfg);
  localparam int NumTx = Cfg.NumTxProfiles;
  localparam int NumRx = Cfg.NumRxProfiles;
  localparam int RxBase = rx_base(Cfg);
  localparam int ListLength = 4;
  localparam int Pri = 600;
  localparam longint unsigned Watchdog = 3_000_000;
  // Duty window of the limits below: one block of 2**4 cycles
  localparam int DutyWindow = 16;

  // Field positions
  localparam int StRunning = 0;
  localparam int StActiveBank = 1;
  localparam int IrqCascade = 9;
  localparam int CauseLinkLoss = 0;
  localparam int CausePeerUnhealthy = 1;
  localparam int CauseSyncError = 3;
  localparam int CauseLate = 4;
  localparam int CauseEntry = 5;
  localparam int CauseTag = 6;

  localparam int unsigned RngSeed = 32'h2468_ACE1;
  localparam string UnitName = "casc";
  localparam int UnitErrorsShown = 100;
  `include "szb_unit_check.svh"
  `include "tb_unit_common.svh"

  logic rst_n = 1'b0;

  // Ports of the configuration unit
  szb_apb_req_t apb_req = '0;
  szb_apb_rsp_t apb_rsp;
  logic [7:0] probe_id = 8'h5A;
  szb_safe_limits_t safe_limits = '{
      burst_max: '1,
      duty_block_log2: 8'd4,
      duty_blocks: 4'd0,
      duty_max: '1,
      hv_max: 2'd3,
      watchdog_timeout: '1
  };
  szb_time_t time_base;
  logic run_req, stop_req, holdoff, bank_valid, active_bank;
  logic [12:0] list_length;
  szb_list_req_t list_rd_req;
  szb_list_rsp_t list_rd_rsp;
  logic swap_req, swap_ack, seq_boundary, seq_idle, running, group_open, group_cut;
  logic [31:0] firing_count;
  szb_firing_t firing;
  logic [1:0] tx_flags;
  szb_load_t load;
  logic load_done;
  szb_fetch_req_t fetch_req;
  logic fetch_beat_ready;
  szb_reg_req_t dma_reg_req, rx_reg_req;
  logic irq;
  logic tx_enable, tx_kick, tx_clear;
  logic tx_fault = 1'b0;

  // Cascade signals
  szb_role_e role;
  logic role_write;
  logic synced;
  logic restart;
  logic quiet;
  szb_casc_cause_t seq_cause;
  szb_casc_announce_t announce_out;
  szb_casc_announce_t announce_in = '0;
  logic list_rd_pending;
  logic [7:0] active_tag, pending_tag;
  logic active_valid, pending_valid;
  logic [12:0] pending_length;
  logic casc_stop, casc_abort, casc_fault, casc_flag, casc_running;
  logic sync = 1'b0;
  logic link_up = 1'b0;
  szb_casc_leaf_status_t peer_leaf = '0;
  szb_casc_root_status_t peer_root = '0;
  szb_casc_cause_t casc_cause = '0;
  logic [MaxBeams-1:0] casc_miss = '0;
  logic casc_drop = 1'b0;
  szb_casc_leaf_status_t leaf_status;
  szb_casc_root_status_t root_status;

  // Inputs of the other units, idle
  logic fetch_ack = 1'b0;
  logic fetch_beat_valid = 1'b0;
  logic [127:0] fetch_beat_data = '0;
  logic fetch_done = 1'b0;
  logic fetch_error = 1'b0;
  szb_reg_rsp_t dma_reg_rsp = '0, rx_reg_rsp = '0;
  logic rx_locked = 1'b1;
  logic rx_lane_error = 1'b0;
  logic delay_range = 1'b0;
  logic sum_sat = 1'b0;
  logic [Cfg.NumBeams-1:0] cmp_sat = '0;
  logic dma_idle = 1'b1;
  logic dma_halted = 1'b0;
  logic dma_line_done = 1'b0;
  logic dma_line_drop = 1'b0;
  logic dma_halt = 1'b0;
  szb_safe_cause_t tx_cause = '0;
  logic tx_violation = 1'b0;
  logic [23:0] duty_used = '0;

  `include "tb_cfg_dut.svh"

  szb_seq #(
      .Cfg(Cfg)
  ) u_seq (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .time_o           (time_base),
      .run_req_i        (run_req),
      .stop_req_i       (stop_req),
      .holdoff_i        (holdoff),
      .tx_fault_i       (tx_fault),
      .safe_limits_i    (safe_limits),
      .bank_valid_i     (bank_valid),
      .active_bank_i    (active_bank),
      .list_length_i    (list_length),
      .list_rd_req_o    (list_rd_req),
      .list_rd_rsp_i    (list_rd_rsp),
      .swap_req_i       (swap_req),
      .swap_ack_o       (swap_ack),
      .firing_o         (firing),
      .boundary_o       (seq_boundary),
      .seq_idle_o       (seq_idle),
      .running_o        (running),
      .firing_count_o   (firing_count),
      .tx_flags_o       (tx_flags),
      .group_open_o     (group_open),
      .group_cut_o      (group_cut),
      .role_i           (role),
      .role_write_i     (role_write),
      .sync_i           (sync),
      .synced_o         (synced),
      .restart_o        (restart),
      .restart_req_o    (),
      .cause_o          (seq_cause),
      .announce_o       (announce_out),
      .announce_i       (announce_in),
      .peer_running_i   (peer_root.running),
      .active_tag_i     (active_tag),
      .active_valid_i   (active_valid),
      .pending_tag_i    (pending_tag),
      .pending_valid_i  (pending_valid),
      .pending_length_i (pending_length),
      .list_rd_pending_o(list_rd_pending),
      .casc_stop_i      (casc_stop),
      .casc_abort_i     (casc_abort),
      .casc_fault_i     (casc_fault),
      .casc_flag_o      (casc_flag),
      .casc_running_o   (casc_running),
      .quiet_o          (quiet)
  );

  `include "tb_cfg_access.svh"

  // Scratch image and list, and the lists of both banks as the test loaded them
  logic [31:0] image_a[ImageWords];
  logic [63:0] list_a[ListLength];
  logic [63:0] list_model[2][ListLength];
  int model_active = 0;
  int results = 0;

  // Build an image that the validator passes, with a list whose entries name the variant
  function automatic void make_image(input int variant, input bit good = 1'b1,
                                     input int length = ListLength);
    logic [31:0] crc;
    for (int w = 0; w < ImageWords; w++) image_a[w] = '0;
    image_a[0] = good ? ImageMagic : ~ImageMagic;
    image_a[1] = {24'b0, probe_id};
    image_a[2] = {16'b0, 8'(NumRx), 8'(NumTx)};
    image_a[3] = 32'(length);
    for (int r = 0; r < NumRx; r++) image_a[RxBase+64*r] = {8'b0, 8'd32, 16'd49280};
    for (int j = 0; j < ListLength; j++) begin
      list_a[j] = {9'b0, 3'd1, 20'(Pri), 16'(100 * variant + j), 8'((variant + j) % NumRx),
                   8'((variant + 2 * j) % NumTx)};
    end
    crc = '1;
    for (int w = 0; w < UsedWords; w++) crc = crc_word(crc, (w == 4 || w == 5) ? 32'b0 : image_a[w]);
    image_a[4] = ~crc;
    crc = '1;
    for (int j = 0; j < length; j++) begin
      crc = crc_word(crc, list_a[j][31:0]);
      crc = crc_word(crc, list_a[j][63:32]);
    end
    image_a[5] = ~crc;
  endfunction

  // Load the scratch image and list into the inactive bank through the windows
  task automatic window_load();
    for (int w = 0; w < UsedWords; w++) wr(ImageWindow + 18'(4 * w), image_a[w], 1'b0, 4'hF, "image");
    for (int j = 0; j < ListLength; j++) begin
      wr(ListWindow + 18'(8 * j), list_a[j][31:0], 1'b0, 4'hF, "list");
      wr(ListWindow + 18'(8 * j + 4), list_a[j][63:32], 1'b0, 4'hF, "list");
    end
  endtask

  // Commit the scratch image with a tag and wait for its result
  task automatic commit(input logic [7:0] tag, input bit expect_pass, input string what);
    logic [31:0] result;
    int polls;
    wr(AddrCommit, {16'b0, tag, 8'b0}, 1'b0, 4'hF, what);
    results++;
    polls = 0;
    do begin
      rd(AddrResult, result);
      polls++;
      if (polls > 5000) check_abort($sformatf("%s: no commit result", what));
    end while (result[31:24] != 8'(results));
    check(result[7:0] == tag && ((result[15:8] == 8'(ValPass)) == expect_pass), $sformatf(
          "%s: result %h, expected tag %h and %0s", what, result, tag,
          expect_pass ? "a pass" : "a fail"));
  endtask

  // Load a variant into the inactive bank, commit it and keep its list in the model
  task automatic load_commit(input int variant, input logic [7:0] tag, input string what,
                             input int length = ListLength);
    make_image(variant, 1'b1, length);
    window_load();
    wr(AddrCommit, {16'b0, tag, 8'b0}, 1'b0, 4'hF, what);
    results++;
    for (int j = 0; j < ListLength; j++) list_model[1-model_active][j] = list_a[j];
  endtask

  // Wait for the command's result (the swap may come later)
  task automatic wait_result(input logic [7:0] tag, input string what);
    logic [31:0] result;
    int polls;
    polls = 0;
    do begin
      rd(AddrResult, result);
      polls++;
      if (polls > 5000) check_abort($sformatf("%s: no commit result", what));
    end while (result[31:24] != 8'(results) && !pending_valid);
  endtask

  task automatic wait_pending(input logic [7:0] tag, input string what);
    int cycles;
    cycles = 0;
    while (!(pending_valid && pending_tag == tag)) begin
      step();
      cycles++;
      if (cycles > 100000) check_abort($sformatf("%s: tag %h never pending", what, tag));
    end
  endtask

  // Time base model, restarted by the testbench's own count of the sync latency
  longint unsigned frame_model = 0;
  int unsigned slot_model = 0;
  bit restart_model = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_model <= 0;
      slot_model  <= 0;
    end else if (restart_model) begin
      frame_model <= 0;
      slot_model  <= 0;
    end else if (slot_model == SlotsPerFrame - 1) begin
      frame_model <= frame_model + 1;
      slot_model  <= 0;
    end else begin
      slot_model <= slot_model + 1;
    end
  end

  // Raise sync for one cycle and expect frame 0 slot 0 SyncLatency cycles after the cycle in
  // which the register sees it. With restart, load the model in the cycle before.
  task automatic sync_edge(input bit expect_restart);
    sync = 1'b1;
    step();
    sync = 1'b0;
    if (expect_restart) begin
      step(SyncLatency - 1);
      restart_model = 1'b1;
      step();
      restart_model = 1'b0;
    end else begin
      step(SyncLatency);
    end
  endtask

  // Step to the start of slot 0 of a frame minus a number of cycles
  task automatic to_frame(input longint unsigned frame, input int unsigned early = 0);
    longint unsigned target;
    longint unsigned now_cycle;
    now_cycle = frame_model * SlotsPerFrame + slot_model;
    target = frame * SlotsPerFrame - early;
    if (target < now_cycle) check_abort($sformatf("frame %0d already passed", frame));
    step(int'(target - now_cycle));
  endtask

  // Records
  szb_firing_t firings[$];
  longint unsigned firing_frames[$];
  szb_casc_announce_t announced[$];
  longint unsigned boundary_frames[$];
  int swaps_at_boundary = 0;
  int causes_seen = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (firing.valid) begin
        firings.push_back(firing);
        firing_frames.push_back(frame_model);
      end
      if (announce_out.valid) announced.push_back(announce_out);
      if (seq_boundary) boundary_frames.push_back(frame_model);
      if (swap_ack) swaps_at_boundary++;
    end
  end

  task automatic clear_records();
    firings.delete();
    firing_frames.delete();
    announced.delete();
    boundary_frames.delete();
    swaps_at_boundary = 0;
  endtask

  // Send an announcement from the link, valid for one cycle
  task automatic announce(input int unsigned number, input int unsigned index,
                          input logic [63:0] entry, input bit bank, input logic [7:0] tag,
                          input longint unsigned start);
    announce_in.valid = 1'b1;
    announce_in.firing = number;
    announce_in.index = 12'(index);
    announce_in.entry = entry;
    announce_in.bank = bank;
    announce_in.tag = tag;
    announce_in.start_frame = 32'(start);
    step();
    announce_in = '0;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    model_active = 0;
    results = 0;
  endtask

  // A leaf status that passes every RUN condition on a tag
  function automatic szb_casc_leaf_status_t healthy_leaf(input logic [7:0] tag);
    szb_casc_leaf_status_t status;
    status = '0;
    status.synced = 1'b1;
    status.start_ready = 1'b1;
    status.active_valid = 1'b1;
    status.active_tag = tag;
    return status;
  endfunction

  task automatic expect_run_refused(input string what);
    logic [31:0] refused_before;
    rd(AddrRefused, refused_before);
    step(4);
    wr(AddrCtrl, 32'h1, 1'b1, 4'hF, what);
    step(4);
    check(!running, $sformatf("%s: sequencer stays idle", what));
    rd_check(AddrRefused, refused_before + 1, '1, $sformatf("%s: counted in REFUSED_COUNT", what));
  endtask

  // Check a leaf firing against its announcement
  task automatic expect_leaf_firing(input int unsigned number, input logic [63:0] entry,
                                    input bit bank, input longint unsigned start,
                                    input string what);
    szb_list_entry_t decoded;
    decoded = entry;
    check(firings.size() == 1, $sformatf("%s: %0d firings, expected 1", what, firings.size()));
    if (firings.size() == 1) begin
      check(firings[0].firing == number && firings[0].start_frame == 32'(start)
            && firings[0].bank == bank && firings[0].line == decoded.line
            && firings[0].tx_profile == decoded.tx_profile
            && firings[0].rx_profile == decoded.rx_profile, $sformatf(
            "%s: firing %0d start %0d bank %0d line %0d, expected %0d %0d %0d %0d", what,
            firings[0].firing, firings[0].start_frame, firings[0].bank, firings[0].line, number,
            start, bank, decoded.line));
      check(firing_frames[0] <= start && start - firing_frames[0] <= SetupFrames, $sformatf(
            "%s: firing set up in frame %0d for start %0d", what, firing_frames[0], start));
    end
  endtask

  logic [31:0] value;
  longint unsigned start;
  logic [63:0] bad_entry;
  bit leaf_bank;

  initial begin
    step(2);
    do_reset();

    // ------------------------------------------------------------------
    $display("casc: role register and reset values");
    rd_check(AddrCascCtrl, 32'd0, '1, "role after reset is SINGLE");
    rd_check(AddrCascStatus, 32'd0, '1, "status after reset");
    rd_check(AddrCascCause, 32'd0, '1, "causes after reset");
    wr(AddrCascCtrl, 32'd3, 1'b1, 4'hF, "role 3 refused");
    rd_check(AddrCascCtrl, 32'd0, '1, "refused role write leaves SINGLE");
    wr(AddrCascCtrl, 32'd2, 1'b0, 4'hF, "role LEAF");
    rd_check(AddrCascCtrl, 32'd2, '1, "role LEAF reads back");
    wr(AddrCtrl, 32'h1, 1'b1, 4'hF, "RUN on a leaf");
    wr(AddrCascCtrl, 32'd0, 1'b0, 4'hF, "role SINGLE");

    // ------------------------------------------------------------------
    $display("casc: sync ignored in SINGLE role");
    to_frame(frame_model + 2, 5);
    sync_edge(1'b0);
    check(!synced && time_base.frame == 32'(frame_model) && time_base.slot == 4'(slot_model),
          "SINGLE: no restart and no SYNCED");
    rd_check(AddrCascCause, 32'd0, '1, "SINGLE: no cause from sync");

    // ------------------------------------------------------------------
    $display("casc: sync restart of an idle leaf");
    wr(AddrCascCtrl, 32'd2, 1'b0, 4'hF, "role LEAF");
    to_frame(frame_model + 3, 7);
    sync_edge(1'b1);
    check(restart && time_base.frame == '0 && time_base.slot == '0,
          $sformatf("restart: frame %0d slot %0d in cycle e + SyncLatency", time_base.frame,
                    time_base.slot));
    check(synced, "restart sets SYNCED");
    step(20);
    check(time_base.frame == 32'(frame_model) && time_base.slot == 4'(slot_model),
          "time base follows the model after the restart");
    rd_check(AddrCascStatus, 32'h1, 32'h1, "CASC_STATUS.SYNCED");
    wr(AddrCascCtrl, 32'd2, 1'b0, 4'hF, "role write");
    step(2);
    check(!synced, "role write clears SYNCED");
    to_frame(frame_model + 2, 3);
    sync_edge(1'b1);
    check(synced, "restart sets SYNCED again");

    // ------------------------------------------------------------------
    $display("casc: idle swap on a leaf while the root is not running");
    load_commit(1, 8'h11, "leaf first commit");
    wait_result(8'h11, "leaf first commit");
    step(20);
    check(active_valid && active_tag == 8'h11 && bank_valid && !pending_valid,
          "leaf swaps at once while the root is not running");
    model_active = active_bank;
    rd_check(AddrCascStatus, {8'h11, 24'h1}, 32'hFF00_0001, "own active tag in CASC_STATUS");
    step(4);
    check(leaf_status.active_valid && leaf_status.active_tag == 8'h11 && leaf_status.synced
          && !leaf_status.pending_valid, "leaf status word shows the active tag");
    check(leaf_status.start_ready, "leaf that played nothing is START_READY once ACTIVE_VALID");

    // ------------------------------------------------------------------
    $display("casc: pending tag held while the root runs");
    peer_root.running = 1'b1;
    peer_root.synced = 1'b1;
    step(4);
    load_commit(2, 8'h22, "leaf second commit");
    wait_pending(8'h22, "leaf second commit");
    step(200);
    check(pending_valid && pending_tag == 8'h22 && active_tag == 8'h11 && active_bank ==
          model_active[0], "leaf keeps the pass pending while the root runs");
    check(leaf_status.pending_valid && leaf_status.pending_tag == 8'h22,
          "leaf status word shows the pending tag");

    // ------------------------------------------------------------------
    $display("casc: leaf plays an announcement of its active tag");
    clear_records();
    leaf_bank = !active_bank;
    start = frame_model + 127;
    announce(77, 1, list_model[model_active][1], leaf_bank, 8'h11, start);
    step(30);
    check(running, "leaf RUNNING while it plays");
    wr(AddrCascCtrl, 32'd2, 1'b1, 4'hF, "role write while a leaf plays");
    to_frame(start + 1);
    expect_leaf_firing(77, list_model[model_active][1], leaf_bank, start, "active tag");
    check(swaps_at_boundary == 0 && active_tag == 8'h11, "no swap on the active tag");
    rd_check(AddrFiringCount, 32'd77, '1, "firing count takes the announced number");
    rd_check(AddrCascCause, 32'd0, '1, "no cause for a good announcement");

    // ------------------------------------------------------------------
    $display("casc: leaf START_READY a duty window after its last firing's next boundary");
    check(!leaf_status.start_ready, "no START_READY while the leaf plays");
    start = start + Pri;
    to_frame(start - SetupFrames);
    step(DutyWindow - 1);
    check(!leaf_status.start_ready,
          "no START_READY within a duty window of the boundary that follows the firing");
    to_frame(start - SetupFrames + 3, 1);
    check(leaf_status.start_ready, "START_READY once a duty window has passed, in whole frames");

    $display("casc: leaf swaps on an announcement of its pending tag");
    clear_records();
    to_frame(start - SetupFrames + 3);
    announce(78, 0, list_model[1-model_active][0], leaf_bank, 8'h22, start);
    step(40);
    check(swaps_at_boundary == 1 && active_tag == 8'h22 && !pending_valid
          && active_bank == !model_active[0], "leaf swaps at its announced boundary");
    model_active = active_bank;
    to_frame(start + 1);
    expect_leaf_firing(78, list_model[model_active][0], leaf_bank, start, "pending tag");

    // ------------------------------------------------------------------
    $display("casc: announcement at the deadline and one frame late");
    clear_records();
    start = start + Pri;
    to_frame(start - SetupFrames + AnnounceDeadlineFrames + 1, 1);
    announce(79, 2, list_model[model_active][2], leaf_bank, 8'h22, start);
    to_frame(start + 1);
    expect_leaf_firing(79, list_model[model_active][2], leaf_bank, start, "at the deadline");
    clear_records();
    start = start + Pri;
    to_frame(start - SetupFrames + AnnounceDeadlineFrames + 1);
    announce(80, 3, list_model[model_active][3], leaf_bank, 8'h22, start);
    to_frame(start + 1);
    check(firings.size() == 0, "late announcement is not played");
    rd_check(AddrCascCause, 32'(1 << CauseLate), '1, "ANNOUNCE_LATE");
    rd_check(AddrIrqStatus, 32'(1 << IrqCascade), 32'(1 << IrqCascade), "CASCADE interrupt");
    check(leaf_status.casc_error, "leaf status shows CASC_ERROR");
    wr(AddrCascCause, 32'hFF, 1'b0, 4'hF, "clear causes");
    rd_check(AddrCascCause, 32'd0, '1, "causes cleared");

    // ------------------------------------------------------------------
    $display("casc: announcement with another entry, index or tag");
    clear_records();
    start = start + Pri;
    bad_entry = list_model[model_active][1];
    bad_entry[15:0] = bad_entry[15:0] ^ 16'h0001;
    to_frame(start - SetupFrames + 2);
    announce(81, 1, bad_entry, leaf_bank, 8'h22, start);
    to_frame(start + 1);
    check(firings.size() == 0, "differing entry is not played");
    rd_check(AddrCascCause, 32'(1 << CauseEntry), '1, "ANNOUNCE_ENTRY for a differing entry");
    wr(AddrCascCause, 32'hFF, 1'b0, 4'hF, "clear causes");
    start = start + Pri;
    to_frame(start - SetupFrames + 2);
    announce(82, ListLength, list_model[model_active][0], leaf_bank, 8'h22, start);
    to_frame(start + 1);
    check(firings.size() == 0, "index beyond the list is not played");
    rd_check(AddrCascCause, 32'(1 << CauseEntry), '1, "ANNOUNCE_ENTRY for an index past the list");
    wr(AddrCascCause, 32'hFF, 1'b0, 4'hF, "clear causes");
    start = start + Pri;
    to_frame(start - SetupFrames + 2);
    announce(83, 0, list_model[model_active][0], leaf_bank, 8'h33, start);
    to_frame(start + 1);
    check(firings.size() == 0, "unknown tag is not played");
    rd_check(AddrCascCause, 32'(1 << CauseTag), '1, "ANNOUNCE_TAG");
    wr(AddrCascCause, 32'hFF, 1'b0, 4'hF, "clear causes");

    // ------------------------------------------------------------------
    $display("casc: role write clears the pending state, a failed commit never sets it");
    load_commit(3, 8'h44, "leaf third commit");
    wait_pending(8'h44, "leaf third commit");
    to_frame(frame_model + 2);
    wr(AddrCascCtrl, 32'd2, 1'b0, 4'hF, "role write with a pending command");
    step(2);
    check(!pending_valid, "role write clears PENDING_VALID");
    check(!synced, "role write clears SYNCED");
    wait_pending(8'h44, "revalidated command");
    // Probe change makes the revalidation fail
    probe_id = 8'h5B;
    step(4);
    wr(AddrCascCtrl, 32'd2, 1'b0, 4'hF, "role write after a probe change");
    step(2);
    check(!pending_valid, "role write clears PENDING_VALID again");
    begin
      int cycles;
      cycles = 0;
      while (u_cfg.u_commit.exec_valid_q && cycles < 100000) begin
        step();
        cycles++;
        check(!pending_valid, "failing revalidation never shows PENDING_VALID");
      end
    end
    check(!pending_valid && active_tag == 8'h22, "failed command leaves the active tag");
    probe_id = 8'h5A;
    step(4);

    // ------------------------------------------------------------------
    $display("casc: reset clears the tags, the role and SYNCED");
    do_reset();
    rd_check(AddrCascCtrl, 32'd0, '1, "role after reset");
    check(!active_valid && !pending_valid && active_tag == '0 && !synced,
          "reset clears the tags and SYNCED");
    peer_root = '0;

    // ------------------------------------------------------------------
    $display("casc: pending tag's index checked against the pending list, not the active one");
    wr(AddrCascCtrl, 32'd2, 1'b0, 4'hF, "role LEAF");
    to_frame(frame_model + 3, 7);
    sync_edge(1'b1);
    load_commit(6, 8'h66, "leaf commit of a short list", 2);
    wait_result(8'h66, "leaf commit of a short list");
    step(20);
    check(active_valid && active_tag == 8'h66, "leaf swaps to the short list while idle");
    model_active = active_bank;
    peer_root.running = 1'b1;
    peer_root.synced = 1'b1;
    step(4);
    load_commit(7, 8'h77, "leaf commit of a full list");
    wait_pending(8'h77, "leaf commit of a full list");
    clear_records();
    leaf_bank = !active_bank;
    start = frame_model + SetupFrames + 2;
    to_frame(start - SetupFrames + 3);
    announce(90, ListLength - 1, list_model[1-model_active][ListLength-1], leaf_bank, 8'h77,
             start);
    step(40);
    check(swaps_at_boundary == 1 && active_tag == 8'h77 && !pending_valid,
          "leaf swaps on an index past the active list but within the pending one");
    model_active = active_bank;
    to_frame(start + 1);
    expect_leaf_firing(90, list_model[model_active][ListLength-1], leaf_bank, start,
                       "index within the pending list");
    rd_check(AddrCascCause, 32'd0, '1, "no cause for an index within the pending list");
    do_reset();
    peer_root = '0;

    // ------------------------------------------------------------------
    $display("casc: root RUN refusals");
    wr(AddrCascCtrl, 32'd1, 1'b0, 4'hF, "role ROOT");
    to_frame(frame_model + 2, 4);
    sync_edge(1'b1);
    load_commit(5, 8'h55, "root commit");
    wait_result(8'h55, "root commit");
    step(20);
    check(active_valid && active_tag == 8'h55, "root swaps at once while idle");
    model_active = active_bank;
    link_up = 1'b1;
    peer_leaf = healthy_leaf(8'h55);
    peer_leaf.synced = 1'b0;
    expect_run_refused("leaf not SYNCED");
    peer_leaf = healthy_leaf(8'h55);
    peer_leaf.fault = 1'b1;
    expect_run_refused("leaf FAULT");
    peer_leaf = healthy_leaf(8'h55);
    peer_leaf.holdoff = 1'b1;
    expect_run_refused("leaf HOLDOFF");
    peer_leaf = healthy_leaf(8'h55);
    peer_leaf.casc_error = 1'b1;
    expect_run_refused("leaf CASC_ERROR");
    peer_leaf = healthy_leaf(8'h55);
    peer_leaf.start_ready = 1'b0;
    expect_run_refused("leaf not START_READY");
    peer_leaf = healthy_leaf(8'h55);
    peer_leaf.active_valid = 1'b0;
    expect_run_refused("leaf not ACTIVE_VALID");
    peer_leaf = healthy_leaf(8'h56);
    expect_run_refused("leaf on another tag");
    peer_leaf = healthy_leaf(8'h55);
    link_up = 1'b0;
    expect_run_refused("link down");
    link_up = 1'b1;
    casc_cause.leaf_drop = 1'b1;
    step();
    casc_cause = '0;
    expect_run_refused("a cause set");
    wr(AddrCascCause, 32'hFF, 1'b0, 4'hF, "clear causes");
    wr(AddrCascCtrl, 32'd1, 1'b0, 4'hF, "role write clears SYNCED");
    expect_run_refused("root not SYNCED");
    to_frame(frame_model + 2, 4);
    sync_edge(1'b1);

    // ------------------------------------------------------------------
    $display("casc: root runs and announces every firing");
    clear_records();
    wr(AddrCtrl, 32'h1, 1'b0, 4'hF, "RUN on a ready root");
    step(2);
    check(running, "root RUNNING");
    wr(AddrCascCtrl, 32'd1, 1'b1, 4'hF, "role write while running");
    to_frame(frame_model + 2 * Pri + SetupFrames);
    check(announced.size() >= 2 && announced.size() == firings.size(),
          $sformatf("%0d announcements for %0d firings", announced.size(), firings.size()));
    for (int k = 0; k < announced.size() && k < firings.size(); k++) begin
      check(announced[k].firing == 32'(k + 1) && announced[k].index == 12'(k % ListLength)
            && announced[k].entry == list_model[model_active][k % ListLength]
            && announced[k].tag == 8'h55 && announced[k].bank == model_active[0]
            && announced[k].start_frame == 32'(boundary_frames[k] + SetupFrames)
            && announced[k].start_frame == firings[k].start_frame, $sformatf(
            "announcement %0d: number %0d index %0d tag %h bank %0d start %0d", k,
            announced[k].firing, announced[k].index, announced[k].tag, announced[k].bank,
            announced[k].start_frame));
    end
    check(boundary_frames.size() > 0 && boundary_frames[1] - boundary_frames[0] == Pri,
          "root boundaries one PRI apart");

    // ------------------------------------------------------------------
    $display("casc: periodic sync edge while running gives no error");
    to_frame((frame_model / SyncPeriodFrames + 2) * SyncPeriodFrames, SyncLatency + 1);
    sync_edge(1'b0);
    check(running && synced, "edge on a multiple of 64 frames keeps SYNCED");
    rd_check(AddrCascCause, 32'd0, '1, "no SYNC_ERROR for a periodic edge");

    // ------------------------------------------------------------------
    $display("casc: root swaps only on equal pending tags");
    clear_records();
    load_commit(6, 8'h66, "root second commit");
    wait_pending(8'h66, "root second commit");
    peer_leaf.pending_valid = 1'b1;
    peer_leaf.pending_tag = 8'h67;
    begin
      int seen;
      seen = boundary_frames.size();
      while (boundary_frames.size() < seen + 3) step();
    end
    step(10);
    check(swaps_at_boundary == 0 && active_tag == 8'h55,
          "no swap while the leaf shows another pending tag");
    peer_leaf.pending_tag = 8'h66;
    begin
      int seen;
      seen = boundary_frames.size();
      while (boundary_frames.size() < seen + 3) step();
    end
    step(10);
    check(swaps_at_boundary == 1 && active_tag == 8'h66, $sformatf(
          "swap once the leaf shows the tag: %0d swaps, active tag %h", swaps_at_boundary,
          active_tag));
    model_active = active_bank;
    begin
      int after;
      after = -1;
      for (int k = 0; k < announced.size(); k++) if (announced[k].tag == 8'h66) begin
        after = k;
        break;
      end
      check(after >= 0 && announced[after].index == 0 && announced[after].bank == model_active[0]
            && announced[after].entry == list_model[model_active][0],
            "announcement after the swap names the new tag at entry 0");
      for (int k = after + 1; k < announced.size(); k++)
        check(announced[k].tag == 8'h66, "announcements keep the new tag");
    end
    peer_leaf = healthy_leaf(8'h66);

    // ------------------------------------------------------------------
    $display("casc: misplaced sync edge stops the root after the line");
    clear_records();
    to_frame(frame_model + 3, 2);
    sync_edge(1'b0);
    step(3);
    check(!synced, "misplaced edge clears SYNCED");
    rd_check(AddrCascCause, 32'(1 << CauseSyncError), '1, "SYNC_ERROR");
    while (!casc_stop) step();
    clear_records();
    step();
    check(casc_flag, "cascade stop flags the firing in flight");
    begin
      int cycles;
      cycles = 0;
      while (running && cycles < 10 * (Pri + SetupFrames)) begin
        step();
        cycles++;
      end
    end
    check(!running && boundary_frames.size() == 1, "root stops at the next boundary");
    check(announced.size() == 0, "no announcement at the stopping boundary");
    expect_run_refused("root after SYNC_ERROR");
    wr(AddrCascCause, 32'hFF, 1'b0, 4'hF, "clear causes");

    // ------------------------------------------------------------------
    $display("casc: leaf fault stops a running root with TX_FAULT");
    to_frame(frame_model + 2, 4);
    sync_edge(1'b1);
    wr(AddrCtrl, 32'h1, 1'b0, 4'hF, "RUN again");
    clear_records();
    while (firings.size() == 0) step();
    step(50);
    peer_leaf.fault = 1'b1;
    step(10);
    check(casc_stop && casc_flag && tx_flags[0], "leaf fault sets CASCADE_ERROR and TX_FAULT");
    rd_check(AddrCascCause, 32'(1 << CausePeerUnhealthy), 32'(1 << CausePeerUnhealthy),
             "PEER_UNHEALTHY");
    begin
      int cycles;
      cycles = 0;
      while (running && cycles < 10 * (Pri + SetupFrames)) begin
        step();
        cycles++;
      end
    end
    check(!running && announced.size() == 1, "root stops after the line with no announcement");
    peer_leaf = healthy_leaf(8'h66);

    // ------------------------------------------------------------------
    $display("casc: link loss stops a running root");
    wr(AddrCascCause, 32'hFF, 1'b0, 4'hF, "clear causes");
    to_frame(frame_model + 2, 4);
    sync_edge(1'b1);
    step(4);
    wr(AddrCtrl, 32'h1, 1'b0, 4'hF, "RUN after the fault cleared");
    clear_records();
    while (firings.size() == 0) step();
    casc_cause.link_loss = 1'b1;
    step();
    casc_cause = '0;
    step(10);
    check(casc_stop && casc_flag && tx_flags == 2'b00, "link loss sets CASCADE_ERROR alone");
    rd_check(AddrCascCause, 32'(1 << CauseLinkLoss), '1, "LINK_LOSS");
    while (running) step();
    check(announced.size() == 1, "root stopped after the line");

    // ------------------------------------------------------------------
    $display("casc: miss and drop counters");
    casc_miss = 4'b1011;
    step();
    casc_miss = 4'b0001;
    casc_drop = 1'b1;
    step();
    casc_miss = '0;
    casc_drop = 1'b0;
    step(2);
    rd_check(AddrCascMiss, 32'd4, '1, "miss count adds every missed beam");
    rd_check(AddrCascDrop, 32'd1, '1, "drop count");
    wr(AddrCascMiss, 32'd0, 1'b0, 4'hF, "clear miss count");
    wr(AddrCascDrop, 32'd0, 1'b0, 4'hF, "clear drop count");
    rd_check(AddrCascMiss, 32'd0, '1, "miss count cleared");
    rd_check(AddrCascDrop, 32'd0, '1, "drop count cleared");

    // ------------------------------------------------------------------
    $display("casc: reset in mid-run with an access in the first cycle after it");
    wr(AddrCascCause, 32'hFF, 1'b0, 4'hF, "clear causes");
    to_frame(frame_model + 2, 4);
    sync_edge(1'b1);
    wr(AddrCtrl, 32'h1, 1'b0, 4'hF, "RUN before the reset");
    while (firings.size() < 2) step();
    step(7);
    rst_n = 1'b0;
    step(2);
    rst_n = 1'b1;
    model_active = 0;
    results = 0;
    rd_check(AddrCascCtrl, 32'd0, '1, "role SINGLE right after reset");
    rd_check(AddrStatus, 32'd0, 32'(1 << StRunning), "not running after reset");
    rd_check(AddrCascStatus, 32'd0, 32'hFF00_0001, "no SYNCED and no active tag after reset");
    check(!active_valid && !pending_valid, "tags cleared by reset");

    check_verdict(checks_made);
  end

endmodule
