// Compounding unit test

module tb_szb_cmp;

  import szb_pkg::*;

`ifdef CFG_REDUCED
  localparam szb_cfg_t Cfg = SzbCfgReduced;
`else
  localparam szb_cfg_t Cfg = SzbCfgFull;
`endif
  localparam int NumBeams = Cfg.NumBeams;
  localparam int AccDepth = Cfg.AccDepth;
  localparam int Latency = 7;
  localparam int TimeoutCycles = 6_000_000;
  localparam int FullLine = AccDepth - 1;

  // One expected output line of a beam
  class out_line_t;
    szb_tag_t tag;
    szb_flags_t flags;
    bit iq;
    logic [31:0] data[$];
    bit clip[$];
    int cycle[$];
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  szb_beam_t [NumBeams-1:0] beam_in;
  logic group_cut;
  szb_beam_t [NumBeams-1:0] beam_out;
  logic [NumBeams-1:0] drop;
  logic [NumBeams-1:0] sat;

  szb_cmp #(
      .Cfg(Cfg)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .beam_i     (beam_in),
      .group_cut_i(group_cut),
      .beam_o     (beam_out),
      .drop_o     (drop),
      .sat_o      (sat)
  );

  always #1 clk = ~clk;

  // Reference state of each beam, from the compounding rules
  bit open[NumBeams];
  int group_size[NumBeams];
  szb_flags_t group_flags[NumBeams];
  int acc_i[NumBeams][AccDepth];
  int acc_q[NumBeams][AccDepth];
  out_line_t expected[NumBeams][$];
  out_line_t current[NumBeams];

  localparam string UnitName = "cmp";
  localparam int UnitErrorsShown = 30;
  `include "szb_unit_check.svh"

  // Totals
  int cycle = 0;
  int seed = 17;
  int drops_expected[NumBeams];
  int drops_seen[NumBeams];
  int orphans_expected = 0;
  int orphans_seen = 0;
  int unclosed_expected = 0;
  int unclosed_seen = 0;
  int lines_out = 0;
  int samples_out = 0;
  int compound_lines = 0;
  int single_lines = 0;
  int clipped_samples = 0;
  int sizes_seen[GroupMax+1];
  int shifts_seen[ShiftMax+1];

  function automatic int next_random(int range);
    seed = seed * 1103515245 + 12345;
    return int'((unsigned'(seed) >> 8) % unsigned'(range));
  endfunction

  function automatic int sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  // Compound output of one half, half up
  function automatic int compound(longint sum, int shift, output bit clipped);
    longint scaled;
    scaled  = (shift == 0) ? sum : ((sum + (longint'(1) << (shift - 1))) >>> shift);
    clipped = (scaled > 32767) || (scaled < -32768);
    return sat16(scaled);
  endfunction

  // Count cycles on the rising edge, so that the driver and the checker agree
  always @(posedge clk) cycle <= cycle + 1;

  task automatic tick();
    @(negedge clk);
    if (cycle > TimeoutCycles) check_abort($sformatf("watchdog after %0d cycles", cycle));
  endtask

  // Cut every open group, as the sequencer does at a boundary
  task automatic cut();
    for (int b = 0; b < NumBeams; b++) begin
      if (open[b]) drops_expected[b]++;
      open[b] = 0;
    end
    group_cut = 1'b1;
    tick();
    group_cut = 1'b0;
  endtask

  // Draw one sample half of the given amplitude class
  function automatic int draw(int amplitude);
    unique case (amplitude)
      0: return next_random(201) - 100;
      1: return next_random(8193) - 4096;
      2: return next_random(65536) - 32768;
      default: return (next_random(2) == 1) ? 32767 - next_random(4) : -32768 + next_random(4);
    endcase
  endfunction

  // Play one firing's lines on the beams of the mask. A reset_at of zero or more resets
  // the unit after that many samples.
  task automatic play_line(szb_cpos_e cpos, int beams, int count, bit iq, int shift, int amplitude,
                           bit bank, int gap, int reset_at = -1, int decim = -1);
    szb_tag_t tag[NumBeams];
    szb_flags_t flags[NumBeams];
    logic [31:0] data[NumBeams][$];
    out_line_t line[NumBeams];
    int firing;

    // Draw the lines
    firing = next_random(1 << 30);
    for (int b = 0; b < NumBeams; b++) begin
      line[b] = null;
      if (b >= beams) continue;
      tag[b] = '0;
      tag[b].firing = 32'(firing);
      tag[b].frame = FrameWidth'(next_random(1 << 30));
      tag[b].line = LineIndexWidth'(next_random(65536));
      tag[b].beam = 2'(b);
      tag[b].bank = bank;
      tag[b].rx_profile = ProfileIndexWidth'(next_random(64));
      tag[b].format = iq ? FmtIq : FmtRf;
      tag[b].decim = (!iq || decim == 0) ? 2'd0 : 2'(next_random(4));
      tag[b].count = DepthWidth'(count);
      tag[b].cpos = cpos;
      tag[b].shift = ShiftWidth'(shift);
      tag[b].group_size = GroupSizeWidth'(next_random(32));
      flags[b] = '0;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        flags[b][bit_index] = (next_random(8) == 0);
      end
      data[b] = {};
      for (int i = 0; i < count; i++) begin
        logic [15:0] low;
        logic [15:0] high;
        low  = 16'(draw(amplitude));
        high = iq ? 16'(draw(amplitude)) : 16'h0000;
        data[b].push_back({high, low});
      end
    end

    // Apply the rules of each beam
    for (int b = 0; b < beams; b++) begin
      bit publish;
      publish = 0;
      unique case (cpos)
        PosSingle: begin
          if (open[b]) begin
            drops_expected[b]++;
            if (b == 0) unclosed_expected++;
          end
          open[b] = 0;
          publish = 1;
        end
        PosFirst: begin
          if (open[b]) begin
            drops_expected[b]++;
            if (b == 0) unclosed_expected++;
          end
          open[b] = 1;
          group_size[b] = 1;
          group_flags[b] = flags[b];
          for (int i = 0; i < count; i++) begin
            acc_i[b][i] = int'(signed'(data[b][i][15:0]));
            acc_q[b][i] = int'(signed'(data[b][i][31:16]));
          end
        end
        PosMiddle: begin
          if (open[b]) begin
            group_size[b]++;
            group_flags[b] |= flags[b];
            for (int i = 0; i < count; i++) begin
              acc_i[b][i] += int'(signed'(data[b][i][15:0]));
              acc_q[b][i] += int'(signed'(data[b][i][31:16]));
            end
          end else begin
            drops_expected[b]++;
            if (b == 0) orphans_expected++;
          end
        end
        default: begin
          if (open[b]) begin
            group_size[b]++;
            publish = 1;
            open[b] = 0;
          end else begin
            drops_expected[b]++;
            if (b == 0) orphans_expected++;
          end
        end
      endcase
      if (!publish) continue;

      // Expected published line
      line[b] = new();
      line[b].tag = tag[b];
      line[b].iq = iq;
      if (cpos == PosSingle) begin
        line[b].tag.group_size = GroupSizeWidth'(1);
        line[b].flags = flags[b];
        for (int i = 0; i < count; i++) begin
          line[b].data.push_back(data[b][i]);
          line[b].clip.push_back(0);
        end
      end else begin
        line[b].tag.group_size = GroupSizeWidth'(group_size[b]);
        line[b].flags = group_flags[b] | flags[b];
        for (int i = 0; i < count; i++) begin
          bit clip_i;
          bit clip_q;
          int y_i;
          int y_q;
          y_i =
              compound(longint'(acc_i[b][i]) + longint'(signed'(data[b][i][15:0])), shift, clip_i);
          y_q =
              compound(longint'(acc_q[b][i]) + longint'(signed'(data[b][i][31:16])), shift, clip_q);
          line[b].data.push_back({16'(y_q), 16'(y_i)});
          line[b].clip.push_back(clip_i || (iq && clip_q));
          if (clip_i || (iq && clip_q)) line[b].flags.cmp_sat = 1'b1;
        end
        sizes_seen[group_size[b]]++;
        shifts_seen[shift]++;
      end
      expected[b].push_back(line[b]);
    end

    // Drive the samples
    for (int i = 0; i < count; i++) begin
      if (i == reset_at) begin
        do_reset();
        return;
      end
      for (int b = 0; b < beams; b++) begin
        beam_in[b] = '0;
        beam_in[b].valid = 1'b1;
        beam_in[b].first = (i == 0);
        beam_in[b].last = (i == count - 1);
        beam_in[b].data = data[b][i];
        beam_in[b].tag = (i == 0) ? tag[b] :
            szb_tag_t'($bits(szb_tag_t)'({next_random(1 << 30), next_random(1 << 30),
                                          next_random(1 << 30), next_random(1 << 30)}));
        beam_in[b].flags = (i == count - 1) ? flags[b] : szb_flags_t'(8'(next_random(256)));
        if (line[b] != null) line[b].cycle.push_back(cycle + Latency);
      end
      tick();
      for (int b = 0; b < NumBeams; b++) beam_in[b] = '0;
      repeat (gap - 1) tick();
    end
  endtask

  // Reset in the middle of traffic: every open group closes without a count, and nothing
  // in flight comes out
  task automatic do_reset();
    for (int b = 0; b < NumBeams; b++) beam_in[b] = '0;
    rst_n = 1'b0;
    for (int b = 0; b < NumBeams; b++) begin
      open[b] = 0;
      expected[b].delete();
      current[b] = null;
    end
    repeat (3) tick();
    rst_n = 1'b1;
  endtask

  // Check every output sample against the expected lines
  always @(negedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < NumBeams; b++) begin
        if (dut.g_beam[0].u_beam.orphan && b == 0) orphans_seen++;
        if (dut.g_beam[0].u_beam.unclosed && b == 0) unclosed_seen++;
        if (drop[b]) drops_seen[b]++;
        if (!beam_out[b].valid) begin
          if (sat[b]) begin
            check_fail($sformatf("cycle %0d beam %0d: saturation pulse without a sample", cycle, b
                       ));
          end
          continue;
        end
        if (beam_out[b].first) begin
          if (current[b] != null) begin
            check_fail($sformatf("cycle %0d beam %0d: line starts inside a line", cycle, b));
          end
          if (expected[b].size() == 0) begin
            check_fail($sformatf("cycle %0d beam %0d: line without an expected line", cycle, b));
            continue;
          end
          current[b] = expected[b].pop_front();
          if (beam_out[b].tag != current[b].tag) begin
            check_fail(
                $sformatf(
                "cycle %0d beam %0d: tag %h, expected %h", cycle, b, beam_out[b].tag, current[b].tag
                ));
          end
        end
        if (current[b] == null || current[b].data.size() == 0) begin
          check_fail($sformatf("cycle %0d beam %0d: sample outside a line", cycle, b));
          continue;
        end
        begin
          logic [31:0] want;
          logic [31:0] mask;
          bit clip;
          int due;
          want = current[b].data.pop_front();
          clip = current[b].clip.pop_front();
          due  = current[b].cycle.pop_front();
          mask = current[b].iq ? 32'hFFFF_FFFF : 32'h0000_FFFF;
          samples_out++;
          if (((beam_out[b].data ^ want) & mask) != 0 || sat[b] != clip || cycle != due) begin
            check_fail($sformatf(
                       "cycle %0d beam %0d: data %h sat %b, expected %h sat %b at cycle %0d",
                       cycle,
                       b,
                       beam_out[b].data,
                       sat[b],
                       want,
                       clip,
                       due
                       ));
          end
          if (clip) clipped_samples++;
          if (beam_out[b].last != (current[b].data.size() == 0)) begin
            check_fail($sformatf(
                       "cycle %0d beam %0d: last %b with %0d samples left",
                       cycle,
                       b,
                       beam_out[b].last,
                       current[b].data.size()
                       ));
          end
          if (beam_out[b].last) begin
            if (beam_out[b].flags != current[b].flags) begin
              check_fail($sformatf(
                         "cycle %0d beam %0d: flags %b, expected %b",
                         cycle,
                         b,
                         beam_out[b].flags,
                         current[b].flags
                         ));
            end
            if (current[b].tag.group_size == 1) single_lines++;
            else compound_lines++;
            lines_out++;
            current[b] = null;
          end
        end
      end
    end
  end

  // Compare the counts so far
  task automatic check_counts(string name);
    repeat (Latency + 4) tick();
    for (int b = 0; b < NumBeams; b++) begin
      if (expected[b].size() != 0 || current[b] != null) begin
        check_fail($sformatf("%s beam %0d: %0d lines not published", name, b, expected[b].size()));
      end
      if (drops_seen[b] != drops_expected[b]) begin
        check_fail($sformatf(
                   "%s beam %0d: %0d drops, expected %0d", name, b, drops_seen[b], drops_expected[b]
                   ));
      end
    end
    if (orphans_seen != orphans_expected || unclosed_seen != unclosed_expected) begin
      check_fail($sformatf(
                 "%s: %0d orphan and %0d unclosed starts, expected %0d and %0d",
                 name,
                 orphans_seen,
                 unclosed_seen,
                 orphans_expected,
                 unclosed_expected
                 ));
    end
    $display("%s: %0d lines (%0d compound, %0d single), %0d samples, %0d clipped, %0d errors",
             name, lines_out, compound_lines, single_lines, samples_out, clipped_samples, errors);
  endtask

  // One random group of K lines, cut at a boundary inside it with a small chance
  task automatic random_group(int size);
    int beams;
    int count;
    int shift;
    int amplitude;
    bit iq;
    bit bank;
    beams = 1 + next_random(NumBeams);
    count = 1 + next_random(12);
    shift = next_random(ShiftMax + 1);
    amplitude = next_random(4);
    iq = next_random(2) == 1;
    bank = next_random(2) == 1;
    for (int k = 0; k < size; k++) begin
      szb_cpos_e cpos;
      cpos = (k == 0) ? PosFirst : (k == size - 1) ? PosLast : PosMiddle;
      play_line(cpos, beams, count, iq, shift, amplitude, bank, 10 + 10 * next_random(2));
      repeat (10 + next_random(30)) tick();
      if (k != size - 1 && next_random(40) == 0) begin
        cut();
        repeat (10) tick();
        return;
      end
    end
  endtask

  initial begin
    int phase_lines;
    for (int b = 0; b < NumBeams; b++) begin
      beam_in[b] = '0;
      drops_expected[b] = 0;
      drops_seen[b] = 0;
      open[b] = 0;
      current[b] = null;
    end
    group_cut = 1'b0;
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    $display("cmp test: %0d beams, accumulator depth %0d", NumBeams, AccDepth);

    // Leave reset with a line in the first cycle
    repeat (4) tick();
    rst_n = 1'b1;
    play_line(PosSingle, NumBeams, 5, 1'b1, 0, 2, 1'b0, 10);
    repeat (20) tick();
    check_counts("first cycle after reset");

    // Random groups of every size with singles between them
    for (int round = 0; round < 120; round++) begin
      int size;
      size = 2 + (round % (GroupMax - 1));
      if (next_random(3) == 0) begin
        play_line(PosSingle, 1 + next_random(NumBeams), 1 + next_random(12), next_random(2) == 1,
                  next_random(ShiftMax + 1), next_random(4), next_random(2) == 1, 10);
        repeat (10 + next_random(20)) tick();
      end
      random_group(size);
    end
    check_counts("random groups");

    // Saturation of both halves at every shift, with K of 16 at full scale
    for (int shift = 0; shift <= ShiftMax; shift++) begin
      for (int k = 0; k < GroupMax; k++) begin
        play_line((k == 0) ? PosFirst : (k == GroupMax - 1) ? PosLast : PosMiddle, NumBeams, 8,
                  1'b1, shift, 3, 1'b1, 10);
        repeat (12) tick();
      end
    end
    check_counts("saturation");

    // Lines that break the group order
    $display("order: middle and last with no open group, first and single into an open one");
    play_line(PosMiddle, NumBeams, 4, 1'b0, 1, 2, 1'b0, 10);
    repeat (15) tick();
    play_line(PosLast, NumBeams, 4, 1'b1, 1, 2, 1'b0, 10);
    repeat (15) tick();
    play_line(PosFirst, NumBeams, 4, 1'b1, 2, 2, 1'b0, 10);
    repeat (15) tick();
    play_line(PosFirst, NumBeams, 4, 1'b1, 2, 2, 1'b0, 10);
    repeat (15) tick();
    play_line(PosMiddle, NumBeams, 4, 1'b1, 2, 2, 1'b0, 10);
    repeat (15) tick();
    play_line(PosSingle, NumBeams, 4, 1'b0, 0, 2, 1'b0, 10);
    repeat (15) tick();
    cut();
    repeat (15) tick();
    play_line(PosFirst, 1, 3, 1'b0, 0, 2, 1'b1, 10);
    repeat (15) tick();
    cut();
    repeat (15) tick();
    play_line(PosLast, NumBeams, 3, 1'b0, 0, 2, 1'b1, 10);
    repeat (15) tick();
    check_counts("group order");

    // Reset in the middle of a group's line, then a first line in the first cycle
    $display("reset: inside a middle line, then a group from the first cycle");
    play_line(PosFirst, NumBeams, 6, 1'b1, 1, 2, 1'b0, 10);
    repeat (12) tick();
    play_line(PosMiddle, NumBeams, 6, 1'b1, 1, 2, 1'b0, 10, 3);
    play_line(PosFirst, NumBeams, 6, 1'b1, 3, 2, 1'b1, 10);
    repeat (12) tick();
    play_line(PosLast, NumBeams, 6, 1'b1, 3, 2, 1'b1, 10);
    repeat (12) tick();

    // Reset in the middle of a last line while it is published, then a middle line
    play_line(PosFirst, NumBeams, 6, 1'b0, 0, 2, 1'b0, 10);
    repeat (12) tick();
    play_line(PosLast, NumBeams, 20, 1'b0, 0, 2, 1'b0, 10, 12);
    play_line(PosMiddle, NumBeams, 3, 1'b0, 0, 2, 1'b0, 10);
    repeat (12) tick();

    // Reset between the lines of a group, then a single in the first cycle
    play_line(PosFirst, NumBeams, 6, 1'b1, 2, 2, 1'b1, 10);
    repeat (12) tick();
    do_reset();
    play_line(PosSingle, NumBeams, 6, 1'b1, 2, 2, 1'b1, 10);
    repeat (12) tick();
    play_line(PosLast, NumBeams, 6, 1'b1, 2, 2, 1'b1, 10);
    check_counts("reset");

    // Four beams of IQ at full rate: K of 16 at full line length, lines back to back
    $display("full rate: %0d beams, %0d lines of %0d samples, one per frame", NumBeams, GroupMax,
             FullLine);
    phase_lines = lines_out;
    for (int k = 0; k < GroupMax; k++) begin
      play_line((k == 0) ? PosFirst : (k == GroupMax - 1) ? PosLast : PosMiddle, NumBeams, FullLine,
                1'b1, 4, 2, 1'b0, 10, -1, 0);
    end
    check_counts("full rate");
    if (lines_out - phase_lines != NumBeams) begin
      check_fail($sformatf(
                 "full rate: %0d lines published, expected %0d", lines_out - phase_lines, NumBeams
                 ));
    end

    // Coverage of the group sizes and shifts
    for (int size = 2; size <= GroupMax; size++) begin
      if (sizes_seen[size] == 0) begin
        check_fail($sformatf("no compound line of %0d lines", size));
      end
    end
    for (int shift = 0; shift <= ShiftMax; shift++) begin
      if (shifts_seen[shift] == 0) begin
        check_fail($sformatf("no compound line with shift %0d", shift));
      end
    end
    if (clipped_samples == 0 || orphans_seen == 0 || unclosed_seen == 0) begin
      check_fail("saturation or group order not exercised");
    end

    $display("cmp: %0d lines, %0d samples", lines_out, samples_out);
    check_verdict(samples_out);
  end

endmodule
