// Summation and gain unit test

module tb_szb_sum;

  import szb_pkg::*;

`ifdef CFG_REDUCED
  localparam szb_cfg_t Cfg = SzbCfgReduced;
`else
  localparam szb_cfg_t Cfg = SzbCfgFull;
`endif
  localparam int NumBeams = Cfg.NumBeams;
  localparam int NumSlices = Cfg.NumChannels / 8;
  localparam int TimeoutCycles = 400000;

  typedef struct {
    logic [NumBeams-1:0] valid;
    bit first;
    bit last;
    logic [RfWidth-1:0] rf[NumBeams];
    szb_flags_t flags[NumBeams];
    int saturations;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  szb_time_t time_base;
  szb_firing_t firing;
  szb_load_t load;
  logic load_done;
  logic part_valid;
  szb_line_t part_line;
  logic signed [NumSlices-1:0][NumBeams-1:0][PartialWidth-1:0] part_sum;
  logic [NumBeams-1:0] part_delay_range;
  logic part_rx_error;
  logic [1:0] tx_flags;
  szb_beam_t [NumBeams-1:0] beam;
  logic sat;
  szb_role_e role = RoleSingle;
  logic casc_flag = 1'b0;
  szb_casc_sum_t casc_sum;
  szb_casc_sum_t casc_key;
  szb_casc_leaf_t casc_leaf = '0;

  typedef struct packed {
    longint         due;
    szb_casc_leaf_t leaf;
  } response_t;

  szb_sum #(
      .Cfg(Cfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .time_i            (time_base),
      .firing_i          (firing),
      .load_i            (load),
      .load_done_i       (load_done),
      .part_valid_i      (part_valid),
      .part_line_i       (part_line),
      .part_sum_i        (part_sum),
      .part_delay_range_i(part_delay_range),
      .part_rx_error_i   (part_rx_error),
      .tx_flags_i        (tx_flags),
      .role_i            (role),
      .casc_flag_i       (casc_flag),
      .casc_sum_o        (casc_sum),
      .casc_key_o        (casc_key),
      .casc_leaf_i       (casc_leaf),
      .beam_o            (beam),
      .sat_o             (sat)
  );

  always #1 clk = ~clk;

  expect_t expected[$];
  localparam string UnitName = "sum";
  localparam int UnitErrorsShown = 20;
  `include "szb_unit_check.svh"
  int samples = 0;
  int seed = 11;
  int cycle = 0;
  int sat_pulses = 0;
  int sat_expected = 0;
  int sum_high = 0;
  int sum_low = 0;
  int rf_high = 0;
  int rf_low = 0;
  int last_breakpoint = 0;
  int dropped = 0;

  // Firing and profile of the line under test
  int gain_curve[GainPoints];
  int beam_count;
  int line_count;
  logic [31:0] firing_number;
  logic [FrameWidth-1:0] start_frame;
  logic [LineIndexWidth-1:0] line_index;
  logic [ProfileIndexWidth-1:0] rx_profile;
  logic bank;
  bit range_seen[NumBeams];
  bit sat_seen[NumBeams];
  bit miss_seen[NumBeams];

  // Cascade expectations: the leaf's sums, the root's keys and the leaf sums it is given
  szb_casc_sum_t leaf_expected[$];
  szb_casc_sum_t key_expected[$];
  szb_casc_leaf_t leaf_planned[$];
  response_t responses[$];
  longint edges = 0;
  int leaf_samples = 0;
  int keys_seen = 0;
  int leaf_matches = 0;
  int leaf_misses = 0;

  function automatic int next_random(int range);
    seed = seed * 1103515245 + 12345;
    return int'((unsigned'(seed) >> 8) % unsigned'(range));
  endfunction

  // Noise on the inputs that a role ignores, apart from the test's own sequence
  int noise_seed = 3;

  function automatic int noise_random(int range);
    noise_seed = noise_seed * 1103515245 + 12345;
    return int'((unsigned'(noise_seed) >> 8) % unsigned'(range));
  endfunction

  function automatic longint saturate(longint value, int width);
    longint high;
    high = (longint'(1) << (width - 1)) - 1;
    if (value > high) return high;
    if (value < -high - 1) return -high - 1;
    return value;
  endfunction

  // Reference gain at a depth
  function automatic longint gain_at(int depth);
    int index;
    int fraction;
    int upper;
    index = depth >> 8;
    fraction = depth & 255;
    upper = (index + 1 > GainPoints - 1) ? GainPoints - 1 : index + 1;
    return longint'(gain_curve[index])
        + ((longint'(gain_curve[upper] - gain_curve[index]) * fraction) >>> 8);
  endfunction

  task automatic tick();
    @(negedge clk);
    time_base.slot = (time_base.slot == 4'd9) ? 4'd0 : time_base.slot + 4'd1;
    if (time_base.slot == 0) time_base.frame++;
    cycle++;
    if (cycle > TimeoutCycles) begin
      check_abort($sformatf("watchdog after %0d cycles", cycle));
    end
  endtask

  // Announce a firing and stream its setup words
  task automatic setup(int beams, int first_depth, int count, int gain_style);
    beam_count = beams;
    line_count = count;
    firing_number = 32'(next_random(1 << 30));
    start_frame = FrameWidth'(next_random(1 << 30));
    line_index = LineIndexWidth'(next_random(65536));
    rx_profile = ProfileIndexWidth'(next_random(Cfg.NumRxProfiles));
    bank = next_random(2) == 1;
    for (int i = 0; i < GainPoints; i++) begin
      unique case (gain_style)
        0: gain_curve[i] = 4096 + 64 * i;
        1: gain_curve[i] = next_random(65536);
        default: gain_curve[i] = (i % 2 == 0) ? 65535 : 0;
      endcase
    end

    tick();
    firing = '0;
    firing.valid = 1'b1;
    firing.firing = firing_number;
    firing.start_frame = start_frame;
    firing.line = line_index;
    firing.beam_count = 3'(beams);
    firing.tx_profile = ProfileIndexWidth'(next_random(16));
    firing.rx_profile = rx_profile;
    firing.bank = bank;
    tick();
    firing.valid = 1'b0;

    // Every load address, with the receive profile words the unit needs
    for (int address = 16; address < LoadRxBase + RxProfileWords; address++) begin
      tick();
      load.valid = 1'b1;
      load.addr  = LoadAddrWidth'(address);
      load.data  = 32'(next_random(1 << 30)) ^ 32'(next_random(4) << 30);
      if (address == LoadRxBase + RxWordDepth) begin
        load.data = {16'(count), 16'(first_depth)};
      end
      if (address >= LoadRxBase + RxWordGain && address < LoadRxBase + RxWordGain + GainPoints / 2)
      begin
        int word;
        word = address - LoadRxBase - RxWordGain;
        load.data = {16'(gain_curve[2*word+1]), 16'(gain_curve[2*word])};
      end
    end
    tick();
    load = '0;
    load_done = 1'b1;
    tick();
    load_done = 1'b0;
    repeat (20) tick();
  endtask

  // Play one line, one sample per frame
  task automatic play_line(string name, int first_depth, int part_style, int reset_at);
    int done;
    done = samples;
    $display("line %s: %0d beams, depths %0d to %0d", name, beam_count, first_depth,
             first_depth + line_count - 1);
    for (int b = 0; b < NumBeams; b++) begin
      range_seen[b] = 0;
      sat_seen[b]   = 0;
      miss_seen[b]  = 0;
    end
    tx_flags = 2'(next_random(4));
    casc_flag = (role == RoleSingle) ? noise_random(2) == 0 : next_random(3) == 0;
    for (int i = 0; i < line_count; i++) begin
      expect_t item;
      szb_casc_sum_t leaf_item;
      szb_casc_leaf_t given;
      int depth;
      depth = first_depth + i;
      while (time_base.slot != 4'd5) tick();
      part_valid = 1'b1;
      part_line = '0;
      part_line.valid = 1'b1;
      part_line.first = (i == 0);
      part_line.last = (i == line_count - 1);
      part_line.depth = DepthWidth'(depth);
      part_line.newest = FrameWidth'(start_frame + 40 + depth);
      // Leave the quiet lines without range flags so that clearing is seen
      part_delay_range = (part_style != 0 && next_random(16) == 0) ?
          NumBeams'(next_random(1 << NumBeams)) : '0;
      part_rx_error = (i == line_count - 1) && (next_random(2) == 1);
      item.valid = '0;
      item.first = (i == 0);
      item.last = (i == line_count - 1);
      item.saturations = 0;
      if (depth >> 8 == GainPoints - 1) last_breakpoint++;
      leaf_item = '0;
      leaf_item.valid = 1'b1;
      leaf_item.first = item.first;
      leaf_item.last = item.last;
      leaf_item.depth = DepthWidth'(depth);
      leaf_item.firing = firing_number;
      leaf_item.bank = bank;
      given = '0;
      for (int b = 0; b < NumBeams; b++) begin
        longint beam_sum;
        longint leaf_sum;
        longint clipped;
        longint scaled;
        longint rf;
        bit saturated;
        beam_sum = 0;
        for (int s = 0; s < NumSlices; s++) begin
          int value;
          unique case ((part_style == 3) ? next_random(
              3
          ) : part_style)
            0: value = next_random(4001) - 2000;
            1: value = 300000 + next_random(224287);
            2: value = -524288 + next_random(224288);
            default: value = 0;
          endcase
          if (part_style == 4) value = next_random(1 << PartialWidth) - (1 << (PartialWidth - 1));
          part_sum[s][b] = PartialWidth'(value);
          beam_sum += value;
        end

        // The leaf hands on the exact sum, the root adds a matched leaf sum
        if (b < beam_count) begin
          leaf_item.beam_valid[b] = 1'b1;
          leaf_item.sum[b] = CascSumWidth'(beam_sum);
          if (item.last) begin
            leaf_item.flags[b].rx_error = part_rx_error;
            leaf_item.flags[b].delay_range = range_seen[b] || part_delay_range[b];
            leaf_item.flags[b].tx_fault = tx_flags[0];
            leaf_item.flags[b].tx_aborted = tx_flags[1];
            leaf_item.flags[b].casc_error = casc_flag;
          end
        end
        if (role == RoleRoot && b < beam_count && next_random(6) != 0) begin
          leaf_sum = (part_style == 0) ? longint'(next_random(8001)) - 4000
              : longint'(next_random(1 << 22)) - (1 << 21);
          given.match[b] = 1'b1;
          given.sum[b] = CascSumWidth'(leaf_sum);
          if (item.last) given.flags[b] = szb_flags_t'(next_random(256));
          beam_sum += leaf_sum;
          leaf_matches++;
        end else if (role == RoleRoot && b < beam_count) begin
          miss_seen[b] = 1;
          leaf_misses++;
        end
        clipped = saturate(beam_sum, BeamSumWidth);
        scaled = (clipped * gain_at(depth) + 2048) >>> 12;
        rf = saturate(scaled, RfWidth);
        saturated = (clipped != beam_sum) || (rf != scaled);
        item.rf[b] = RfWidth'(rf);
        item.flags[b] = '0;
        if (b < beam_count && role != RoleLeaf) begin
          item.valid[b] = 1'b1;
          if (saturated) begin
            sat_expected++;
            item.saturations++;
          end
          if (beam_sum > clipped) sum_high++;
          if (beam_sum < clipped) sum_low++;
          if (clipped == beam_sum && scaled > rf) rf_high++;
          if (clipped == beam_sum && scaled < rf) rf_low++;
          sat_seen[b] |= saturated;
        end
        if (b < beam_count) range_seen[b] |= part_delay_range[b];
        if (item.last) begin
          item.flags[b].rx_error = part_rx_error;
          item.flags[b].delay_range = range_seen[b];
          item.flags[b].sum_sat = sat_seen[b];
          item.flags[b].tx_fault = tx_flags[0];
          item.flags[b].tx_aborted = tx_flags[1];
          if (role == RoleRoot) begin
            item.flags[b].casc_error = casc_flag || miss_seen[b];
            item.flags[b].cascaded = 1'b1;
            item.flags[b] = item.flags[b] | given.flags[b];
          end
        end
      end
      if (role == RoleLeaf) begin
        leaf_expected.push_back(leaf_item);
      end else begin
        expected.push_back(item);
      end
      if (role == RoleRoot) begin
        leaf_item.sum = '0;
        leaf_item.flags = '0;
        key_expected.push_back(leaf_item);
        leaf_planned.push_back(given);
      end
      tick();
      part_valid = 1'b0;

      // Reset while this sample is in the pipeline, which drops it and ends the line
      if (i == reset_at) begin
        while (time_base.slot != 4'd8) tick();
        rst_n = 1'b0;
        while (expected.size() > 0) begin
          item = expected.pop_back();
          sat_expected -= item.saturations;
          dropped++;
        end
        repeat (3) tick();
        rst_n = 1'b1;
        break;
      end
    end
    repeat (20) tick();
    $display("  %0d samples checked, %0d errors so far", samples - done, errors);
  endtask

  // Compare the beam samples and count saturation pulses
  always @(negedge clk) begin
    if (rst_n) begin
      logic [NumBeams-1:0] valid;
      if (sat) sat_pulses++;
      for (int b = 0; b < NumBeams; b++) valid[b] = beam[b].valid;
      if (valid != '0) begin
        expect_t item;
        if (expected.size() == 0) begin
          check_fail($sformatf("cycle %0d: sample without a partial", cycle));
        end else begin
          item = expected.pop_front();
          samples++;
          if (valid != item.valid) begin
            check_fail($sformatf("sample %0d: beams valid %b, expected %b",
                                 samples, valid, item.valid));
          end
          for (int b = 0; b < NumBeams; b++) begin
            if (!item.valid[b]) continue;
            if (beam[b].data[RfWidth-1:0] != item.rf[b] || beam[b].first != item.first
                || beam[b].last != item.last) begin
              check_fail($sformatf("sample %0d beam %0d: rf %0d first %b last %b, expected %0d %b %b",
                                   samples, b, $signed(beam[b].data[RfWidth-1:0]), beam[b].first,
                                   beam[b].last, $signed(item.rf[b]), item.first, item.last));
            end
            if (item.last && beam[b].flags != item.flags[b]) begin
              check_fail($sformatf("sample %0d beam %0d: flags %b, expected %b",
                                   samples, b, beam[b].flags, item.flags[b]));
            end
            if (item.first && (beam[b].tag.firing != firing_number
                || beam[b].tag.frame != start_frame || beam[b].tag.line != line_index
                || beam[b].tag.beam != 2'(b) || beam[b].tag.bank != bank
                || beam[b].tag.rx_profile != rx_profile || beam[b].tag.format != FmtRf
                || beam[b].tag.decim != 2'd0 || beam[b].tag.count != DepthWidth'(line_count))) begin
              check_fail($sformatf("sample %0d beam %0d: tag mismatch", samples, b));
            end
          end
        end
      end
    end
  end

  // Answer the root's keys two cycles later, and compare the leaf's sums
  always @(posedge clk) begin
    if (!rst_n) begin
      casc_leaf <= '0;
      responses.delete();
    end else begin
      if (casc_key.valid) begin
        keys_seen++;
        if (role != RoleRoot || key_expected.size() == 0) begin
          check_fail($sformatf("cycle %0d: key without a root sample", cycle));
        end else begin
          szb_casc_sum_t want;
          want = key_expected.pop_front();
          if (casc_key.firing != want.firing || casc_key.bank != want.bank
              || casc_key.depth != want.depth || casc_key.first != want.first
              || casc_key.last != want.last || casc_key.beam_valid != want.beam_valid) begin
            check_fail($sformatf("key %0d: depth %0d valid %b, expected %0d %b", keys_seen,
                                 casc_key.depth, casc_key.beam_valid, want.depth,
                                 want.beam_valid));
          end
          responses.push_back('{due: edges + CascMatchLatency, leaf: leaf_planned.pop_front()});
        end
      end
      if (responses.size() > 0 && responses[0].due == edges + 1) begin
        casc_leaf <= responses.pop_front().leaf;
      end else if (role == RoleRoot) begin
        casc_leaf <= '0;
      end else begin
        // Noise that every other role must ignore
        casc_leaf <= szb_casc_leaf_t'({4{32'(noise_random(1 << 30))}});
      end
      if (casc_sum.valid) begin
        leaf_samples++;
        if (role != RoleLeaf || leaf_expected.size() == 0) begin
          check_fail($sformatf("cycle %0d: leaf sum without a leaf sample", cycle));
        end else begin
          szb_casc_sum_t want;
          want = leaf_expected.pop_front();
          if (casc_sum != want) begin
            check_fail($sformatf("leaf sample %0d: %h, expected %h", leaf_samples, casc_sum, want));
          end
        end
      end
    end
    edges++;
  end

  initial begin
    time_base = '0;
    firing = '0;
    load = '0;
    load_done = 1'b0;
    part_valid = 1'b0;
    part_line = '0;
    part_sum = '0;
    part_delay_range = '0;
    part_rx_error = 1'b0;
    tx_flags = '0;
    $display("sum test: %0d slices, %0d beams", NumSlices, NumBeams);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    setup(NumBeams, 0, 300, 0);
    play_line("rising gain", 0, 0, -1);
    setup(1, 5000, 200, 1);
    play_line("random gain", 5000, 4, -1);
    setup(NumBeams, 300, 120, 1);
    play_line("positive overload", 300, 1, -1);
    setup(NumBeams, 700, 120, 2);
    play_line("negative overload", 700, 2, -1);
    setup(NumBeams, 100, 50, 0);
    play_line("quiet after overload", 100, 0, -1);
    setup(NumBeams - 1 > 0 ? NumBeams - 1 : 1, 12000, 300, 2);
    play_line("alternating gain", 12000, 3, -1);
    setup(NumBeams, 16000, 384, 1);
    play_line("last breakpoint", 16000, 4, -1);
    setup(NumBeams, 10, 1, 1);
    play_line("one sample", 10, 3, -1);
    setup(NumBeams, 2000, 100, 1);
    play_line("reset in the line", 2000, 3, 40);
    setup(NumBeams, 2500, 50, 1);
    play_line("after reset", 2500, 3, -1);

    // Reset in a saturating line, then expect a clear flag on a quiet line
    setup(NumBeams, 300, 120, 1);
    play_line("reset in an overload", 300, 1, 60);
    setup(NumBeams, 900, 40, 0);
    play_line("quiet line after reset", 900, 0, -1);
    repeat (30) tick();

    // Leaf: exact sums to the link and no beam sample
    role = RoleLeaf;
    setup(NumBeams, 0, 200, 1);
    play_line("leaf sums", 0, 4, -1);
    setup(1, 3000, 60, 0);
    play_line("leaf one beam", 3000, 1, -1);
    setup(NumBeams, 500, 80, 2);
    play_line("leaf overload", 500, 2, -1);

    // Root: matched leaf sums added before the saturation, misses flagged
    role = RoleRoot;
    setup(NumBeams, 0, 200, 1);
    play_line("root sums", 0, 0, -1);
    setup(NumBeams, 4000, 150, 1);
    play_line("root random", 4000, 4, -1);
    setup(NumBeams - 1 > 0 ? NumBeams - 1 : 1, 700, 100, 2);
    play_line("root overload", 700, 1, -1);
    setup(NumBeams, 900, 40, 0);
    play_line("root quiet", 900, 0, -1);

    // Back to a single chip, unchanged
    role = RoleSingle;
    setup(NumBeams, 100, 60, 1);
    play_line("single again", 100, 3, -1);
    repeat (30) tick();
    $display("%0d leaf sums, %0d keys, %0d leaf beams matched, %0d missed", leaf_samples,
             keys_seen, leaf_matches, leaf_misses);
    if (leaf_expected.size() != 0 || key_expected.size() != 0 || leaf_samples == 0
        || keys_seen == 0 || leaf_matches == 0 || leaf_misses == 0) begin
      check_fail("a leaf sum or a root key was missing");
    end

    $display("%0d samples; saturation: sum high %0d, low %0d, rf high %0d, low %0d", samples,
             sum_high, sum_low, rf_high, rf_low);
    $display("%0d saturation pulses, %0d expected; %0d samples on the last breakpoint", sat_pulses,
             sat_expected, last_breakpoint);
    if (sat_pulses != sat_expected) begin
      check_fail("saturation pulse count");
    end
    $display("%0d samples dropped by the reset", dropped);
    if (expected.size() != 0 || dropped != 2) begin
      check_fail($sformatf("%0d samples missing", expected.size()));
    end
    if (sum_high == 0 || sum_low == 0 || rf_high == 0 || rf_low == 0 || last_breakpoint == 0) begin
      check_fail("a saturation or breakpoint case was not reached");
    end
    check_verdict(samples + leaf_samples);
  end

endmodule
