// Transmit beamformer unit test

module tb_szb_txbf;

  import szb_pkg::*;

`ifdef CFG_REDUCED
  localparam szb_cfg_t Cfg = SzbCfgReduced;
`else
  localparam szb_cfg_t Cfg = SzbCfgFull;
`endif
  localparam int NumChannels = Cfg.NumChannels;
  localparam int WatchdogCycles = 3000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  szb_time_t time_base;
  szb_firing_t firing;
  szb_load_t load;
  logic [NumChannels-1:0][1:0] code;
  logic [1:0] hv;

  szb_txbf #(
      .Cfg(Cfg)
  ) dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .time_i  (time_base),
      .firing_i(firing),
      .load_i  (load),
      .code_o  (code),
      .hv_o    (hv)
  );

  always #5 clk = ~clk;

  // Time base as the sequencer drives it
  int unsigned cycle;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end
  assign time_base.slot  = SlotWidth'(cycle % SlotsPerFrame);
  assign time_base.frame = FrameWidth'(cycle / SlotsPerFrame);

  // Profile under test
  int map[NumChannels];
  int delay[NumChannels];
  bit enable[NumChannels];
  int duration[TxSegments];
  int level[TxSegments];
  int hv_level;

  // Expected requests, written from the specification
  int chan_delay[NumChannels];
  bit chan_active[NumChannels];
  int wave_code[$];
  int unsigned start_cycle;
  int unsigned hv_first;
  int unsigned hv_last;
  int unsigned cut_cycle;
  int expected_level;
  bit have_firing = 0;

  localparam string UnitName = "txbf";
  localparam int UnitErrorsShown = 10;
  `include "szb_unit_check.svh"
  int checked = 0;
  int pulse_cycles = 0;
  int hv_cycles = 0;
  int hv_cut_cycles = 0;
  int firings = 0;
  int seed = 3;
  int watchdog_cycles = 0;

  // Profile word in load order
  function automatic logic [31:0] image_word(int addr);
    logic [31:0] word = '0;
    if (addr >= ImgMapBase && addr < ImgMapBase + 32) begin
      for (int i = 0; i < 4; i++) begin
        int e = 4 * (addr - ImgMapBase) + i;
        word[8*i+:8] = (e < NumChannels) ? 8'(map[e]) : 8'($urandom);
      end
    end else if (addr >= LoadTxBase + TxWordDelay && addr < LoadTxBase + TxWordEnable) begin
      int e = 2 * (addr - LoadTxBase - TxWordDelay);
      word[13:0]  = (e < NumChannels) ? 14'(delay[e]) : 14'($urandom);
      word[29:16] = (e + 1 < NumChannels) ? 14'(delay[e+1]) : 14'($urandom);
    end else if (addr >= LoadTxBase + TxWordEnable && addr < LoadTxBase + TxWordWave) begin
      for (int i = 0; i < 32; i++) begin
        int e = 32 * (addr - LoadTxBase - TxWordEnable) + i;
        word[i] = (e < NumChannels) ? enable[e] : 1'($urandom);
      end
    end else if (addr >= LoadTxBase + TxWordWave && addr < LoadTxBase + TxWordControl) begin
      int s = 2 * (addr - LoadTxBase - TxWordWave);
      word = {2'(level[s+1]), 14'(duration[s+1]), 2'(level[s]), 14'(duration[s])};
    end else if (addr == LoadTxBase + TxWordControl) begin
      word = 32'(hv_level) | ($urandom & 32'hFFFF_FFFC);
    end else begin
      word = $urandom;
    end
    return word;
  endfunction

  // Expand the waveform and the channel schedule of firing at frame t_k
  task automatic build_expectation(int unsigned t_k);
    int longest = 0;
    int played;
    wave_code.delete();
    for (int s = 0; s < TxSegments; s++) begin
      if (duration[s] == 0) break;
      played = (duration[s] < TxSegmentMin) ? TxSegmentMin : duration[s];
      repeat (played) wave_code.push_back(level[s]);
    end
    for (int c = 0; c < NumChannels; c++) chan_active[c] = 0;
    for (int e = 0; e < NumChannels; e++) begin
      chan_delay[map[e]]  = delay[e];
      chan_active[map[e]] = enable[e] && wave_code.size() > 0;
    end
    for (int c = 0; c < NumChannels; c++) begin
      if (chan_active[c] && chan_delay[c] + wave_code.size() > longest) begin
        longest = chan_delay[c] + wave_code.size();
      end
    end
    start_cycle = 10 * t_k + TxLatency;
    hv_first = 10 * t_k + 3;
    hv_last = 10 * t_k + TxLatency + longest;
    cut_cycle = '1;
    expected_level = hv_level;
  endtask

  function automatic int expected_code(int c, int unsigned u);
    int j;
    if (!have_firing || u >= cut_cycle || !chan_active[c]) return 0;
    if (u < start_cycle + chan_delay[c]) return 0;
    j = u - start_cycle - chan_delay[c];
    if (j >= wave_code.size()) return 0;
    return wave_code[j];
  endfunction

  // The HV request of a cut transmit ends a cycle after the channel requests
  function automatic int expected_hv(int unsigned u);
    if (!have_firing || u > cut_cycle || u < hv_first || u > hv_last) return 0;
    return expected_level;
  endfunction

  // Compare the requests for the next cycle every cycle
  always @(negedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NumChannels; c++) begin
        if (int'(code[c]) != expected_code(c, cycle + 1)) begin
          check_fail($sformatf("channel %0d request for cycle %0d is %b, expected %0d",
                               c, cycle + 1, code[c], expected_code(c, cycle + 1)));
        end
        if (code[c] == PulsePos || code[c] == PulseNeg) pulse_cycles++;
      end
      if (int'(hv) != expected_hv(cycle + 1)) begin
        check_fail($sformatf("HV request for cycle %0d is %0d, expected %0d",
                             cycle + 1, hv, expected_hv(cycle + 1)));
      end
      if (expected_hv(cycle + 1) != 0) hv_cycles++;
      if (expected_hv(cycle + 1) != 0 && cycle + 1 >= cut_cycle) hv_cut_cycles++;
      checked++;
    end
  end

  task automatic draw_profile(int max_delay, int max_duration, int segments, int enable_percent);
    for (int e = 0; e < NumChannels; e++) map[e] = e;
    map.shuffle();
    for (int e = 0; e < NumChannels; e++) begin
      delay[e]  = $urandom_range(max_delay);
      enable[e] = ($urandom_range(99) < enable_percent);
    end
    for (int s = 0; s < TxSegments; s++) begin
      duration[s] = $urandom_range(max_duration, 1);
      level[s] = ($urandom_range(19) == 0) ? 3 : $urandom_range(2);
    end
    if (segments < TxSegments) duration[segments] = 0;
    hv_level = $urandom_range(3);
  endtask

  // Announce a firing, stream its load and let it play
  task automatic fire(bit cut_early);
    int unsigned t_k;
    @(negedge clk);
    t_k = (cycle + 1) / SlotsPerFrame + SetupFrames;
    firing = '0;
    firing.valid = 1'b1;
    firing.start_frame = FrameWidth'(t_k);
    if (have_firing && cut_cycle == '1) cut_cycle = cycle + 2;
    @(negedge clk);
    firing.valid = 1'b0;
    repeat ($urandom_range(6)) @(negedge clk);
    for (int addr = ImgMapBase; addr < LoadTxBase + TxProfileWords; addr++) begin
      load.valid = 1'b1;
      load.addr  = LoadAddrWidth'(addr);
      load.data  = image_word(addr);
      @(negedge clk);
      if ($urandom_range(7) == 0) begin
        load.valid = 1'b0;
        @(negedge clk);
      end
    end
    load.valid = 1'b0;
    build_expectation(t_k);
    have_firing = 1;
    firings++;
    if (cut_early) begin
      while (cycle < start_cycle + wave_code.size() / 2) @(negedge clk);
    end else begin
      while (cycle < hv_last + 20 || cycle < start_cycle + 20) @(negedge clk);
    end
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
    end
    void'($urandom(seed));
    firing = '0;
    load   = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    $display("txbf: short waveforms, random delays and maps, %0d channels", NumChannels);
    for (int i = 0; i < 6; i++) begin
      draw_profile(200, 24, $urandom_range(TxSegments), 70);
      fire(0);
    end

    $display("txbf: all 64 segments, every duration at the minimum");
    draw_profile(40, 8, TxSegments, 100);
    for (int s = 0; s < TxSegments; s++) duration[s] = TxSegmentMin;
    fire(0);

    $display("txbf: short segments stretched to the minimum");
    draw_profile(30, 7, 20, 100);
    fire(0);

    $display("txbf: no enabled channel, then an empty waveform");
    draw_profile(100, 20, 10, 0);
    fire(0);
    draw_profile(100, 20, 0, 100);
    fire(0);

    $display("txbf: largest delay");
    draw_profile(50, 12, 6, 100);
    delay[0]  = 16383;
    enable[0] = 1'b1;
    fire(0);

    $display("txbf: next firing announced in mid-burst");
    draw_profile(20, 40, 40, 100);
    hv_level = $urandom_range(3, 1);
    fire(1);
    draw_profile(20, 12, 5, 100);
    fire(0);

    $display("txbf: reset in mid-burst, then a firing right after it");
    draw_profile(20, 30, 30, 100);
    fire(1);
    rst_n = 1'b0;
    have_firing = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    draw_profile(60, 16, 8, 100);
    fire(0);

    repeat (50) @(negedge clk);
    $display("txbf: %0d firings, %0d cycles checked, %0d channel pulse cycles", firings, checked,
             pulse_cycles);
    $display("txbf: %0d HV request cycles, %0d of them after a cut of the channel requests",
             hv_cycles, hv_cut_cycles);
    if (pulse_cycles == 0) begin
      check_fail("no pulse was played");
    end
    if (hv_cut_cycles == 0) begin
      check_fail("no HV request was checked after a cut");
    end
    check_verdict(checked);
  end

  // Stop a run that hangs
  always @(posedge clk) begin
    watchdog_cycles++;
    if (watchdog_cycles > WatchdogCycles) begin
      check_abort("cycle watchdog expired");
    end
  end

endmodule
