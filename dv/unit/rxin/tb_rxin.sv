// Receiver unit testbench

module tb_rxin #(
    parameter bit Reduced = 1'b0
);

  import szb_pkg::*;

  localparam szb_cfg_t Cfg = Reduced ? SzbCfgReduced : SzbCfgFull;
  localparam int NumLanes = Cfg.NumLanes;
  localparam int NumChannels = Cfg.NumChannels;
  localparam int MaxFrames = 8000;
  localparam int MaxCycles = 800000;
  localparam int FullScaleBase = 1000000;
  localparam int CounterLimitFrames = 65700;
  localparam int MaxConfigs = 40;
  localparam int MaxEpochs = 8;
  localparam int MaxFaults = 16;
  localparam int FaultWindow = 144;
  localparam int StopWindow = 8;
  localparam int FirstStart = 200;
  localparam int FiringPeriod = 230;
  localparam int StopFrames = 100;
  localparam int NeverStop = 32'h7fff_ffff;
  localparam int RestartFrames = 512;
  localparam int RestartPhase = 20;

  localparam logic [11:0] AddrCtrl = 12'h800;
  localparam logic [11:0] AddrStatus = 12'h804;
  localparam logic [11:0] AddrLockIndex = 12'h808;
  localparam logic [11:0] AddrLaneErrorCount = 12'h80C;
  localparam logic [11:0] AddrSatClear = 12'h810;
  localparam logic [11:0] AddrDc = 12'hA00;
  localparam logic [11:0] AddrSat = 12'hC00;

  localparam string BuildName = Reduced ? "reduced" : "full";

  // Generate clock, reset and time base
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int cycle = 0;
  szb_time_t time_base;
  logic restart_load = 1'b0;
  logic restart;

  always #5 clk = ~clk;

  // Take the reset edge after time zero so that the asynchronous reset acts
  initial #1 rst_n = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_base <= '0;
    end else if (restart_load) begin
      time_base <= '0;
    end else if (time_base.slot == SlotWidth'(SlotsPerFrame - 1)) begin
      time_base.slot  <= '0;
      time_base.frame <= time_base.frame + 1;
    end else begin
      time_base.slot <= time_base.slot + 1'b1;
    end
  end

  // Pulse the restart in the first cycle of frame 0, as the sequencer does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart <= 1'b0;
    end else begin
      restart <= restart_load;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $display("[tb_rxin] watchdog expired at cycle %0d", cycle);
      check_abort("watchdog");
    end
  end

  // Instantiate the receiver
  szb_axis_req_t [NumLanes-1:0] lane_req;
  szb_axis_rsp_t [NumLanes-1:0] lane_rsp;
  szb_firing_t firing;
  szb_load_t load;
  logic load_done;
  logic elem_valid;
  logic signed [NumChannels-1:0][SampleWidth-1:0] elem_sample;
  logic [FrameWidth-1:0] elem_index;
  logic elem_error;
  logic locked;
  logic lane_error;
  szb_reg_req_t reg_req;
  szb_reg_rsp_t reg_rsp;

  szb_rxin #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .time_i       (time_base),
      .restart_i    (restart),
      .lane_req_i   (lane_req),
      .lane_rsp_o   (lane_rsp),
      .firing_i     (firing),
      .load_i       (load),
      .load_done_i  (load_done),
      .elem_valid_o (elem_valid),
      .elem_sample_o(elem_sample),
      .elem_index_o (elem_index),
      .elem_error_o (elem_error),
      .locked_o     (locked),
      .lane_error_o (lane_error),
      .reg_req_i    (reg_req),
      .reg_rsp_o    (reg_rsp)
  );

  localparam string UnitName = "rxin";
  localparam int UnitErrorsShown = 30;
  `include "szb_unit_check.svh"
  int vectors_checked = 0;

  // Hash stimulus values

  function automatic int unsigned mix(int unsigned v);
    v = v ^ (v >> 16);
    v = v * 32'h7feb352d;
    v = v ^ (v >> 15);
    v = v * 32'h846ca68b;
    v = v ^ (v >> 16);
    return v;
  endfunction

  function automatic int channel_offset(int channel);
    return int'(mix(32'h51ed_0000 + channel) % 4001) - 2000;
  endfunction

  // Draw AFE sample a of channel c
  function automatic int sample_value(int channel, int a);
    int unsigned h;
    h = mix(mix(a) ^ (channel * 32'h9E37_79B1));
    if (a >= FullScaleBase && channel == 0) return 8191;
    if (a >= FullScaleBase && channel == NumChannels - 1) return -8192;
    if (h % 40 == 0) return 8191;
    if (h % 40 == 1) return -8192;
    return channel_offset(channel) + int'((h >> 8) % 6001) - 3000;
  endfunction

  function automatic int sat14(longint v);
    if (v > 8191) return 8191;
    if (v < -8192) return -8192;
    return int'(v);
  endfunction

  function automatic int sext14(logic [SampleWidth-1:0] v);
    return int'(signed'(v));
  endfunction

  // Keep lane driver state
  int drv_next_a[NumLanes];
  int drv_word[NumLanes];
  int drv_gap_at[NumLanes];
  bit drv_gap_done[NumLanes];
  int drv_skew[NumLanes];
  bit drv_runahead[NumLanes];
  int drv_drop_a[NumLanes];
  int drv_drop_len[NumLanes];
  int drv_stray_a[NumLanes];
  int drv_last_a[NumLanes];
  int drv_user_a[NumLanes];
  int drv_over_a[NumLanes];
  int drv_a_base = 0;
  int drv_base_cycle = 0;
  int drv_stop_a = 0;
  bit drv_enable = 1'b0;
  int drv_a_lock = 0;
  int drv_second_done[NumLanes];
  int lock_rises = 0;
  logic locked_last = 1'b0;

  // Record faults by AFE sample
  int fault_count = 0;
  int fault_lane[MaxFaults];
  int fault_a[MaxFaults];
  string fault_kind[MaxFaults];
  int fault_zeroed[MaxFaults];
  int fault_last[MaxFaults];
  bit fault_exact[MaxFaults];
  int fault_events[MaxFaults];

  function automatic int group_delay(int lane, int a);
    return int'(mix(a * 131 + lane * 7 + 32'h1234) % 3);
  endfunction

  function automatic int group_gap(int lane, int a);
    int unsigned h;
    h = mix(a * 977 + lane * 13 + 32'h8765);
    if (group_delay(lane, a) < 2 && h[0]) return 1 + int'((h >> 4) % 7);
    return -1;
  endfunction

  task automatic record_fault(int lane, int a, string kind);
    fault_lane[fault_count] = lane;
    fault_a[fault_count] = a;
    fault_kind[fault_count] = kind;
    fault_zeroed[fault_count] = 0;
    fault_last[fault_count] = a + FaultWindow;
    fault_exact[fault_count] = 1'b0;
    fault_events[fault_count] = 1;
    fault_count++;
    $display("[tb_rxin] cycle %0d: %s on lane %0d at AFE sample %0d", cycle, kind, lane, a);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_req <= '0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        drv_word[lane] = -1;
      end
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        szb_axis_req_t word;
        int a;
        word = '0;

        // Leave run-ahead at the first lost word
        if (lane_req[lane].tvalid && !lane_rsp[lane].tready) begin
          if (drv_runahead[lane]) begin
            drv_runahead[lane] = 1'b0;
            record_fault(lane, drv_next_a[lane], "overflow");
          end else begin
            check_fail($sformatf("lane %0d lost a word outside the overflow case", lane));
          end
        end

        // Start the next group on its schedule
        if (drv_word[lane] < 0 && drv_enable && drv_next_a[lane] < drv_stop_a) begin
          a = drv_next_a[lane];
          if (a == drv_drop_a[lane]) begin
            // A single unmarked group is replaced by a filler, so exactly its
            // sample is zero. Two in a row, or a marked one, resynchronize.
            drv_drop_a[lane] = -1;
            drv_next_a[lane] = a + drv_drop_len[lane];
            if (drv_drop_len[lane] > 1) begin
              record_fault(lane, a, $sformatf("%0d dropped groups", drv_drop_len[lane]));
              fault_events[fault_count-1] = 2;
            end else if (a % 64 == 0) begin
              record_fault(lane, a, "dropped marked group");
            end else begin
              record_fault(lane, a, $sformatf("dropped group at marker phase %0d", a % 64));
              fault_exact[fault_count-1] = 1'b1;
            end
            drv_drop_len[lane] = 1;
          end else begin
            if (a == drv_over_a[lane]) begin
              drv_over_a[lane]   = -1;
              drv_runahead[lane] = 1'b1;
              $display("[tb_rxin] cycle %0d: lane %0d runs ahead from AFE sample %0d", cycle, lane,
                       a);
            end
            if (drv_runahead[lane] || cycle >= drv_base_cycle + 10 * (a - drv_a_base) +
                drv_skew[lane] + group_delay(
                    lane, a
                )) begin
              drv_word[lane] = 0;
              drv_gap_at[lane] = group_gap(lane, a);
              drv_gap_done[lane] = 1'b0;
            end
          end
        end

        // Send one word, or a jitter gap
        if (drv_word[lane] >= 0) begin
          a = drv_next_a[lane];
          if (drv_word[lane] == drv_gap_at[lane] && !drv_gap_done[lane]) begin
            drv_gap_done[lane] = 1'b1;
          end else begin
            int channel;
            channel = lane * ChannelsPerLane + drv_word[lane];
            word.tvalid = 1'b1;
            word.tdata = {2'(mix(a + channel * 3)), SampleWidth'(sample_value(channel, a))};
            word.tuser = (drv_word[lane] == 0) && (a % 64 == 0);
            word.tlast = (drv_word[lane] == ChannelsPerLane - 1);
            if (a == drv_last_a[lane] && drv_word[lane] == 3) begin
              word.tlast = 1'b1;
              drv_last_a[lane] = -1;
              record_fault(lane, a, "misplaced tlast");
            end
            if (a == drv_user_a[lane] && drv_word[lane] == 4) begin
              word.tuser = 1'b1;
              drv_user_a[lane] = -1;
              record_fault(lane, a, "misplaced tuser");
            end

            // Mark an unmarked group while the lane hunts. The lane must not
            // rejoin on it, so it stays zero until its marker spacing checks.
            // The stray counts as a misplaced tuser, and the next true marker
            // arrives one group early against it.
            if (a == drv_stray_a[lane] && drv_word[lane] == 0) begin
              word.tuser = 1'b1;
              drv_stray_a[lane] = -1;
              record_fault(lane, a, "stray tuser while resynchronizing");
              fault_events[fault_count-1] = 2;
              fault_last[fault_count-1]   = (a / 64 + 2) * 64 + 16;
            end
            if (a == drv_a_lock + 1 && drv_word[lane] == ChannelsPerLane - 1) begin
              drv_second_done[lane] = cycle;
            end
            drv_word[lane]++;
            if (drv_word[lane] == ChannelsPerLane) begin
              drv_word[lane]   = -1;
              drv_next_a[lane] = a + 1;
            end
          end
        end
        lane_req[lane] <= word;
      end
    end
  end

  task automatic start_lanes(int a_base, int start_delay);
    drv_a_base = a_base;
    drv_a_lock = ((a_base + 63) / 64) * 64;
    drv_base_cycle = cycle + start_delay;
    drv_stop_a = NeverStop;
    for (int lane = 0; lane < NumLanes; lane++) begin
      drv_next_a[lane] = a_base;
      drv_second_done[lane] = -1;
      drv_skew[lane] = int'(mix(a_base + lane * 5) % 21);
      drv_runahead[lane] = 1'b0;
      drv_drop_a[lane] = -1;
      drv_drop_len[lane] = 1;
      drv_stray_a[lane] = -1;
      drv_last_a[lane] = -1;
      drv_user_a[lane] = -1;
      drv_over_a[lane] = -1;
    end
    drv_enable = 1'b1;
    $display("[tb_rxin] cycle %0d: lanes start at AFE sample %0d (marker phase %0d)", cycle,
             a_base, a_base % 64);
  endtask

  // Build firing configurations
  int cfg_count = 0;
  int cfg_start[MaxConfigs];
  int cfg_map[MaxConfigs][NumChannels];
  bit cfg_mask[MaxConfigs][NumChannels];

  task automatic make_config(int k);
    int unsigned seed;
    seed = mix(32'hC0FF_EE00 + k);
    for (int elem = 0; elem < NumChannels; elem++) begin
      cfg_map[k][elem] = elem;
    end
    for (int elem = NumChannels - 1; elem > 0; elem--) begin
      int other;
      int keep;
      seed = mix(seed + elem);
      other = int'(seed % (elem + 1));
      keep = cfg_map[k][elem];
      cfg_map[k][elem] = cfg_map[k][other];
      cfg_map[k][other] = keep;
    end
    for (int channel = 0; channel < NumChannels; channel++) begin
      seed = mix(seed + channel);
      if (k % 3 == 0) cfg_mask[k][channel] = 1'b1;
      else if (k % 3 == 1) cfg_mask[k][channel] = (seed % 8 != 0);
      else cfg_mask[k][channel] = (seed % 2 != 0);
    end
  endtask

  function automatic logic [31:0] image_word(int k, int addr);
    logic [31:0] word;
    word = mix(addr * 17 + k);
    if (addr >= ImgMapBase && addr < ImgMapBase + 32) begin
      for (int b = 0; b < 4; b++) begin
        int elem;
        elem = (addr - ImgMapBase) * 4 + b;
        if (elem < NumChannels) word[8*b+:8] = 8'(cfg_map[k][elem]);
      end
    end else if (addr >= ImgMaskBase && addr < ImgMaskBase + 4) begin
      for (int b = 0; b < 32; b++) begin
        int channel;
        channel = (addr - ImgMaskBase) * 32 + b;
        if (channel < NumChannels) word[b] = cfg_mask[k][channel];
      end
    end
    return word;
  endfunction

  initial begin
    firing = '0;
    load = '0;
    load_done = 1'b0;
    wait (rst_n);
    for (int k = 0; k < MaxConfigs; k++) begin
      int start;
      start = FirstStart + FiringPeriod * k + int'(mix(k) % 20);
      make_config(k);
      cfg_start[k] = start;
      cfg_count = k + 1;
      while (!(time_base.frame == FrameWidth'(start - SetupFrames - 1) &&
               time_base.slot == SlotWidth'(SlotsPerFrame - 1))) begin
        @(posedge clk);
      end
      firing <= '{valid: 1'b1, start_frame: FrameWidth'(start), firing: k, cpos: PosSingle, default: '0};
      @(posedge clk);
      firing.valid <= 1'b0;
      for (int addr = ImgMapBase; addr < LoadRxBase + RxProfileWords; addr++) begin
        while (mix(
            cycle
        ) % 8 == 0) begin
          load <= '0;
          @(posedge clk);
        end
        load <= '{valid: 1'b1, addr: LoadAddrWidth'(addr), data: image_word(k, addr)};
        @(posedge clk);
      end
      load <= '0;
      load_done <= 1'b1;
      @(posedge clk);
      load_done <= 1'b0;
    end
  end

  // Capture element vectors
  int captured = 0;
  int first_index = -1;
  shortint vec_sample[MaxFrames][NumChannels];
  bit vec_error[MaxFrames];
  bit vec_seen[MaxFrames];
  int error_pulses = 0;

  // Vectors after a restart of the time base go to their own record
  bit restart_phase = 1'b0;
  shortint rs_sample[RestartFrames][NumChannels];
  bit rs_error[RestartFrames];
  bit rs_seen[RestartFrames];

  int rs_old_frame = -1;
  int rs_carried = 0;

  always @(posedge clk) begin
    if (rst_n && elem_valid && restart) begin
      // Expect the vector due at the restart with its index in the old count
      rs_carried++;
      if (int'(elem_index) != rs_old_frame + 1) begin
        check_fail($sformatf("vector at the restart with index %0d, old frame %0d", elem_index,
                             rs_old_frame));
      end
    end else if (rst_n && elem_valid && restart_phase) begin
      int n;
      n = int'(elem_index);
      if (time_base.slot != 0) check_fail($sformatf("elem_valid in slot %0d", time_base.slot));
      if (elem_index != time_base.frame) begin
        check_fail($sformatf("elem_index %0d in frame %0d", elem_index, time_base.frame));
      end
      if (n < RestartFrames) begin
        for (int elem = 0; elem < NumChannels; elem++) begin
          rs_sample[n][elem] = shortint'(sext14(elem_sample[elem]));
        end
        rs_error[n] = elem_error;
        rs_seen[n]  = 1'b1;
      end
    end else if (rst_n && elem_valid) begin
      int n;
      n = int'(elem_index);
      if (time_base.slot != 0) check_fail($sformatf("elem_valid in slot %0d", time_base.slot));
      if (elem_index != time_base.frame) begin
        check_fail($sformatf("elem_index %0d in frame %0d", elem_index, time_base.frame));
      end
      if (first_index >= 0 && n != first_index + captured) begin
        check_fail($sformatf("vector %0d out of sequence", n));
      end
      if (first_index < 0) first_index = n;
      if (n < MaxFrames) begin
        for (int elem = 0; elem < NumChannels; elem++) begin
          vec_sample[n][elem] = shortint'(sext14(elem_sample[elem]));
        end
        vec_error[n] = elem_error;
        vec_seen[n]  = 1'b1;
      end
      captured++;
    end
    if (rst_n && !restart_phase && time_base.slot == 1 && time_base.frame > 2 &&
        time_base.frame < MaxFrames &&
        !vec_seen[time_base.frame]) begin
      check_fail($sformatf("no vector in frame %0d", time_base.frame));
      vec_seen[time_base.frame] = 1'b1;
    end
    if (rst_n && lane_error) error_pulses++;

    // Check that alignment waits for two groups on every lane, and no longer
    if (rst_n && locked && !locked_last) begin
      int latest;
      latest = -1;
      lock_rises++;
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (drv_second_done[lane] < 0) latest = cycle;
        else if (drv_second_done[lane] > latest) latest = drv_second_done[lane];
      end
      $display("[tb_rxin] cycle %0d: locked_o rises %0d cycles after the last second group", cycle,
               cycle - latest);
      if (cycle - latest < 3 || cycle - latest > 14) begin
        check_fail($sformatf("lock %0d cycles after every lane held two groups", cycle - latest));
      end
    end
    if (rst_n) locked_last = locked;
  end

  // Restart the time base on request, one cycle after a given slot
  int rs_request_slot = -1;
  int rs_from_slot = -1;
  int rs_marker = -1;
  int rs_lock_frame = -1;
  int rs_error_pulses = 0;
  bit rs_locked_last = 1'b0;
  bit restart_last = 1'b0;

  always @(posedge clk) begin
    restart_load <= 1'b0;
    if (rst_n && rs_request_slot >= 0 && time_base.slot == SlotWidth'(rs_request_slot) &&
        current_a() % 64 == RestartPhase) begin
      restart_load <= 1'b1;
      rs_from_slot = rs_request_slot + 1;
      rs_old_frame = int'(time_base.frame);
      rs_carried = 0;
      rs_request_slot = -1;
      rs_marker = (current_a() / 64 + 1) * 64;
      rs_lock_frame = -1;
      rs_error_pulses = 0;
      drv_a_lock = rs_marker;
      for (int lane = 0; lane < NumLanes; lane++) drv_second_done[lane] = -1;
      for (int n = 0; n < RestartFrames; n++) rs_seen[n] = 1'b0;
      $display("[tb_rxin] cycle %0d: time base restarts after slot %0d, next marker at AFE sample %0d",
               cycle, rs_from_slot, rs_marker);
    end

    // Check the lock drop and the relock
    if (rst_n && restart_last && locked) check_fail("locked_o high in the cycle after a restart");
    if (rst_n && restart_phase && lane_error) rs_error_pulses++;
    if (rst_n && restart_phase && locked && !rs_locked_last) begin
      rs_lock_frame = int'(time_base.frame);
      if (time_base.slot != 1) check_fail($sformatf("lock rose in slot %0d", time_base.slot));
    end
    if (rst_n) begin
      rs_locked_last = locked;
      restart_last   = restart;
    end
  end

  // Access the register bus
  task automatic reg_access(bit write, logic [11:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    int wait_cycles;
    reg_req <= '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 50) check_abort($sformatf("register bus hung at 0x%03x", addr));
    end while (!reg_rsp.ready);
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
    reg_req <= '0;
    @(posedge clk);
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] wdata);
    logic [31:0] rdata;
    bit error;
    reg_access(1'b1, addr, wdata, rdata, error);
    if (error) check_fail($sformatf("write to 0x%03x answered with an error", addr));
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] rdata);
    bit error;
    reg_access(1'b0, addr, '0, rdata, error);
    if (error) check_fail($sformatf("read of 0x%03x answered with an error", addr));
  endtask

  task automatic expect_refused(bit write, logic [11:0] addr);
    logic [31:0] rdata;
    bit error;
    reg_access(write, addr, 32'hFFFF_FFFF, rdata, error);
    if (!error) check_fail($sformatf("access to 0x%03x (write %0d) not refused", addr, write));
  endtask

  // Describe epochs between stops
  int epoch_count = 0;
  int ep_lock_index[MaxEpochs];
  int ep_a_lock[MaxEpochs];
  int ep_a_last[MaxEpochs];
  int ep_lock_frame[MaxEpochs];
  bit ep_track[MaxEpochs];
  int ep_shift[MaxEpochs];
  int ep_dc_init[MaxEpochs][NumChannels];
  int ep_dc_read[MaxEpochs][NumChannels];
  int ep_sat_read[MaxEpochs][NumChannels];
  bit ep_modelled[MaxEpochs];

  task automatic program_epoch(int e, bit track, int shift);
    ep_track[e] = track;
    ep_modelled[e] = 1'b1;
    ep_shift[e] = shift;
    reg_write(AddrCtrl, {24'd0, 4'(shift), 3'd0, track});
    for (int channel = 0; channel < NumChannels; channel++) begin
      ep_dc_init[e][channel] = int'(mix(channel + 1000 * e) % 8001) - 4000;
      reg_write(AddrDc + 12'(4 * channel), 32'(ep_dc_init[e][channel]));
    end
    reg_write(AddrSatClear, 32'd1);
    $display("[tb_rxin] cycle %0d: epoch %0d programmed, track %0d shift %0d", cycle, e, track,
             shift);
  endtask

  task automatic wait_lock(int e, int a_base);
    logic [31:0] status;
    logic [31:0] index;
    int polls;
    polls = 0;
    do begin
      reg_read(AddrStatus, status);
      polls++;
      if (polls > 400) check_abort($sformatf("no lock in epoch %0d", e));
    end while (!status[0]);
    reg_read(AddrLockIndex, index);
    ep_lock_index[e] = int'(index);
    ep_a_lock[e] = ((a_base + 63) / 64) * 64;
    ep_a_last[e] = NeverStop;
    ep_lock_frame[e] = int'(time_base.frame);
    $display("[tb_rxin] cycle %0d: locked, RX_LOCK_INDEX %0d, aligning AFE sample %0d", cycle,
             index, ep_a_lock[e]);
    repeat (30) @(posedge clk);
    reg_read(AddrStatus, status);
    if (status[31:16] != 16'((1 << NumLanes) - 1)) begin
      check_fail($sformatf("lanes in sync 0x%04x after lock", status[31:16]));
    end
  endtask

  task automatic wait_frames(int frames);
    repeat (frames * SlotsPerFrame) @(posedge clk);
  endtask

  function automatic int current_a();
    return drv_next_a[0];
  endfunction

  task automatic stop_lanes(int e);
    logic [31:0] status;
    logic [31:0] value;
    int stop_cycle;
    drv_stop_a   = current_a() + 4;
    ep_a_last[e] = drv_stop_a - 1;
    stop_cycle   = cycle;
    $display("[tb_rxin] cycle %0d: lanes stop after AFE sample %0d", cycle, ep_a_last[e]);
    wait_frames(20);
    reg_read(AddrStatus, status);
    if (status[0] || status[31:16] != 0) check_fail($sformatf("status 0x%08x after stop", status));
    for (int channel = 0; channel < NumChannels; channel++) begin
      reg_read(AddrSat + 12'(4 * channel), value);
      ep_sat_read[e][channel] = int'(value);
      reg_read(AddrDc + 12'(4 * channel), value);
      ep_dc_read[e][channel] = int'(value);
    end
    while (cycle < stop_cycle + StopFrames * SlotsPerFrame) @(posedge clk);
  endtask

  // Drop len groups from the next sample at a marker phase
  task automatic drop_at(int lane, int phase, int len);
    int a;
    int count;
    a = current_a() + 8;
    while (a % 64 != phase) a++;
    count = fault_count;
    drv_drop_len[lane] = len;
    drv_drop_a[lane] = a;
    while (fault_count == count) @(posedge clk);
    wait_frames(150);
  endtask

  // Record estimate writes under traffic
  localparam int MaxDcWrites = 16;
  int dc_write_count = 0;
  int dc_write_channel[MaxDcWrites];
  int dc_write_frame[MaxDcWrites];
  int dc_write_value[MaxDcWrites];
  int dc_write_uses[MaxDcWrites];
  int dc_write_ambiguous[MaxDcWrites];

  function automatic int dc_write_of(int channel, int n);
    for (int w = 0; w < dc_write_count; w++) begin
      if (dc_write_channel[w] == channel && n >= dc_write_frame[w] - 1 &&
          n <= dc_write_frame[w] + 5 && dc_write_uses[w] == 0)
        return w;
    end
    return -1;
  endfunction

  // Write estimates while the lanes run, with shift 0 so that one sample settles them
  task automatic write_dc_under_traffic(int e);
    for (int w = 0; w < 12; w++) begin
      int channel;
      int k;
      int value;
      repeat (SlotsPerFrame * 8 + int'(mix(w + 31) % 10)) @(posedge clk);
      k = config_of(int'(time_base.frame));
      channel = int'(mix(w + 77) % NumChannels);
      while (k < 0 || !cfg_mask[k][channel] || (k + 1 < cfg_count && !cfg_mask[k+1][channel])) begin
        channel = (channel + 1) % NumChannels;
      end
      value = (channel_offset(channel) > 0) ? -4000 : 4000;
      reg_write(AddrDc + 12'(4 * channel), 32'(value));
      dc_write_channel[dc_write_count] = channel;
      dc_write_frame[dc_write_count] = int'(time_base.frame);
      dc_write_value[dc_write_count] = value;
      dc_write_uses[dc_write_count] = 0;
      dc_write_ambiguous[dc_write_count] = 0;
      $display("[tb_rxin] cycle %0d: RX_DC[%0d] = %0d in frame %0d slot %0d", cycle, channel,
               value, time_base.frame, time_base.slot);
      dc_write_count++;
    end
    $display("[tb_rxin] cycle %0d: %0d RX_DC writes under traffic in epoch %0d", cycle,
             dc_write_count, e);
  endtask

  // Restart the time base in mid-traffic and check the relock. The next marked
  // group of every lane aligns, and the vectors from RX_LOCK_INDEX on carry the
  // AFE samples from that marker on, with the frozen estimates of the epoch.
  task automatic restart_and_check(int e, int request_slot);
    logic [31:0] count_before;
    logic [31:0] count_after;
    logic [31:0] status;
    logic [31:0] index;
    int k;
    int lock_index;
    int checked;
    int polls;
    reg_read(AddrLaneErrorCount, count_before);
    rs_request_slot = request_slot;
    while (rs_request_slot >= 0) @(posedge clk);
    repeat (3) @(posedge clk);
    check(rs_carried == ((rs_from_slot == SlotsPerFrame - 1) ? 1 : 0),
          $sformatf("%0d vectors in the restart cycle after slot %0d", rs_carried, rs_from_slot));
    reg_read(AddrStatus, status);
    if (status[0] || status[31:16] != 0) begin
      check_fail($sformatf("RX_STATUS 0x%08x just after a restart", status));
    end
    polls = 0;
    while (rs_lock_frame < 0) begin
      @(posedge clk);
      polls++;
      if (polls > 120 * SlotsPerFrame) check_abort("no relock after a restart");
    end
    reg_read(AddrLockIndex, index);
    lock_index = rs_lock_frame + 2;
    $display("[tb_rxin] cycle %0d: relocked in frame %0d, RX_LOCK_INDEX %0d", cycle,
             rs_lock_frame, index);
    check(int'(index) == lock_index, $sformatf("RX_LOCK_INDEX %0d, expected %0d", index, lock_index));
    while (int'(time_base.frame) < lock_index + 64 + 150) @(posedge clk);
    reg_read(AddrLaneErrorCount, count_after);
    check(count_after == count_before, $sformatf(
          "LANE_ERROR_COUNT %0d after the restart, %0d before", count_after, count_before));
    check(rs_error_pulses == 0, $sformatf("%0d lane_error pulses after the restart", rs_error_pulses));
    reg_read(AddrStatus, status);
    check(status[0] && status[31:16] == 16'((1 << NumLanes) - 1),
          $sformatf("RX_STATUS 0x%08x after the relock", status));

    // Compare every vector since the restart with the model
    k = cfg_count - 1;
    checked = 0;
    for (int n = 1; n < lock_index + 64 + 140; n++) begin
      int a;
      bit wrong;
      bit nonzero;
      if (!rs_seen[n]) begin
        check_fail($sformatf("no vector %0d after the restart", n));
        continue;
      end
      a = rs_marker + n - lock_index;
      wrong = 1'b0;
      nonzero = 1'b0;
      for (int elem = 0; elem < NumChannels; elem++) begin
        int channel;
        int expect_value;
        channel = cfg_map[k][elem];
        expect_value = cfg_mask[k][channel] ?
            sat14(sample_value(channel, a) - ep_dc_init[e][channel]) : 0;
        if (rs_sample[n][elem] != expect_value) wrong = 1'b1;
        if (rs_sample[n][elem] != 0) nonzero = 1'b1;
      end
      if (n < lock_index) begin
        check(rs_error[n], $sformatf("vector %0d before the relock without error bit", n));
        if (n >= 3) check(!nonzero, $sformatf("vector %0d before the relock not zero", n));
      end else begin
        check(!wrong, $sformatf("vector %0d (AFE sample %0d) not aligned after the restart", n, a));
        check(rs_error[n] == (n < lock_index + 64), $sformatf(
              "vector %0d error bit %0d, relock at %0d", n, rs_error[n], lock_index));
      end
      checked++;
    end
    $display("[tb_rxin] restart after slot %0d: %0d vectors checked, relock on AFE sample %0d",
             rs_from_slot, checked, rs_marker);
    vectors_checked += checked;
  endtask

  // Model the element vectors
  longint model_est[NumChannels];
  int model_sat[NumChannels];

  function automatic int config_of(int n);
    int k;
    k = -1;
    for (int i = 0; i < cfg_count; i++) begin
      if (cfg_start[i] <= n) k = i;
    end
    return k;
  endfunction

  function automatic int epoch_of(int n);
    int e;
    e = -1;
    for (int i = 0; i < epoch_count; i++) begin
      if (ep_lock_index[i] <= n) e = i;
    end
    return e;
  endfunction

  // Take the latest fault whose window holds the sample
  function automatic int fault_of(int lane, int a);
    for (int f = fault_count - 1; f >= 0; f--) begin
      if (fault_lane[f] != lane) continue;
      if (fault_exact[f] && a == fault_a[f]) return f;
      if (!fault_exact[f] && a >= fault_a[f] - 12 && a <= fault_last[f]) return f;
    end
    return -1;
  endfunction

  task automatic check_vectors();
    int checked;
    int zeroed_vectors;
    int last_epoch;
    checked = 0;
    zeroed_vectors = 0;
    last_epoch = -1;
    for (int n = first_index; n < first_index + captured && n < MaxFrames; n++) begin
      int e;
      int k;
      int a;
      int y[NumChannels];
      int map[NumChannels];
      bit mask[NumChannels];
      bit lane_zero[NumLanes];
      bit normal_ok[NumLanes];
      bit zero_ok[NumLanes];
      bit any_zero;
      bit ambiguous;
      bit settling;
      e = epoch_of(n);
      k = config_of(n);
      a = (e >= 0) ? ep_a_lock[e] + n - ep_lock_index[e] : 0;

      // Start each epoch from its programmed estimates
      if (e != last_epoch && e >= 0) begin
        if (last_epoch >= 0 && ep_modelled[last_epoch]) compare_epoch_reads(last_epoch);
        for (int channel = 0; channel < NumChannels; channel++) begin
          model_est[channel] = longint'(ep_dc_init[e][channel]) <<< 16;
          model_sat[channel] = 0;
        end
        last_epoch = e;
      end

      for (int elem = 0; elem < NumChannels; elem++) begin
        map[elem]  = (k >= 0) ? cfg_map[k][elem] : elem;
        mask[elem] = (k >= 0) ? cfg_mask[k][elem] : 1'b0;
      end

      // Compute every channel output
      for (int channel = 0; channel < NumChannels; channel++) begin
        y[channel] = 0;
        if (e >= 0) y[channel] = sat14(sample_value(channel, a) - (model_est[channel] >>> 16));
      end

      for (int lane = 0; lane < NumLanes; lane++) begin
        normal_ok[lane] = 1'b1;
        zero_ok[lane]   = 1'b1;
      end
      for (int elem = 0; elem < NumChannels; elem++) begin
        int channel;
        int expect_normal;
        channel = map[elem];
        expect_normal = mask[channel] ? y[channel] : 0;
        begin
          int w;
          int y_written;
          w = (e >= 0 && mask[channel]) ? dc_write_of(channel, n) : -1;
          y_written = (w >= 0) ? sat14(sample_value(channel, a) - dc_write_value[w]) : 0;
          if (vec_sample[n][elem] != expect_normal) begin
            if (w >= 0 && vec_sample[n][elem] == y_written) begin
              dc_write_uses[w]++;
            end else begin
              normal_ok[channel/ChannelsPerLane] = 1'b0;
            end
          end else if (w >= 0 && y_written == expect_normal) begin
            dc_write_ambiguous[w]++;
          end
        end
        if (vec_sample[n][elem] != 0) zero_ok[channel/ChannelsPerLane] = 1'b0;
      end

      // Classify each lane against the expected state
      any_zero  = 1'b0;
      ambiguous = 1'b0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        int f;
        f = (e >= 0) ? fault_of(lane, a) : -1;
        lane_zero[lane] = 1'b0;
        if (e < 0 || a > ep_a_last[e]) begin
          lane_zero[lane] = 1'b1;
          if (!zero_ok[lane])
            check_fail($sformatf("vector %0d lane %0d not zero while stopped", n, lane));
        end else if (f >= 0 && fault_exact[f]) begin
          // Expect the filler of a dropped group, and nothing else
          lane_zero[lane] = 1'b1;
          fault_zeroed[f]++;
          if (normal_ok[lane] && zero_ok[lane]) ambiguous = 1'b1;
          if (!zero_ok[lane]) begin
            check_fail($sformatf("vector %0d lane %0d not zero for its %s", n, lane, fault_kind[f]));
          end
        end else if (a > ep_a_last[e] - StopWindow && !normal_ok[lane]) begin
          // Accept a lane that stops a few samples early, as it finds the
          // missing groups and resynchronizes before the last ones pop
          lane_zero[lane] = 1'b1;
          if (!zero_ok[lane]) begin
            check_fail($sformatf("vector %0d lane %0d neither aligned nor zero at the stop", n, lane));
          end
        end else if (f >= 0) begin
          if (normal_ok[lane] && zero_ok[lane]) ambiguous = 1'b1;
          if (!normal_ok[lane]) begin
            lane_zero[lane] = 1'b1;
            fault_zeroed[f]++;
            if (!zero_ok[lane]) begin
              check_fail(
                  $sformatf(
                  "vector %0d lane %0d (%s window) neither aligned nor zero", n, lane, fault_kind[f]
                  ));
            end
          end
        end else if (!normal_ok[lane]) begin
          check_fail($sformatf("vector %0d lane %0d (AFE sample %0d, config %0d) wrong", n, lane, a, k));
        end
        any_zero |= lane_zero[lane];
      end

      // Expect the error bit through the first marker period after each lock
      settling = (e >= 0) && (n < ep_lock_index[e] + 64);
      if (settling && !vec_error[n]) begin
        check_fail($sformatf("vector %0d within a marker period of the lock without error bit", n));
      end
      if (any_zero && !vec_error[n]) check_fail($sformatf("vector %0d zeroed without error bit", n));
      if (!any_zero && vec_error[n] && !ambiguous && !settling) begin
        check_fail($sformatf("vector %0d error bit set", n));
      end
      if (any_zero) zeroed_vectors++;

      // Advance the estimates and counts of the lanes that delivered
      for (int channel = 0; channel < NumChannels; channel++) begin
        if (e >= 0 && !lane_zero[channel/ChannelsPerLane]) begin
          int x;
          x = sample_value(channel, a);
          if ((x == 8191 || x == -8192) && model_sat[channel] < 65535) model_sat[channel]++;
          if (ep_track[e]) begin
            model_est[channel] = model_est[channel] +
                (((longint'(x) <<< 16) - model_est[channel]) >>> ep_shift[e]);
          end
        end
      end
      checked++;
    end
    if (last_epoch >= 0 && ep_a_last[last_epoch] != NeverStop && ep_modelled[last_epoch]) begin
      compare_epoch_reads(last_epoch);
    end
    $display("[tb_rxin] checked %0d vectors, %0d with zeroed lanes", checked, zeroed_vectors);
    vectors_checked += checked;
    if (checked < 2000) check_fail($sformatf("only %0d vectors checked", checked));
  endtask

  task automatic compare_epoch_reads(int e);
    int mismatches;
    int saturations;
    mismatches  = 0;
    saturations = 0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      int est_integer;
      est_integer = int'(model_est[channel] >>> 16) & 16'h3FFF;
      saturations += model_sat[channel];
      if (ep_sat_read[e][channel] != model_sat[channel]) begin
        mismatches++;
        check_fail($sformatf(
             "epoch %0d RX_SAT[%0d] %0d, model %0d",
             e,
             channel,
             ep_sat_read[e][channel],
             model_sat[channel]
             ));
      end
      if (ep_dc_read[e][channel] != est_integer) begin
        mismatches++;
        check_fail($sformatf(
             "epoch %0d RX_DC[%0d] 0x%04x, model 0x%04x",
             e,
             channel,
             ep_dc_read[e][channel],
             est_integer
             ));
      end
    end
    $display("[tb_rxin] epoch %0d: %0d full-scale samples counted, %0d register mismatches", e,
             saturations, mismatches);
    if (saturations == 0) check_fail($sformatf("epoch %0d saw no full-scale sample", e));
  endtask

  // Run the test sequence
  initial begin
    logic [31:0] value;
    int a_base;
    int expected_events;
    reg_req = '0;
    for (int n = 0; n < MaxFrames; n++) begin
      vec_seen[n] = 1'b0;
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      drv_next_a[lane] = 0;
      drv_skew[lane]   = 0;
    end
    $display("[tb_rxin] %s build, %0d lanes, %0d channels", BuildName, NumLanes, NumChannels);
    repeat (5) @(posedge clk);
    if (lane_rsp != '0) check_fail("tready high in reset");
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Check register decode
    expect_refused(1'b0, 12'h814);
    expect_refused(1'b1, AddrStatus);
    expect_refused(1'b1, AddrLockIndex);
    expect_refused(1'b1, AddrSat);
    expect_refused(1'b0, 12'h802);
    expect_refused(1'b0, 12'hE00);
    if (NumChannels < 128) expect_refused(1'b0, AddrDc + 12'(4 * NumChannels));
    reg_read(AddrStatus, value);
    if (value != 0) check_fail($sformatf("RX_STATUS 0x%08x before lock", value));

    // Run epoch 0, frozen, with faults
    program_epoch(0, 1'b0, 0);
    reg_read(AddrCtrl, value);
    if (value != 32'h0) check_fail($sformatf("RX_CTRL reads 0x%08x", value));
    reg_read(AddrDc + 12'(4 * (NumChannels - 1)), value);
    if (value != (ep_dc_init[0][NumChannels-1] & 16'h3FFF)) check_fail("RX_DC readback");
    a_base = 1000 + int'(mix(7) % 64);
    start_lanes(a_base, 20);
    wait_lock(0, a_base);
    epoch_count = 1;
    wait_frames(FirstStart + 40 - int'(time_base.frame));
    drv_drop_a[0] = ((current_a() + 40) / 64 + 1) * 64 - 1;
    wait_frames(160);
    drv_last_a[1%NumLanes] = current_a() + 10;
    while (fault_count < 2) @(posedge clk);
    wait_frames(3);
    reg_read(AddrStatus, value);
    $display("[tb_rxin] cycle %0d: RX_STATUS 0x%08x during resynchronization", cycle, value);
    if (!value[0] || value[16+1%NumLanes] || value[31:16] == 0) begin
      check_fail($sformatf("RX_STATUS 0x%08x while lane %0d resynchronizes", value, 1 % NumLanes));
    end
    wait_frames(150);
    drv_user_a[2%NumLanes] = current_a() + 10;
    wait_frames(160);
    drv_over_a[3%NumLanes] = current_a() + 5;
    wait_frames(250);

    // Drop groups at several points against the marker
    drop_at(0, 1, 1);
    drop_at(1 % NumLanes, 32, 1);
    drop_at(2 % NumLanes, 62, 1);
    drop_at(3 % NumLanes, 0, 1);
    drop_at(0, 20, 2);

    // Send a stray marker just after the true one while a lane resynchronizes.
    // The lane with the least skew has the stray at its head before the
    // marker frame, so a lane that trusted it would rejoin one sample early.
    begin
      int base;
      int lane;
      lane = 0;
      for (int other = 1; other < NumLanes; other++) begin
        if (drv_skew[other] < drv_skew[lane]) lane = other;
      end
      base = ((current_a() + 8) / 64 + 1) * 64;
      drv_last_a[lane] = base + 5;
      drv_stray_a[lane] = base + 65;
      while (fault_count < 11) @(posedge clk);
      wait_frames(260);
    end
    if (fault_count != 11) check_fail($sformatf("%0d faults injected, 11 planned", fault_count));
    stop_lanes(0);

    // Run tracking epochs after stops
    for (int e = 1; e < 4; e++) begin
      int shifts[3] = '{3, 0, 9};
      program_epoch(e, 1'b1, shifts[e-1]);
      reg_read(AddrCtrl, value);
      if (value != {24'd0, 4'(shifts[e-1]), 4'd1}) check_fail($sformatf("RX_CTRL reads 0x%08x", value));
      a_base = drv_stop_a + 3000 * e + int'(mix(e) % 64);
      start_lanes(a_base, 20);
      wait_lock(e, a_base);
      if (ep_lock_index[e] == ep_lock_index[e-1]) check_fail("RX_LOCK_INDEX not updated");
      epoch_count = e + 1;
      if (shifts[e-1] == 0) begin
        write_dc_under_traffic(e);
        wait_frames(200);
      end else begin
        wait_frames(300);
      end
      stop_lanes(e);
    end

    // Run full-scale codes on two channels until their counters stop
    program_epoch(4, 1'b0, 0);
    ep_modelled[4] = 1'b0;
    a_base = FullScaleBase + 17;
    start_lanes(a_base, 20);
    wait_lock(4, a_base);
    epoch_count = 5;
    for (int block = 0; block < CounterLimitFrames / 10000; block++) begin
      wait_frames(10000);
      $display("[tb_rxin] cycle %0d: full-scale run, AFE sample %0d", cycle, current_a());
    end
    wait_frames(CounterLimitFrames % 10000);
    stop_lanes(4);
    $display("[tb_rxin] RX_SAT[0] %0d and RX_SAT[%0d] %0d after %0d full-scale samples",
             ep_sat_read[4][0], NumChannels - 1, ep_sat_read[4][NumChannels-1],
             ep_a_last[4] - ep_a_lock[4] + 1);
    if (ep_a_last[4] - ep_a_lock[4] + 1 <= 65535) check_fail("full-scale run too short");
    if (ep_sat_read[4][0] != 65535 || ep_sat_read[4][NumChannels-1] != 65535) begin
      check_fail("saturation counter did not stop at 65535");
    end

    // Check lane error count and pulses
    // A stopped lane counts its first missing group as lost and the second
    // as a resynchronization, unless an underrun comes first.
    expected_events = 5 * NumLanes;
    for (int f = 0; f < fault_count; f++) expected_events += fault_events[f];
    reg_read(AddrLaneErrorCount, value);
    $display("[tb_rxin] LANE_ERROR_COUNT %0d, expected %0d to %0d, %0d pulse cycles", value,
             expected_events, expected_events + 5 * NumLanes, error_pulses);
    if (value < expected_events || value > expected_events + 5 * NumLanes) begin
      check_fail("LANE_ERROR_COUNT");
    end
    if (error_pulses < fault_count + 5 || error_pulses > value) check_fail("lane_error pulses");
    reg_write(AddrLaneErrorCount, 32'd0);
    reg_read(AddrLaneErrorCount, value);
    if (value != 0) check_fail("LANE_ERROR_COUNT not cleared");

    // Check vectors against the model
    check_vectors();
    for (int f = 0; f < fault_count; f++) begin
      $display("[tb_rxin] %s on lane %0d: lane zeroed in %0d vectors", fault_kind[f],
               fault_lane[f], fault_zeroed[f]);
      if (fault_zeroed[f] == 0) check_fail($sformatf("%s caused no resynchronization", fault_kind[f]));
    end
    for (int w = 0; w < dc_write_count; w++) begin
      // Accept a write whose first use gave the same value either way
      if (dc_write_uses[w] == 0 && dc_write_ambiguous[w] > 0) begin
        $display("[tb_rxin] RX_DC[%0d] write in frame %0d not distinguishable from tracking",
                 dc_write_channel[w], dc_write_frame[w]);
      end else if (dc_write_uses[w] != 1) begin
        check_fail($sformatf(
             "RX_DC[%0d] write in frame %0d used by %0d vectors",
             dc_write_channel[w],
             dc_write_frame[w],
             dc_write_uses[w]
             ));
      end
    end
    if (dc_write_count == 0) check_fail("no RX_DC write under traffic");
    if (lock_rises != 5) check_fail($sformatf("%0d alignments, 5 expected", lock_rises));
    if (cfg_count < 4) check_fail("fewer than four firings");

    // Restart the time base twice in mid-traffic, once where a vector is due
    // and once in the middle of a DC pass
    restart_phase = 1'b1;
    program_epoch(5, 1'b0, 0);
    a_base = drv_stop_a + 20000 + int'(mix(5) % 64);
    start_lanes(a_base, 20);
    wait_lock(5, a_base);
    wait_frames(100);
    restart_and_check(5, SlotsPerFrame - 2);
    restart_and_check(5, 0);
    if (lock_rises != 8) check_fail($sformatf("%0d alignments, 8 expected", lock_rises));

    $display("[tb_rxin] %s build", BuildName);
    check_verdict(vectors_checked);
  end

endmodule
