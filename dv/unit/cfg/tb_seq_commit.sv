// Sequencer and commit logic testbench

module tb_seq_commit;

  import szb_pkg::*;

  localparam szb_cfg_t Cfg = SzbCfgReduced;
  localparam longint unsigned Watchdog = 400_000;
  localparam int unsigned Slots = SlotsPerFrame;
  localparam int unsigned CheckCycles = 12;
  localparam int unsigned MaxEntries = 8;
  localparam int unsigned ListLatency = 2;

  localparam string UnitName = "seq_commit";
  localparam int UnitErrorsShown = 50;
  `include "szb_unit_check.svh"
  `include "tb_unit_common.svh"

  logic rst_n;
  logic run_req;
  logic stop_req;
  logic tx_fault;
  szb_safe_limits_t limits;
  logic swap_ack;
  logic seq_boundary;
  logic seq_idle;
  logic group_open;

  `include "tb_commit_setup.svh"
  `include "tb_seq_setup.svh"

  assign commit_tag = 8'h5C;
  assign commit_length = 13'(length_model[!active_bank]);
  assign loader_busy = 1'b0;
  assign valid_code = ValPass;
  assign tx_fault = 1'b0;

  // Pass every validation after a fixed time
  int unsigned starts;

  always @(posedge clk) begin
    valid_done <= 1'b0;
    if (valid_start) begin
      starts <= starts + 1;
      fork
        begin
          repeat (CheckCycles) @(posedge clk);
          valid_done <= 1'b1;
        end
      join_none
    end
  end

  // Record boundaries, firings, swaps and cuts by frame
  longint unsigned frame_model;
  longint unsigned boundary_frames[$];
  bit swap_at_boundary[$];
  szb_firing_t firings[$];
  longint unsigned cut_frames[$];
  int unsigned idle_swaps;
  logic bank_q = 1'b0;
  logic ack_q = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_model <= 0;
    end else if (now.slot == SlotWidth'(Slots - 1)) begin
      frame_model <= frame_model + 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (seq_boundary) begin
        boundary_frames.push_back(frame_model);
        swap_at_boundary.push_back(swap_ack);
      end
      if (firing.valid) firings.push_back(firing);
      if (group_cut) cut_frames.push_back(frame_model);

      // Count the swaps that no boundary acknowledged
      bank_q <= active_bank;
      ack_q  <= swap_ack;
      if (active_bank != bank_q && !ack_q) idle_swaps++;
    end
  end

  // Entry fields at the bit positions of the firing list
  function automatic logic [63:0] entry(int unsigned line, int unsigned pri, int unsigned position);
    return {7'b0, 2'(position), 3'd2, 20'(pri), 16'(line), 8'd1, 8'(line % 4)};
  endfunction

  function automatic void fill_positions(int unsigned bank, int unsigned base,
                                         int unsigned positions[$]);
    length_model[bank] = positions.size();
    for (int index = 0; index < positions.size(); index++) begin
      list_model[bank][index] = entry(base + index, 130 + 5 * index, positions[index]);
    end
  endfunction

  task automatic pulse(ref logic signal);
    signal = 1'b1;
    step();
    signal = 1'b0;
  endtask

  task automatic commit(input bit group_mode);
    group = group_mode;
    pulse(push);
    group = 1'b0;
  endtask

  // Wait until a firing with this position has been announced
  task automatic wait_position(input szb_cpos_e position);
    int unsigned seen;
    seen = firings.size();
    forever begin
      step();
      if (firings.size() > seen) begin
        seen = firings.size();
        if (firings[$].cpos == position) break;
      end
    end
    step(2);
  endtask

  task automatic wait_swap(input int unsigned count_before);
    while (result_count == 8'(count_before)) step();
    step(8);
  endtask

  // Check the whole record: boundaries a PRI apart, every firing from the bank active at its
  // boundary and in list order, entry 0 after each swap, and a cut only where an open group
  // meets a swap
  task automatic check_record(input string what);
    bit good;
    int unsigned bank;
    int unsigned index;
    int unsigned cuts_expected;
    logic [63:0] word;
    bit open;
    good = firings.size() == boundary_frames.size() && firings.size() > 0;
    bank = firings.size() > 0 ? int'(firings[0].bank) : 0;
    index = 0;
    open = 1'b0;
    cuts_expected = 0;
    for (int k = 0; good && k < firings.size(); k++) begin
      if (k > 0 && swap_at_boundary[k]) begin
        bank  = 1 - bank;
        index = 0;
        if (open) cuts_expected++;
        if (open)
          good &= cut_frames.size() >= cuts_expected
            && cut_frames[cuts_expected-1] == boundary_frames[k];
      end
      word = list_model[bank][index];
      good &= firings[k].bank == bank && firings[k].line == word[31:16];
      good &= firings[k].cpos == szb_cpos_e'(word[56:55]);
      if (k + 1 < firings.size()) begin
        good &= boundary_frames[k+1] == boundary_frames[k] + word[51:32];
      end
      if (!good) begin
        $display("     firing %0d: bank %0d line %0d position %0d, expected bank %0d entry %0d", k,
                 firings[k].bank, firings[k].line, firings[k].cpos, bank, index);
      end
      open  = word[56:55] inside {2'd1, 2'd2};
      index = (index + 1) % length_model[bank];
    end
    good &= cut_frames.size() == cuts_expected;
    check(good, $sformatf(
          "%s: %0d firings, %0d swaps, %0d cuts",
          what,
          firings.size(),
          swaps_seen(),
          cut_frames.size()
          ));
  endtask

  function automatic int unsigned swaps_seen();
    int unsigned count;
    count = 0;
    foreach (swap_at_boundary[k]) if (swap_at_boundary[k]) count++;
    return count;
  endfunction

  // Index of the first boundary after the frame of a command, which is that of the
  // announcement the command follows
  function automatic int first_boundary_after(longint unsigned frame);
    foreach (boundary_frames[k]) if (boundary_frames[k] > frame) return k;
    return -1;
  endfunction

  initial begin
    longint unsigned push_frame;
    int k;
    int unsigned result_before;
    rst_n = 1'b0;
    push = 1'b0;
    group = 1'b0;
    run_req = 1'b0;
    stop_req = 1'b0;
    starts = 0;
    idle_swaps = 0;
    limits = '0;
    limits.duty_block_log2 = 8'd4;
    limits.duty_blocks = 4'd0;

    // The first idle swap makes bank 1 active
    fill_positions(1, 100, '{PosSingle, PosFirst, PosMiddle, PosMiddle, PosMiddle, PosLast});
    fill_positions(0, 200, '{PosFirst, PosMiddle, PosLast, PosSingle});
    step(3);
    rst_n = 1'b1;
    step(3);

    $display("seq_commit: idle swap and RUN");
    commit(1'b0);
    wait_swap(0);
    check(active_bank == 1'b1 && bank_valid && !holdoff, "idle swap makes bank 1 active");
    pulse(run_req);

    // A default command passing mid-group swaps at the next boundary and cuts the group
    $display("seq_commit: default command mid-group");
    wait_position(PosMiddle);
    push_frame = frame_model;
    result_before = result_count;
    commit(1'b0);
    wait_swap(result_before);
    k = first_boundary_after(push_frame);
    check(k > 0 && swap_at_boundary[k] && swaps_seen() == 1,
          "default swap at the first boundary after the command");
    check(cut_frames.size() == 1 && cut_frames[0] == boundary_frames[k],
          "the open group is cut at the swap boundary");

    // A GROUP command passing mid-group waits for the group's last entry
    $display("seq_commit: GROUP command mid-group");
    wait_position(PosFirst);
    push_frame = frame_model;
    result_before = result_count;
    commit(1'b1);
    wait_swap(result_before);
    k = first_boundary_after(push_frame);
    check(k > 0 && !swap_at_boundary[k] && !swap_at_boundary[k+1] && swap_at_boundary[k+2],
          "GROUP swap at the first boundary after the group's last entry");
    check(cut_frames.size() == 1, "no cut for the GROUP swap");

    // Repeated GROUP commands from every position lose no group
    $display("seq_commit: repeated GROUP commands");
    for (int round = 0; round < 6; round++) begin
      wait_position(round % 3 == 0 ? PosFirst : round % 3 == 1 ? PosMiddle : PosSingle);
      result_before = result_count;
      commit(1'b1);
      wait_swap(result_before);
    end
    check(cut_frames.size() == 1 && swaps_seen() == 8, $sformatf(
          "eight swaps, six of them GROUP, and still one cut (%0d swaps, %0d cuts)",
          swaps_seen(),
          cut_frames.size()
          ));
    check(starts == 9, $sformatf("one check per command (%0d)", starts));

    // A default command at a boundary with no group open cuts nothing
    $display("seq_commit: default command after a last entry");
    wait_position(PosLast);
    result_before = result_count;
    commit(1'b0);
    wait_swap(result_before);
    check(cut_frames.size() == 1, "no cut when no group is open at the swap");
    check_record("record of the run");

    // An idle sequencer has no group open and a GROUP command swaps at once
    $display("seq_commit: GROUP command while idle");
    wait_position(PosMiddle);
    pulse(stop_req);
    while (!seq_idle) step();
    step(2);
    check(cut_frames.size() == 2 && !group_open, "STOP mid-group cuts once");
    result_before = result_count;
    commit(1'b1);
    wait_swap(result_before);
    check(idle_swaps == 2 && seq_idle, "GROUP swap at once while idle");

    check_verdict(checks_made);
  end

endmodule
