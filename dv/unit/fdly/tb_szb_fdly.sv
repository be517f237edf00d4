// Fine delay unit test

module tb_szb_fdly;

  import szb_pkg::*;

`ifdef CFG_REDUCED
  localparam szb_cfg_t Cfg = SzbCfgReduced;
`else
  localparam szb_cfg_t Cfg = SzbCfgFull;
`endif
  localparam int NumChannels = Cfg.NumChannels;
  localparam int NumBeams = Cfg.NumBeams;
  localparam int NumSlices = NumChannels / 8;
  localparam int NumFrames = 3000;
  localparam int TimeoutCycles = 10 * NumFrames + 1000;
  localparam int ResetFrame = 1500;
  localparam int SweepFrames = 128;
  localparam int Phases = 64;
  // Window to slice partial, from the specification of the slice datapath
  localparam int FdlyLatency = 18;
  localparam int Taps = WindowTaps;
  localparam int Styles = 9;
  localparam int StyleZeroWeight = 8;

  typedef struct {
    szb_line_t line;
    logic [NumBeams-1:0] range;
    logic rx_error;
    int sent;
    bit zero;
    longint part[NumSlices][NumBeams];
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  szb_time_t time_base;
  logic win_valid;
  szb_line_t win_line;
  szb_win_t [NumChannels-1:0][NumBeams-1:0] win;
  logic [NumBeams-1:0] win_delay_range;
  logic win_rx_error;
  logic part_valid;
  szb_line_t part_line;
  logic signed [NumSlices-1:0][NumBeams-1:0][PartialWidth-1:0] part_sum;
  logic [NumBeams-1:0] part_delay_range;
  logic part_rx_error;

  szb_fdly #(
      .Cfg(Cfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .time_i            (time_base),
      .win_valid_i       (win_valid),
      .win_line_i        (win_line),
      .win_i             (win),
      .win_delay_range_i (win_delay_range),
      .win_rx_error_i    (win_rx_error),
      .part_valid_o      (part_valid),
      .part_line_o       (part_line),
      .part_sum_o        (part_sum),
      .part_delay_range_o(part_delay_range),
      .part_rx_error_o   (part_rx_error)
  );

  always #1 clk = ~clk;

  // Count rising edges for the latency
  always @(posedge clk) edges++;

  expect_t expected[$];
  localparam string UnitName = "fdly";
  localparam int UnitErrorsShown = 20;
  `include "szb_unit_check.svh"
  int windows = 0;
  int partials = 0;
  int dropped = 0;
  int seed = 7;
  int cycle = 0;
  int edges = 0;
  int latency = -1;
  longint largest = 0;
  longint acc_low = 0;
  longint acc_high = 0;
  int interp_low = 0;
  int interp_high = 0;
  int zero_frames = 0;
  int phase_hits[Phases];
  int style_frames[Styles];
  logic [CoefWidth-1:0] coef_table[Phases*Taps];

  // Coefficients of one row and tap, from the expanded specification table
  function automatic longint coef_value(int phase, int tap);
    logic signed [CoefWidth-1:0] coef;
    coef = coef_table[phase*Taps+tap];
    return longint'(coef);
  endfunction

  function automatic int next_random(int range);
    seed = seed * 1103515245 + 12345;
    return int'((unsigned'(seed) >> 8) % unsigned'(range));
  endfunction

  // Reference arithmetic of one tap
  function automatic longint contribution(szb_win_t tap);
    longint acc;
    longint y;
    longint v;
    acc = 0;
    for (int j = 0; j < Taps; j++) begin
      logic signed [SampleWidth-1:0] sample;
      sample = tap.samples[j];
      acc += coef_value(int'(tap.phase), j) * longint'(sample);
    end
    y = (acc + (1 << 13)) >>> 14;
    if (acc < acc_low) acc_low = acc;
    if (acc > acc_high) acc_high = acc;
    if (y < interp_low) interp_low = int'(y);
    if (y > interp_high) interp_high = int'(y);
    if (y < -32768 || y > 32767) begin
      check_fail($sformatf("interpolated sample %0d outside 16 bits at phase %0d", y, tap.phase));
    end
    if (tap.weight != '0) phase_hits[tap.phase]++;
    v = y * longint'(tap.weight);
    return (v + (1 << 15)) >>> 16;
  endfunction

  // Draw a sample, often at full scale
  function automatic logic [SampleWidth-1:0] draw_sample(int style);
    unique case (style)
      0: return SampleWidth'(next_random(1 << SampleWidth));
      1: return (next_random(2) == 0) ? 14'h1fff : 14'h2000;
      default: return SampleWidth'(next_random(64) - 32);
    endcase
  endfunction

  // Choose the frame's stimulus, sweeping the phases first
  function automatic int frame_style(int frame);
    if (frame < SweepFrames) return frame % 8;
    return next_random(Styles);
  endfunction

  task automatic new_windows(int frame);
    expect_t item;
    int style;
    style = frame_style(frame);
    style_frames[style]++;
    win_line = '0;
    win_line.valid = 1'b1;
    win_line.first = (next_random(8) == 0);
    win_line.last = (next_random(8) == 0);
    win_line.depth = DepthWidth'(frame);
    win_line.newest = FrameWidth'(frame * 3 + 1);
    win_delay_range = NumBeams'(next_random(1 << NumBeams));
    win_rx_error = next_random(2) == 1;
    for (int e = 0; e < NumChannels; e++) begin
      for (int b = 0; b < NumBeams; b++) begin
        // Sweep every phase over every interpolator, then draw at random
        if (frame < SweepFrames) begin
          win[e][b].phase = PhaseWidth'(e + 3 * b + frame);
        end else begin
          win[e][b].phase = PhaseWidth'(next_random(Phases));
        end

        unique case (next_random(
            4
        ))
          0: win[e][b].weight = 16'hffff;
          1: win[e][b].weight = '0;
          default: win[e][b].weight = WeightWidth'(next_random(65536));
        endcase

        unique case (style)
          // Largest tap sum of either sign, full weight
          4, 5: begin
            win[e][b].weight = 16'hffff;
            for (int j = 0; j < Taps; j++) begin
              logic coef_negative;
              coef_negative = coef_value(int'(win[e][b].phase), j) < 0;
              win[e][b].samples[j] = (coef_negative == (style == 4)) ? 14'h2000 : 14'h1fff;
            end
          end

          // Alternating full-scale signs
          6: begin
            logic polarity;
            polarity = next_random(2) == 1;
            for (int j = 0; j < Taps; j++) begin
              win[e][b].samples[j] = ((j % 2 == 1) == polarity) ? 14'h2000 : 14'h1fff;
            end
          end

          // One full-scale tap, which isolates one coefficient
          7: begin
            int tap;
            tap = next_random(Taps);
            win[e][b].weight = 16'hffff;
            win[e][b].samples = '0;
            win[e][b].samples[tap] = draw_sample(1);
          end

          // Zero weight everywhere
          StyleZeroWeight: begin
            win[e][b].weight = '0;
            for (int j = 0; j < Taps; j++) begin
              win[e][b].samples[j] = draw_sample(0);
            end
          end

          default: begin
            for (int j = 0; j < Taps; j++) begin
              win[e][b].samples[j] = draw_sample((style == 3) ? next_random(3) : style);
            end
          end
        endcase
      end
    end
    item.line = win_line;
    item.range = win_delay_range;
    item.rx_error = win_rx_error;
    item.sent = edges;
    item.zero = style == StyleZeroWeight;
    for (int s = 0; s < NumSlices; s++) begin
      for (int b = 0; b < NumBeams; b++) begin
        item.part[s][b] = 0;
        for (int j = 0; j < 8; j++) begin
          item.part[s][b] += contribution(win[8*s+j][b]);
        end
        if (item.part[s][b] > largest) largest = item.part[s][b];
        if (-item.part[s][b] > largest) largest = -item.part[s][b];
      end
    end
    expected.push_back(item);
  endtask

  // Compare each partial against the model
  always @(negedge clk) begin
    if (rst_n && part_valid) begin
      expect_t item;
      if (expected.size() == 0) begin
        check_fail($sformatf("cycle %0d: partial without a window", cycle));
      end else begin
        item = expected.pop_front();
        partials++;
        if (item.zero) zero_frames++;
        if (latency < 0) latency = edges - item.sent;
        if (edges - item.sent != FdlyLatency) begin
          check_fail($sformatf("cycle %0d: latency %0d, specified %0d",
                               cycle, edges - item.sent, FdlyLatency));
        end
        if (part_line != item.line || part_delay_range != item.range
            || part_rx_error != item.rx_error) begin
          check_fail($sformatf("cycle %0d: line record or flags mismatch", cycle));
        end
        for (int s = 0; s < NumSlices; s++) begin
          for (int b = 0; b < NumBeams; b++) begin
            logic signed [PartialWidth-1:0] got;
            longint got_value;
            got = part_sum[s][b];
            got_value = got;
            if (item.zero && got_value != 0) begin
              check_fail($sformatf("partial %0d slice %0d beam %0d: %0d with every weight zero",
                                   partials, s, b, got_value));
            end
            if (got_value != item.part[s][b]) begin
              check_fail($sformatf("partial %0d slice %0d beam %0d: got %0d expected %0d",
                                   partials, s, b, got_value, item.part[s][b]));
            end
          end
        end
      end
      if (partials % 500 == 0) $display("  %0d partials checked", partials);
    end
  end

  initial begin
    time_base = '0;
    win_valid = 1'b0;
    win_line = '0;
    win = '0;
    win_delay_range = '0;
    win_rx_error = 1'b0;
    $display("fdly test: %0d slices, %0d beams, %0d frames", NumSlices, NumBeams, NumFrames);

    // Load the expanded coefficient table
    begin
      string path;
      int file;
      if (!$value$plusargs("coef_file=%s", path)) begin
        check_abort("no +coef_file given");
      end
      file = $fopen(path, "r");
      if (file == 0) begin
        check_abort($sformatf("cannot read %s", path));
      end
      $fclose(file);
      coef_table = '{default: 'x};
      $readmemh(path, coef_table);
      for (int i = 0; i < Phases * Taps; i++) begin
        if ($isunknown(coef_table[i])) begin
          check_abort($sformatf("%s ends before entry %0d", path, i));
        end
      end
      $display("loaded %0d phases of %0d taps from %s", Phases, Taps, path);
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Windows in most frames, with gaps and runs
    for (int frame = 0; frame < NumFrames; frame++) begin
      bit send;
      send = (frame < NumFrames - 3) && (next_random(5) != 0);
      for (int slot = 0; slot < 10; slot++) begin
        @(negedge clk);
        time_base.slot = SlotWidth'(slot);
        time_base.frame = FrameWidth'(frame);
        win_valid = send && (slot == 0);
        if (send && slot == 0) begin
          new_windows(frame);
          windows++;
        end

        // Reset twice while partials are in flight, which drops them
        if ((frame == ResetFrame || frame == ResetFrame + 1) && slot == 3) begin
          rst_n = 1'b0;
          dropped += expected.size();
          expected.delete();
        end
        if ((frame == ResetFrame || frame == ResetFrame + 1) && slot == 6) rst_n = 1'b1;
        cycle++;
        if (cycle > TimeoutCycles) begin
          check_abort($sformatf("watchdog after %0d cycles", cycle));
        end
      end
    end
    repeat (30) @(negedge clk);

    $display("%0d windows, %0d partials, latency %0d cycles, largest partial %0d", windows,
             partials, latency, largest);
    $display("%0d partials dropped by the resets in frames %0d and %0d", dropped, ResetFrame,
             ResetFrame + 1);
    $display("tap sum %0d to %0d, interpolated sample %0d to %0d", acc_low, acc_high, interp_low,
             interp_high);
    $display("%0d partials with every weight zero", zero_frames);
    if (partials + dropped != windows || expected.size() != 0 || dropped == 0) begin
      check_fail($sformatf("%0d partials for %0d windows", partials, windows));
    end

    // Check that every phase and stimulus was exercised
    begin
      int fewest;
      fewest = phase_hits[0];
      for (int p = 1; p < Phases; p++) begin
        if (phase_hits[p] < fewest) fewest = phase_hits[p];
      end
      $display("every phase checked at least %0d times with a nonzero weight", fewest);
    end
    for (int p = 0; p < Phases; p++) begin
      if (phase_hits[p] < 100) begin
        check_fail($sformatf("phase %0d checked only %0d times with a nonzero weight",
                             p, phase_hits[p]));
      end
    end
    for (int style = 0; style < Styles; style++) begin
      if (style_frames[style] == 0) begin
        check_fail($sformatf("stimulus style %0d never sent", style));
      end
    end
    if (zero_frames == 0) begin
      check_fail("no partial with every weight zero was checked");
    end
    check_verdict(partials);
  end

endmodule
