// Firing sequencer testbench

module tb_seq;

  import szb_pkg::*;

  localparam szb_cfg_t Cfg = SzbCfgReduced;
  localparam int unsigned Slots = SlotsPerFrame;
  localparam int unsigned Setup = SetupFrames;
  localparam longint unsigned Watchdog = 1_000_000;
  localparam int unsigned ListLatency = 2;
  localparam int unsigned MaxEntries = 8;

  localparam string UnitName = "seq";
  localparam int UnitErrorsShown = 50;
  `include "szb_unit_check.svh"
  `include "tb_unit_common.svh"

  logic rst_n;
  logic run_req;
  logic stop_req;
  logic holdoff;
  logic tx_fault;
  szb_safe_limits_t limits;
  logic bank_valid;
  logic active_bank;
  logic [12:0] list_length;
  logic swap_req;
  logic swap_ack;
  logic seq_boundary;
  logic seq_idle;
  logic group_open;

  `include "tb_seq_setup.svh"

  longint unsigned since_reset;
  longint unsigned frame_model;
  int unsigned slot_model;
  longint unsigned boundaries[$];
  szb_firing_t firings[$];
  bit open_after_firing[$];
  bit open_at_boundary[$];
  longint unsigned cut_frames[$];
  int unsigned cuts_off_boundary;
  int unsigned fired;
  longint unsigned next_boundary;
  int unsigned swaps;
  int unsigned acks_off_boundary;

  // Count frames and slots from reset, as the time base must
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 0;
      frame_model <= 0;
      slot_model  <= 0;
    end else begin
      since_reset <= since_reset + 1;
      if (slot_model == Slots - 1) begin
        slot_model  <= 0;
        frame_model <= frame_model + 1;
      end else begin
        slot_model <= slot_model + 1;
      end
    end
  end

  // Record boundaries, firings, cuts and swaps, with the open group seen at each
  always @(posedge clk) begin
    if (rst_n) begin
      if (seq_boundary) begin
        boundaries.push_back(frame_model);
        open_at_boundary.push_back(group_open);
      end
      if (firing.valid) begin
        firings.push_back(firing);
        open_after_firing.push_back(group_open);
        fired++;
      end
      if (group_cut) begin
        cut_frames.push_back(frame_model);
        if (!seq_boundary) cuts_off_boundary++;
      end
      // Apply an acknowledged swap and drop the request, as the commit logic does
      if (swap_ack) begin
        swaps++;
        if (!seq_boundary) acks_off_boundary++;
        active_bank <= !active_bank;
        list_length <= 13'(length_model[!active_bank]);
        swap_req <= 1'b0;
      end
    end
  end

  task automatic pulse_run();
    run_req = 1'b1;
    step();
    run_req = 1'b0;
  endtask

  task automatic pulse_stop();
    stop_req = 1'b1;
    step();
    stop_req = 1'b0;
  endtask

  // Entry fields at the bit positions of the firing list
  function automatic logic [63:0] entry(int unsigned tx, int unsigned rx, int unsigned line,
                                        int unsigned pri, int unsigned beams,
                                        int unsigned position = 0);
    return {7'b0, 2'(position), 3'(beams), 20'(pri), 16'(line), 8'(rx), 8'(tx)};
  endfunction

  function automatic void fill_list(int unsigned bank, int unsigned length, int unsigned seed);
    length_model[bank] = length;
    for (int index = 0; index < MaxEntries; index++) begin
      list_model[bank][index] = entry(
          seed + index,
          seed + 2 * index + 1,
          100 * seed + index,
          140 + 7 * index + seed,
          1 + (index + seed) % 4
      );
    end
  endfunction

  // Duty window in cycles, with the block length clipped to 16 to 2**24 cycles
  function automatic longint unsigned duty_window();
    int unsigned block_log2;
    block_log2 = limits.duty_block_log2 < 4 ? 4 : limits.duty_block_log2 > 24 ? 24 :
        limits.duty_block_log2;
    return (longint'(limits.duty_blocks) + 1) << block_log2;
  endfunction

  // Frame of the first slot 0 after a cycle
  function automatic longint unsigned next_frame_after(longint unsigned at_cycle);
    return at_cycle / Slots + 1;
  endfunction

  function automatic longint unsigned quiet_frames();
    return (duty_window() + Slots - 1) / Slots;
  endfunction

  task automatic wait_firings(input int unsigned count);
    while (firings.size() < count) begin
      @(posedge firing.valid);
      step(2);
    end
  endtask

  task automatic wait_idle();
    while (!seq_idle) step();
  endtask

  // Check a run of firings against the list: boundaries PRI frames apart, entries in order,
  // and keep the frame of the boundary that follows
  task automatic check_run(input int unsigned bank, input int unsigned first_index,
                           input int unsigned first_number, input longint unsigned first_frame,
                           input int unsigned count, input string what);
    longint unsigned frame;
    int unsigned index;
    bit good;
    logic [63:0] word;
    bit open_before;
    good = boundaries.size() >= count && firings.size() >= count;
    open_before = 1'b0;
    frame = first_frame;
    index = first_index;
    for (int k = 0; good && k < count; k++) begin
      word = list_model[bank][index];
      good = boundaries[k] == frame && firings[k].firing == 32'(first_number + k);
      good &= firings[k].start_frame == 32'(frame + Setup) && firings[k].bank == bank;
      good &= firings[k].line == word[31:16] && firings[k].beam_count == word[54:52];
      good &= firings[k].tx_profile == word[7:0] && firings[k].rx_profile == word[15:8];
      good &= firings[k].cpos == szb_cpos_e'(word[56:55]);

      // A group is open after a first or middle entry, and still at the next boundary
      good &= open_after_firing[k] == (word[56:55] inside {2'd1, 2'd2});
      if (k > 0) good &= open_at_boundary[k] == open_before;
      open_before = word[56:55] inside {2'd1, 2'd2};
      if (!good) begin
        $display("     firing %0d: boundary in frame %0d, expected %0d", k, boundaries[k], frame);
        $display("     number %0d, start frame %0d, line %0d, bank %0d, position %0d",
                 firings[k].firing, firings[k].start_frame, firings[k].line, firings[k].bank,
                 firings[k].cpos);
        $display("     group open %0d after it, %0d at its boundary", open_after_firing[k],
                 open_at_boundary[k]);
      end
      frame += word[51:32];
      index = (index + 1) % length_model[bank];
    end
    next_boundary = frame;
    check(good, what);
  endtask

  task automatic clear_records();
    boundaries.delete();
    firings.delete();
    open_at_boundary.delete();
    open_after_firing.delete();
  endtask

  // Fill a list with the given compound positions
  function automatic void fill_positions(int unsigned bank, int unsigned seed,
                                         int unsigned positions[$]);
    length_model[bank] = positions.size();
    for (int index = 0; index < positions.size(); index++) begin
      list_model[bank][index] = entry(
          seed + index,
          seed + 1,
          100 * seed + index,
          130 + 3 * index,
          1 + seed % 4,
          positions[index]
      );
    end
  endfunction

  // Wait for the boundary at which the sequencer stops and check the cut there
  task automatic expect_stop(input bit cut_expected, input string what);
    int unsigned seen_cuts;
    int unsigned seen_boundaries;
    int unsigned seen_firings;
    seen_cuts = cut_frames.size();
    seen_boundaries = boundaries.size();
    seen_firings = firings.size();
    wait_idle();
    step(4);
    check(boundaries.size() == seen_boundaries + 1 && firings.size() == seen_firings, $sformatf(
          "%s: stops at the next boundary without a firing", what));
    if (cut_expected) begin
      check(cut_frames.size() == seen_cuts + 1 && cut_frames[$] == boundaries[$], $sformatf(
            "%s: one cut at the stop boundary", what));
    end else begin
      check(cut_frames.size() == seen_cuts, $sformatf("%s: no cut with no group open", what));
    end
    check(!group_open && cuts_off_boundary == 0, $sformatf(
          "%s: group closed, every cut at a boundary", what));
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    step(2);
  endtask

  // Stop at the next boundary and give the frame of that boundary
  task automatic stop_run(output longint unsigned stop_frame);
    int unsigned seen;
    pulse_stop();
    seen = boundaries.size();
    while (boundaries.size() == seen) step();
    stop_frame = boundaries[$];
    step(2);
    check(seq_idle && !running && firings.size() == seen,
          "STOP takes effect at the next boundary without a firing");
  endtask

  initial begin
    longint unsigned run_cycle;
    longint unsigned stop_frame;
    longint unsigned first_frame;
    int unsigned number;
    rst_n = 1'b0;
    run_req = 1'b0;
    stop_req = 1'b0;
    holdoff = 1'b0;
    tx_fault = 1'b0;
    bank_valid = 1'b0;
    active_bank = 1'b0;
    swap_req = 1'b0;
    fired = 0;
    cuts_off_boundary = 0;
    next_boundary = 0;
    swaps = 0;
    acks_off_boundary = 0;
    limits = '0;
    limits.duty_block_log2 = 8'd8;
    limits.duty_blocks = 4'd3;
    fill_list(0, 3, 1);
    fill_list(1, 2, 5);
    list_length = 13'(length_model[0]);
    do_reset();

    // Refuse RUN without a valid bank, with the holdoff and with a fault
    $display("seq: RUN refused while it may not start");
    pulse_run();
    step(30);
    check(seq_idle && boundaries.size() == 0, "RUN ignored without a valid bank");
    bank_valid = 1'b1;
    holdoff = 1'b1;
    pulse_run();
    step(30);
    check(seq_idle && boundaries.size() == 0, "RUN ignored while the holdoff is set");
    holdoff  = 1'b0;
    tx_fault = 1'b1;
    pulse_run();
    step(30);
    check(seq_idle && boundaries.size() == 0, "RUN ignored while a transmit fault is set");
    tx_fault = 1'b0;

    // First RUN after reset starts at the next frame, with entries in order and wrapping
    $display("seq: first RUN after reset");
    step(3);
    run_cycle = since_reset;
    pulse_run();
    check(running && !seq_idle, "RUNNING set during the wait for the first boundary");
    wait_firings(7);
    check_run(0, 0, 1, next_frame_after(run_cycle), 7,
              "seven firings from the next frame start, list wraps");
    check(firing_count == 32'd7, "firing count 7");

    // A swap requested mid-run lands on the next boundary and restarts at entry 0
    $display("seq: swap while running");
    clear_records();
    step(5);
    swap_req = 1'b1;
    wait_firings(4);
    check(swaps == 1 && acks_off_boundary == 0 && active_bank == 1'b1,
          "one swap, acknowledged at a boundary");
    check_run(1, 0, 8, next_boundary, 4, "new list from entry 0 at the next boundary");

    // STOP, then RUN again at once: the first boundary waits for the duty window
    $display("seq: RUN soon after a STOP waits for the duty window (%0d cycles)", duty_window());
    first_frame = next_boundary;
    stop_run(stop_frame);
    check(stop_frame == first_frame, "stop boundary where the next firing would have been");
    clear_records();
    step(25);
    run_cycle = since_reset;
    pulse_run();
    wait_firings(2);
    first_frame = stop_frame + quiet_frames();
    if (first_frame < next_frame_after(run_cycle)) first_frame = next_frame_after(run_cycle);
    check_run(1, 0, 12, first_frame, 2,
              "first boundary a whole duty window after the stop boundary");

    // A STOP, the holdoff, a fault or a lost bank cancels a waiting RUN
    $display("seq: a waiting RUN is cancelled");
    stop_run(stop_frame);
    clear_records();
    pulse_run();
    step(20);
    pulse_stop();
    step(3);
    check(seq_idle && boundaries.size() == 0, "STOP cancels the waiting RUN");
    pulse_run();
    step(20);
    holdoff = 1'b1;
    step();
    holdoff = 1'b0;
    step(3);
    check(seq_idle && boundaries.size() == 0, "holdoff cancels the waiting RUN");
    pulse_run();
    step(20);
    tx_fault = 1'b1;
    step();
    tx_fault = 1'b0;
    step(3);
    check(seq_idle && boundaries.size() == 0, "transmit fault cancels the waiting RUN");
    pulse_run();
    step(20);
    bank_valid = 1'b0;
    step();
    bank_valid = 1'b1;
    step(3);
    check(seq_idle && boundaries.size() == 0, "lost bank cancels the waiting RUN");

    // The window still counts from the stop boundary after cancelled RUNs
    run_cycle = since_reset;
    pulse_run();
    wait_firings(1);
    first_frame = stop_frame + quiet_frames();
    if (first_frame < next_frame_after(run_cycle)) first_frame = next_frame_after(run_cycle);
    check_run(1, 0, 14, first_frame, 1, "first boundary still counted from the stop boundary");

    // A holdoff in a firing flags it and stops the sequencer at the next boundary
    $display("seq: holdoff and fault in a firing");
    step(200);
    holdoff = 1'b1;
    step(2);
    check(tx_flags == 2'b10, "holdoff flags the current firing");
    holdoff = 1'b0;
    number  = firings.size();
    wait_idle();
    step(4);
    check(firings.size() == number && !running, "holdoff stops the sequencer at the next boundary");

    // A fault in a firing does the same
    clear_records();
    pulse_run();
    wait_firings(1);
    step(200);
    tx_fault = 1'b1;
    step(2);
    check(tx_flags == 2'b01, "transmit fault flags the current firing");
    tx_fault = 1'b0;
    wait_idle();
    step(4);
    check(firings.size() == 1, "transmit fault stops the sequencer at the next boundary");

    // A lost bank stops the sequencer at the next boundary
    clear_records();
    pulse_run();
    wait_firings(1);
    check(tx_flags == 2'b00, "a firing announced with nothing set carries no flag");
    step(200);
    bank_valid = 1'b0;
    wait_idle();
    step(4);
    check(firings.size() == 1 && boundaries.size() == 2,
          "lost bank stops the sequencer at the next boundary");
    bank_valid = 1'b1;

    // RUN and STOP in one write are a STOP: an idle sequencer stays idle
    $display("seq: RUN and STOP in one write");
    clear_records();
    run_req  = 1'b1;
    stop_req = 1'b1;
    step();
    run_req  = 1'b0;
    stop_req = 1'b0;
    step(3 * Slots);
    check(seq_idle && !running && boundaries.size() == 0,
          "RUN with STOP leaves an idle sequencer idle");
    pulse_run();
    wait_firings(1);
    run_req  = 1'b1;
    stop_req = 1'b1;
    step();
    run_req  = 1'b0;
    stop_req = 1'b0;
    wait_idle();
    check(firings.size() == 1, "RUN with STOP stops a running sequencer at its boundary");

    // A short block length is clipped to 16 cycles
    $display("seq: duty block length clipped below");
    limits.duty_block_log2 = 8'd2;
    limits.duty_blocks = 4'd0;
    step(2);
    stop_frame = boundaries[$];
    clear_records();
    run_cycle = since_reset;
    pulse_run();
    wait_firings(1);
    first_frame = stop_frame + quiet_frames();
    if (first_frame < next_frame_after(run_cycle)) first_frame = next_frame_after(run_cycle);
    check(quiet_frames() == 2, "clipped window of 16 cycles is two frames");
    check_run(1, 0, fired, first_frame, 1, "RUN after a 16-cycle window");

    // A long block length is clipped to 2**24 cycles. The wait is checked for its first
    // 10,000 frames only, which is far more than the 256 cycles of the unclipped low bits,
    // and the window register against the clipped value.
    $display("seq: duty block length clipped above, %0d cycles", 64'd1 << 24);
    limits.duty_block_log2 = 8'd40;
    stop_run(stop_frame);
    clear_records();
    step(2);
    check(duty_window() == 64'd1 << 24 && u_seq.window_q == 29'(duty_window()),
          "window register holds the clipped window of 2**24 cycles");
    pulse_run();
    step(10_000 * Slots);
    check(running && boundaries.size() == 0, "no boundary in the first 10,000 frames of the wait");
    pulse_stop();
    step(3);
    check(seq_idle && boundaries.size() == 0, "STOP cancels the long wait");

    // Reset in a run: the next RUN starts at once, numbered from 1
    $display("seq: reset while running");
    do_reset();
    clear_records();
    fired = 0;
    check(seq_idle && firing_count == 0 && tx_flags == 2'b00,
          "reset leaves the sequencer idle and cleared");
    active_bank = 1'b0;
    list_length = 13'(length_model[0]);
    run_cycle   = since_reset;
    pulse_run();
    wait_firings(4);
    check_run(0, 0, 1, next_frame_after(run_cycle), 4,
              "first RUN after reset starts at the next frame");

    // Compound groups: positions, the open group and cuts at each cause
    $display("seq: compound positions and group_open");
    check(cut_frames.size() == 0, "no cut while every entry is a single");
    stop_run(stop_frame);
    limits.duty_block_log2 = 8'd4;
    limits.duty_blocks = 4'd0;
    fill_positions(0, 3, '{PosSingle, PosFirst, PosMiddle, PosMiddle, PosLast, PosFirst, PosLast});
    fill_positions(1, 6, '{PosFirst, PosMiddle, PosLast, PosSingle});
    active_bank = 1'b0;
    list_length = 13'(length_model[0]);
    step(4 * Slots);
    clear_records();
    pulse_run();
    wait_firings(9);
    check_run(0, 0, fired - 8, boundaries[0], 9, "positions in list order through the wrap");
    check(cut_frames.size() == 0, "no cut while the groups complete");
    check(group_open, "group open after a first entry");

    $display("seq: STOP cuts the open group");
    stop_run(stop_frame);
    check(cut_frames.size() == 1 && cut_frames[0] == stop_frame, "one cut at the STOP boundary");
    check(!group_open, "group closed after the cut");

    // RUN starts at entry 0, so the next group is whole
    $display("seq: fault, holdoff and lost bank cut the open group");
    clear_records();
    pulse_run();
    wait_firings(3);
    check_run(0, 0, fired - 2, boundaries[0], 3, "RUN after a cut starts at entry 0");
    step(100);
    tx_fault = 1'b1;
    step();
    tx_fault = 1'b0;
    expect_stop(1, "fault in a middle firing");

    clear_records();
    pulse_run();
    wait_firings(2);
    step(100);
    holdoff = 1'b1;
    step();
    holdoff = 1'b0;
    expect_stop(1, "holdoff in a first firing");

    clear_records();
    pulse_run();
    wait_firings(4);
    check_run(0, 0, fired - 3, boundaries[0], 4, "RUN after the holdoff starts at entry 0");
    step(100);
    bank_valid = 1'b0;
    expect_stop(1, "lost bank in a middle firing");
    bank_valid = 1'b1;

    $display("seq: a stop with no group open cuts nothing");
    clear_records();
    pulse_run();
    wait_firings(5);
    check(!group_open, "group closed after a last entry");
    pulse_stop();
    expect_stop(0, "STOP after a last entry");
    clear_records();
    pulse_run();
    wait_firings(1);
    step(100);
    tx_fault = 1'b1;
    step();
    tx_fault = 1'b0;
    expect_stop(0, "fault in a single firing");

    // A swap mid-group cuts it at the swap boundary and the new list starts at entry 0
    $display("seq: a swap cuts the open group");
    clear_records();
    number = cut_frames.size();
    pulse_run();
    wait_firings(3);
    check(group_open, "group open after a middle entry");
    swap_req = 1'b1;
    wait_firings(7);
    check(cut_frames.size() == number + 1 && cut_frames[$] == boundaries[3],
          "one cut at the swap boundary");
    check(active_bank == 1'b1 && swaps == 2, "swap acknowledged at that boundary");
    firings = firings[3:$];
    boundaries = boundaries[3:$];
    open_after_firing = open_after_firing[3:$];
    open_at_boundary = open_at_boundary[3:$];
    check_run(1, 0, fired - 3, boundaries[0], 4, "new list from entry 0 after the cut");

    // After the new list's last and single entries no group is open, and a swap cuts nothing
    $display("seq: a swap with no group open");
    check(!group_open, "group closed after a single entry");
    clear_records();
    number   = cut_frames.size();
    swap_req = 1'b1;
    wait_firings(3);
    check(cut_frames.size() == number && active_bank == 1'b0 && swaps == 3,
          "swap at the next boundary without a cut");
    check_run(0, 0, fired - 2, boundaries[0], 3, "old bank's list from entry 0");

    // Reset closes the group without a cut
    $display("seq: reset with a group open");
    check(group_open, "group open before the reset");
    number = cut_frames.size();
    do_reset();
    check(!group_open && cut_frames.size() == number, "reset closes the group without a cut");

    // The boundary decides on the inputs of the cycle before it, so a swap request or a
    // holdoff that rises in the boundary cycle itself is taken at the following boundary
    $display("seq: swap request and holdoff raised in a boundary cycle");
    pulse_run();
    wait_firings(1);
    clear_records();
    number = swaps;
    while (!seq_boundary) step();
    swap_req = 1'b1;
    step();
    check(swaps == number, "no acknowledge for a request raised in the boundary cycle");
    wait_firings(2);
    check(swaps == number + 1 && acks_off_boundary == 0 && firings[0].bank != firings[1].bank,
          "swap at the following boundary");
    check(firings[1].bank == active_bank && firings[1].line == list_model[active_bank][0][31:16],
          "new list from entry 0 at the following boundary");

    clear_records();
    while (!seq_boundary) step();
    holdoff = 1'b1;
    step();
    wait_idle();
    step(4);
    holdoff = 1'b0;
    check(firings.size() == 1 && boundaries.size() == 2,
          "holdoff raised in the boundary cycle: one more firing, stop at the following boundary");
    check(tx_flags[1], "the firing announced under the holdoff is flagged");

    check_verdict(checks_made);
  end

endmodule
