// Leaf duty check at every boundary

module tb_leaf_duty;

  import szb_pkg::*;

  localparam szb_cfg_t Cfg = SzbCfgReduced;
  localparam int unsigned Watchdog = 60000;
  localparam int unsigned CheckCycles = 12;
  localparam int unsigned HistoryCycles = Watchdog + 8;

  // Leaf PRI, the root's boundary ahead of the leaf's, and the age of the leaf status that the
  // root sees, in cycles. Only their order matters to the commit logic.
  localparam int Pri = 200;
  localparam int RootLead = 30;
  localparam int StatusAge = 40;
  // Cycles from the leaf's announcement check to its boundary
  localparam int CheckLead = 4;

  // Swap term of the validator model and the duty limit
  localparam int SwapTerm = 600;
  localparam int DutyMax = 1000;

  localparam string UnitName = "leaf_duty";
  localparam int UnitErrorsShown = 50;
  `include "szb_unit_check.svh"
  `include "tb_unit_common.svh"

  logic rst_n;
  logic push;
  logic [7:0] commit_tag;
  logic seq_boundary;
  logic swap_ack;
  logic valid_done;
  szb_val_code_e valid_code;
  logic valid_swap_ok;
  logic [23:0] duty_used;

  logic swap_req;
  logic swap_pending;
  logic active_bank;
  logic busy;
  logic valid_start;
  logic valid_group_swap;
  logic [7:0] result_tag;
  logic [4:0] result_code;
  logic result_valid;
  logic [7:0] result_count;
  logic done;
  logic [CommitTagWidth-1:0] active_tag;
  logic active_valid;
  logic [CommitTagWidth-1:0] pending_tag;
  logic pending_valid;

  // Leaf commit logic with no table fetch, its sequencer running
  szb_cfg_commit #(
      .Cfg(Cfg)
  ) u_commit (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .push_i            (push),
      .fetch_image_i     (1'b0),
      .fetch_list_i      (1'b0),
      .group_i           (1'b1),
      .tag_i             (commit_tag),
      .image_addr_i      ('0),
      .image_words_i     ('0),
      .list_addr_i       ('0),
      .list_entries_i    ('0),
      .full_o            (),
      .busy_o            (busy),
      .waiting_o         (),
      .probe_id_i        (8'h5A),
      .run_req_i         (1'b0),
      .seq_idle_i        (1'b0),
      .swap_ack_i        (swap_ack),
      .boundary_i        (seq_boundary),
      .group_open_i      (1'b0),
      .loader_busy_i     (1'b0),
      .swap_req_o        (swap_req),
      .swap_pending_o    (swap_pending),
      .active_bank_o     (active_bank),
      .bank_valid_o      (),
      .holdoff_o         (),
      .list_length_o     (),
      .fetch_req_o       (),
      .fetch_ack_i       (1'b0),
      .fetch_beat_valid_i(1'b0),
      .fetch_beat_data_i ('0),
      .fetch_beat_ready_o(),
      .fetch_done_i      (1'b0),
      .fetch_error_i     (1'b0),
      .image_req_o       (),
      .image_we_o        (),
      .image_addr_o      (),
      .image_wdata_o     (),
      .length_i          (13'd5),
      .list_req_o        (),
      .list_we_o         (),
      .list_index_o      (),
      .list_wdata_o      (),
      .valid_start_o     (valid_start),
      .validating_o      (),
      .valid_group_swap_o(valid_group_swap),
      .valid_done_i      (valid_done),
      .valid_code_i      (valid_code),
      .valid_swap_ok_i   (valid_swap_ok),
      .result_tag_o      (result_tag),
      .result_code_o     (result_code),
      .result_valid_o    (result_valid),
      .result_count_o    (result_count),
      .done_o            (done),
      .fail_o            (),
      .probe_change_o    (),
      .role_i            (RoleLeaf),
      .role_write_i      (1'b0),
      .peer_leaf_i       ('0),
      .active_tag_o      (active_tag),
      .active_valid_o    (active_valid),
      .pending_tag_o     (pending_tag),
      .pending_valid_o   (pending_valid),
      .pending_length_o  ()
  );

  // Validator model: a pass after a fixed time, and the live swap margin of the pass, which
  // follows the estimate two cycles late
  logic held;
  logic [23:0] used_1;
  logic [23:0] used_2;
  int starts;
  int boundary_lead;

  assign valid_swap_ok = held && (int'(used_2) + SwapTerm <= DutyMax);

  always @(posedge clk) begin
    used_1 <= duty_used;
    used_2 <= used_1;
    valid_done <= 1'b0;
    if (valid_start) begin
      starts <= starts + 1;
      held   <= 1'b0;
      fork
        begin
          repeat (CheckCycles) @(posedge clk);
          valid_code <= ValPass;
          valid_done <= 1'b1;
          held       <= 1'b1;
        end
        if (boundary_lead >= 0) begin
          repeat (CheckCycles - boundary_lead) @(posedge clk);
          @(negedge clk);
          seq_boundary = 1'b1;
          @(negedge clk);
          seq_boundary = 1'b0;
        end
      join_none
    end
  end

  // Reference of the rule: every check covers the first two boundaries after its estimate,
  // and the leaf shows its pending tag while its latest check holds and covers the next one.
  // A pass takes the estimate four cycles before its result. A boundary check takes it in the
  // cycle after the boundary and is known four cycles after the boundary.
  typedef struct {
    int  estimate;
    int  known;
    bit  holds;
  } check_t;

  bit boundary_at[HistoryCycles];
  int used_at[HistoryCycles];
  check_t checks[$];
  int waiting_from;
  int mismatches;

  function automatic bit covered(int at);
    int latest;
    int passed;
    latest = -1;
    foreach (checks[i]) begin
      if (checks[i].known < at) latest = i;
    end
    if (latest < 0 || !checks[latest].holds) return 1'b0;
    passed = 0;
    for (int c = checks[latest].estimate; c < at; c++) begin
      if (boundary_at[c]) passed++;
    end
    return passed < 2;
  endfunction

  always @(posedge clk) begin
    int now;
    bit expected;
    now = int'(cycle);
    if (rst_n && now < HistoryCycles) begin
      boundary_at[now] = seq_boundary;
      used_at[now] = int'(duty_used);
      if (valid_done && valid_code == ValPass) begin
        checks.push_back('{now - 4, now, 1'b1});
        waiting_from = now + 3;
      end else if (now >= 4 && boundary_at[now-4] && waiting_from >= 0) begin
        checks.push_back('{now - 3, now, used_at[now-2] + SwapTerm <= DutyMax});
      end

      // Compare the pending state of this cycle with the rule
      if (waiting_from >= 0 && now >= waiting_from) begin
        expected = covered(now);
        checks_made++;
        if (pending_valid !== expected || swap_req !== expected) begin
          mismatches++;
          check_fail($sformatf("cycle %0d: pending %0b request %0b, rule %0b", now,
                               pending_valid, swap_req, expected));
        end
        if (swap_ack) begin
          waiting_from = -1;
          checks.delete();
        end
      end
    end
  end

  // Wait for the falling edge in a given cycle
  task automatic at_cycle(input int target);
    while (int'(cycle) < target) @(negedge clk);
  endtask

  // Play the leaf's boundary of a firing whose announcement names the pending tag or not. The
  // check takes the pending state CheckLead cycles before the boundary. An announcement of the
  // pending tag that the check finds not pending is refused, and there is no boundary.
  int refused;
  task automatic leaf_boundary(input int at, input bit names_pending, output bit swapped);
    bit taken;
    at_cycle(at - CheckLead);
    taken = pending_valid && pending_tag == commit_tag;
    swapped = 1'b0;
    at_cycle(at);
    if (names_pending && !taken) begin
      refused++;
      return;
    end
    swap_ack = names_pending && swap_req;
    swapped = swap_ack;
    seq_boundary = 1'b1;
    @(negedge clk);
    swap_ack = 1'b0;
    seq_boundary = 1'b0;
  endtask

  // Raise the estimate past the margin for one cycle
  task automatic spike(input int at);
    at_cycle(at);
    duty_used = 24'(DutyMax - SwapTerm + 1);
    @(negedge clk);
    duty_used = 24'd100;
  endtask

  // Push one command
  task automatic commit(input logic [7:0] tag);
    commit_tag = tag;
    @(negedge clk);
    push = 1'b1;
    @(negedge clk);
    push = 1'b0;
  endtask

  initial begin
    int base;
    int pass_at;
    int root_pass;
    bit swapped;
    bit root_swap;
    logic bank_before;
    rst_n = 1'b0;
    push = 1'b0;
    commit_tag = 8'h00;
    seq_boundary = 1'b0;
    swap_ack = 1'b0;
    valid_code = ValPass;
    duty_used = 24'd100;
    held = 1'b0;
    starts = 0;
    boundary_lead = -1;
    refused = 0;
    mismatches = 0;
    waiting_from = -1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Margin lost and regained while the leaf runs
    $display("leaf_duty: pass while running, margin lost and regained");
    base = 200;
    at_cycle(base + 60);
    commit(8'h21);
    while (!swap_pending) @(negedge clk);
    check(valid_group_swap == 1'b0, "a leaf checks with the default swap mode");
    bank_before = active_bank;
    check(pending_valid && pending_tag == 8'h21, "pending tag shown after the pass");
    leaf_boundary(base + Pri, 1'b0, swapped);
    at_cycle(base + Pri + 20);
    check(pending_valid, "pending kept after a boundary checked within the margin");

    // Drive the estimate past the margin before the next boundary
    at_cycle(base + 2 * Pri - 50);
    duty_used = 24'(DutyMax - SwapTerm + 1);
    at_cycle(base + 2 * Pri - 10);
    check(pending_valid, "pending kept until the next boundary checks the estimate");
    leaf_boundary(base + 2 * Pri, 1'b0, swapped);
    at_cycle(base + 2 * Pri + 3);
    check(pending_valid, "pending kept until the boundary's check is known");
    at_cycle(base + 2 * Pri + 6);
    check(!pending_valid && !swap_req, "pending dropped when the boundary's check fails");

    // An announcement of the pending tag now is refused and swaps nothing
    leaf_boundary(base + 3 * Pri, 1'b1, swapped);
    check(!swapped && refused == 1 && active_bank == bank_before,
          "announcement of the pending tag refused without a covering check");

    // The estimate decays, but only a boundary's check brings the pending state back
    at_cycle(base + 3 * Pri + 50);
    duty_used = 24'(DutyMax - SwapTerm);
    at_cycle(base + 4 * Pri - 10);
    check(!pending_valid, "no pending state between boundaries after a failed check");
    leaf_boundary(base + 4 * Pri, 1'b0, swapped);
    at_cycle(base + 4 * Pri + 6);
    check(pending_valid && swap_req, "pending back after a boundary checked within the margin");

    // The announced boundary of the pending tag is covered and swaps
    leaf_boundary(base + 5 * Pri, 1'b1, swapped);
    @(negedge clk);
    check(swapped && active_bank != bank_before && active_valid && active_tag == 8'h21,
          "swap at the announced boundary covered by a check");
    check(result_code == 5'(ValPass) && starts == 1, "one validation for the whole wait");

    // The leaf passes 80 percent into firing j, the root passes later and swaps at j + 2
    $display("leaf_duty: root swaps two boundaries after the leaf's pass");
    base = base + 6 * Pri;
    duty_used = 24'd100;
    pass_at = base + (Pri * 4) / 5 - CheckCycles - 2;
    root_pass = base + Pri - RootLead + 6;
    at_cycle(pass_at);
    commit(8'h22);
    bank_before = active_bank;
    leaf_boundary(base + Pri, 1'b0, swapped);
    check(!swapped, "root holds no pass at its boundary j + 1");

    // The root swaps at j + 2 when the status it sees shows the leaf's tag pending
    at_cycle(base + 2 * Pri - RootLead - StatusAge);
    root_swap = pending_valid && pending_tag == 8'h22 && root_pass < base + 2 * Pri - RootLead;
    check(root_swap, "root sees the leaf's pending tag before its boundary j + 2");
    leaf_boundary(base + 2 * Pri, root_swap, swapped);
    check(swapped && active_bank != bank_before && active_tag == 8'h22,
          "leaf swaps at j + 2, covered by its check at j + 1");

    // The same timing with the old firing j + 1 raising the estimate past the margin
    $display("leaf_duty: old firing j + 1 leaves no margin for the swap at j + 2");
    base = base + 3 * Pri;
    duty_used = 24'd100;
    pass_at = base + (Pri * 4) / 5 - CheckCycles - 2;
    at_cycle(pass_at);
    commit(8'h23);
    bank_before = active_bank;
    at_cycle(base + Pri - 20);
    duty_used = 24'(DutyMax - SwapTerm + 50);
    leaf_boundary(base + Pri, 1'b0, swapped);
    at_cycle(base + 2 * Pri - RootLead - StatusAge);
    root_swap = pending_valid && pending_tag == 8'h23;
    check(!root_swap, "root sees no pending tag at its boundary j + 2");

    // A root that swapped on an older status still gets no swap at the uncovered boundary
    leaf_boundary(base + 2 * Pri, 1'b1, swapped);
    check(!swapped && refused == 2 && active_bank == bank_before && swap_pending,
          "no swap at j + 2, which no holding check covers");
    duty_used = 24'd100;
    leaf_boundary(base + 3 * Pri, 1'b0, swapped);
    at_cycle(base + 4 * Pri - RootLead - StatusAge);
    check(pending_valid && pending_tag == 8'h23, "pending tag back after the estimate fell");
    leaf_boundary(base + 4 * Pri, 1'b1, swapped);
    check(swapped && active_bank != bank_before && active_tag == 8'h23 && starts == 3,
          "swap at the next covered boundary without a new validation");

    // The boundary's check takes the estimate of the cycle after the boundary, which the
    // validator shows two cycles later. An estimate over the margin in that cycle alone fails
    // the check, and one over it in the cycles on either side does not.
    $display("leaf_duty: the cycle of the estimate that a boundary's check takes");
    base = base + 5 * Pri;
    duty_used = 24'd100;
    at_cycle(base + 60);
    commit(8'h24);
    bank_before = active_bank;
    leaf_boundary(base + Pri, 1'b0, swapped);
    spike(base + Pri + 1);
    spike(base + Pri + 3);
    at_cycle(base + Pri + 6);
    check(pending_valid, "estimate over the margin only next to the checked cycle");
    leaf_boundary(base + 2 * Pri, 1'b0, swapped);
    spike(base + 2 * Pri + 2);
    at_cycle(base + 2 * Pri + 6);
    check(!pending_valid, "estimate over the margin in the checked cycle alone");
    leaf_boundary(base + 3 * Pri, 1'b0, swapped);
    leaf_boundary(base + 4 * Pri, 1'b1, swapped);
    check(swapped && active_bank != bank_before && active_tag == 8'h24,
          "swap after a boundary checked within the margin");

    // A boundary four cycles before the pass comes after the pass's estimate, so the pass
    // covers only the boundary after it, and the check of that boundary covers the rest
    $display("leaf_duty: a boundary four cycles before the pass");
    base = base + 5 * Pri;
    at_cycle(base + 60);
    boundary_lead = 4;
    commit(8'h25);
    while (!swap_pending) @(negedge clk);
    boundary_lead = -1;
    bank_before = active_bank;
    check(pending_valid, "pending after a pass with one boundary past its estimate");
    leaf_boundary(base + Pri, 1'b0, swapped);
    at_cycle(base + Pri + 2);
    check(!pending_valid && !swap_req, "no pending state once the pass covers no more boundary");
    at_cycle(base + Pri + 6);
    check(pending_valid, "pending again after the boundary's check");
    leaf_boundary(base + 2 * Pri, 1'b1, swapped);
    check(swapped && active_bank != bank_before && active_tag == 8'h25,
          "swap at the boundary that the boundary's check covers");

    check(mismatches == 0, "pending state follows the rule in every cycle");
    check_verdict(checks_made);
  end

endmodule
