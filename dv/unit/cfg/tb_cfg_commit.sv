// Commit swap boundary testbench

module tb_cfg_commit;

  import szb_pkg::*;

  localparam szb_cfg_t Cfg = SzbCfgReduced;
  localparam int unsigned Watchdog = 40000;
  localparam int unsigned CheckCycles = 12;

  localparam string UnitName = "commit";
  localparam int UnitErrorsShown = 50;
  `include "szb_unit_check.svh"
  `include "tb_unit_common.svh"

  logic rst_n;
  logic run_req;
  logic seq_idle;
  logic swap_ack;
  logic seq_boundary;
  logic group_open;

  `include "tb_commit_setup.svh"

  // Planned validator answers
  szb_val_code_e next_code;
  int starts;
  int pass_boundary_lead;
  bit group_swap_at_start[$];

  assign commit_tag = 8'(starts + 8'h40);
  assign commit_length = 13'd5;
  assign run_req = 1'b0;

  // Answer every validation start after a fixed time with the planned code, and place a
  // boundary the planned number of cycles before the answer
  always @(posedge clk) begin
    valid_done <= 1'b0;
    if (valid_start) begin
      starts <= starts + 1;
      group_swap_at_start.push_back(valid_group_swap);
      fork
        begin
          repeat (CheckCycles) @(posedge clk);
          valid_code <= next_code;
          valid_done <= 1'b1;
        end
        if (pass_boundary_lead >= 0) begin
          repeat (CheckCycles - pass_boundary_lead) @(posedge clk);
          @(negedge clk);
          seq_boundary = 1'b1;
          @(negedge clk);
          seq_boundary = 1'b0;
        end
      join_none
    end
  end

  // Make one boundary: a load starts and runs for a few cycles
  task automatic boundary(input bit acknowledge);
    @(negedge clk);
    swap_ack = acknowledge && swap_req;
    seq_boundary = 1'b1;
    @(negedge clk);
    swap_ack = 1'b0;
    seq_boundary = 1'b0;
    repeat (3) @(negedge clk);
    loader_busy = 1'b1;
    repeat (20) @(negedge clk);
    loader_busy = 1'b0;
    repeat (40) @(negedge clk);
  endtask

  // Push one command, with the GROUP bit when asked
  task automatic commit(input bit group_mode = 1'b0);
    group = group_mode;
    @(negedge clk);
    push = 1'b1;
    @(negedge clk);
    push  = 1'b0;
    group = 1'b0;
  endtask

  task automatic wait_swap_request();
    while (!swap_req) @(negedge clk);
  endtask

  // Make boundaries that the sequencer acknowledges whenever a swap is requested, and count
  // the requests seen at them
  task automatic boundaries(input int count, output int requested);
    requested = 0;
    repeat (count) begin
      if (swap_req) requested++;
      boundary(1'b1);
    end
  endtask

  initial begin
    logic bank_before;
    rst_n = 1'b0;
    push = 1'b0;
    group = 1'b0;
    group_open = 1'b0;
    seq_idle = 1'b0;
    swap_ack = 1'b0;
    seq_boundary = 1'b0;
    loader_busy = 1'b0;
    valid_done = 1'b0;
    valid_code = ValPass;
    next_code = ValPass;
    starts = 0;
    pass_boundary_lead = -1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Swap at the first boundary after the request
    $display("commit: swap at the first boundary");
    commit();
    wait_swap_request();
    bank_before = active_bank;
    boundary(1'b1);
    check(active_bank != bank_before && starts == 1 && result_code == 5'(ValPass),
          "swap at the first boundary after one check");

    // A boundary passes unacknowledged, the swap at the next one still counts as in time
    $display("commit: one boundary passes before the swap");
    commit();
    wait_swap_request();
    bank_before = active_bank;
    boundary(1'b0);
    check(swap_req && starts == 2, "swap still requested after one missed boundary");
    boundary(1'b1);
    check(active_bank != bank_before && starts == 2, "swap at the second boundary, no check");

    // Two boundaries pass unacknowledged: the check runs again before the swap
    $display("commit: the swap slips past the second boundary");
    commit();
    wait_swap_request();
    bank_before = active_bank;
    boundary(1'b0);
    boundary(1'b0);
    check(starts == 4, "validation started again after the slip");
    wait_swap_request();
    boundary(1'b1);
    check(active_bank != bank_before && starts == 4 && result_code == 5'(ValPass),
          "swap after the second check");

    // The second check fails on duty: the bank stays and the code is posted
    $display("commit: the second check fails");
    commit();
    wait_swap_request();
    bank_before = active_bank;
    next_code   = ValDuty;
    boundary(1'b0);
    boundary(1'b0);
    repeat (2 * CheckCycles) @(negedge clk);
    check(active_bank == bank_before && !busy && result_code == 5'(ValDuty) && starts == 6,
          "DUTY posted and bank kept after a failed second check");
    next_code = ValPass;

    // A boundary four cycles before the pass follows the checked duty estimate, so one more
    // unacknowledged boundary forces a check
    $display("commit: a boundary four cycles before the pass");
    pass_boundary_lead = 4;
    commit();
    wait_swap_request();
    pass_boundary_lead = -1;
    bank_before = active_bank;
    repeat (40) @(negedge clk);
    check(swap_req && starts == 7, "swap requested after a boundary in the check");
    boundary(1'b0);
    check(starts == 8, "validation started again at the second boundary after the estimate");
    wait_swap_request();
    boundary(1'b1);
    check(active_bank != bank_before && starts == 8, "swap after the second check");

    // A boundary five cycles before the pass comes before the checked estimate and does not count
    $display("commit: a boundary five cycles before the pass");
    pass_boundary_lead = 5;
    commit();
    wait_swap_request();
    pass_boundary_lead = -1;
    bank_before = active_bank;
    repeat (40) @(negedge clk);
    boundary(1'b0);
    check(swap_req && starts == 9, "swap still requested after one boundary past the estimate");
    boundary(1'b1);
    check(active_bank != bank_before && starts == 9, "swap at the second boundary, no check");

    // An idle sequencer swaps at once
    $display("commit: idle swap");
    seq_idle = 1'b1;
    bank_before = active_bank;
    commit();
    repeat (3 * CheckCycles) @(negedge clk);
    check(active_bank != bank_before && starts == 10 && !busy, "idle swap after one check");

    // A default command swaps at the first boundary even with a group open there
    $display("commit: default command with a group open");
    seq_idle   = 1'b0;
    group_open = 1'b1;
    commit();
    wait_swap_request();
    bank_before = active_bank;
    check(group_swap_at_start[$] == 1'b0, "validator told the default swap mode");
    boundary(1'b1);
    check(active_bank != bank_before && starts == 11, "swap at the first boundary, group open");

    // A GROUP command waits for the first boundary with no group open
    $display("commit: GROUP command waits for a closed group");
    commit(1'b1);
    while (!swap_pending) @(negedge clk);
    bank_before = active_bank;
    check(group_swap_at_start[$] == 1'b1, "validator told the GROUP swap mode");
    check(!swap_req, "no swap request while the group is open");
    begin
      int requested;
      boundaries(5, requested);
      check(requested == 0 && active_bank == bank_before && swap_pending && starts == 12,
            "five boundaries with the group open pass without a swap or a check");
      group_open = 1'b0;
      @(negedge clk);
      check(swap_req, "swap requested once the group closes");
      boundary(1'b1);
      check(active_bank != bank_before && !busy && result_code == 5'(ValPass) && starts == 12,
            "swap at the first boundary with no group open");
    end

    // The latest swap of a GROUP command is the 17th boundary after the checked estimate
    $display("commit: GROUP swap at the 17th boundary");
    group_open = 1'b1;
    commit(1'b1);
    while (!swap_pending) @(negedge clk);
    bank_before = active_bank;
    begin
      int requested;
      boundaries(16, requested);
      check(requested == 0 && starts == 13 && swap_pending,
            "sixteen boundaries with the group open, no check again");
      group_open = 1'b0;
      @(negedge clk);
      boundaries(1, requested);
      check(requested == 1 && active_bank != bank_before && starts == 13,
            "swap at the 17th boundary without a check");
    end

    $display("commit: GROUP check again after 17 boundaries");
    group_open = 1'b1;
    commit(1'b1);
    while (!swap_pending) @(negedge clk);
    bank_before = active_bank;
    begin
      int requested;
      boundaries(16, requested);
      check(starts == 14 && swap_pending, "no check again within sixteen boundaries");
      boundaries(1, requested);
      check(starts == 15 && requested == 0 && active_bank == bank_before,
            "validation started again at the 17th boundary without the swap");
      check(group_swap_at_start[$] == 1'b1, "second check told the GROUP swap mode");
      while (!swap_pending) @(negedge clk);
      group_open = 1'b0;
      @(negedge clk);
      boundaries(1, requested);
      check(requested == 1 && active_bank != bank_before && starts == 15,
            "swap after the second check");
    end

    // The default command still checks again after two boundaries
    $display("commit: default check again after two boundaries with a group open");
    group_open = 1'b1;
    commit();
    wait_swap_request();
    bank_before = active_bank;
    boundary(1'b0);
    boundary(1'b0);
    check(starts == 17 && active_bank == bank_before, "validation started again at the second");
    wait_swap_request();
    boundary(1'b1);
    check(active_bank != bank_before && starts == 17, "swap after the second check");
    group_open = 1'b0;

    // An idle sequencer has no group open, and a GROUP command swaps at once
    $display("commit: idle GROUP swap");
    seq_idle = 1'b1;
    bank_before = active_bank;
    commit(1'b1);
    repeat (3 * CheckCycles) @(negedge clk);
    check(active_bank != bank_before && starts == 18 && !busy, "idle GROUP swap after one check");

    // The result codes of compounding need five bits
    $display("commit: result codes 16 and 17");
    next_code = ValBadGroup;
    commit();
    repeat (3 * CheckCycles) @(negedge clk);
    check(!busy && result_code == 5'd16, "BAD_GROUP posted as 16");
    next_code = ValBadWave;
    commit();
    repeat (3 * CheckCycles) @(negedge clk);
    check(!busy && result_code == 5'd17, "BAD_WAVE posted as 17");
    next_code = ValPass;

    check_verdict(checks_made);
  end

endmodule
