// Szolnok-BF top-level testbench

module szb_tb_top;
  import szb_tb_pkg::*;

`ifdef SZB_REDUCED
  localparam szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgReduced;
`else
  localparam szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull;
`endif

  localparam int unsigned HalfPeriod = 1175;
  localparam int unsigned ResultTimeout = 400_000;
  localparam int unsigned LockTimeout = 20_000;
  localparam int unsigned IdleTimeout = 200_000;
  localparam int unsigned HaltPollPeriod = 1024;
  localparam int unsigned MaxDutyBursts = 16;
  localparam logic [39:0] ImageHostBase = 40'h40_0000_0000;
  localparam logic [39:0] ListHostBase = 40'h40_0800_0000;
  localparam logic [39:0] TableStride = 40'h00_0010_0000;
  localparam logic [31:0] BufferPoison = 32'hA5A5_A5A5;
  localparam int unsigned MaxImages = 4;
  localparam logic [17:0] DumpRegs[13] = '{
      RegStatus, RegIrqStatus, RegFiringCount, RegCommitResult, RegDmaStatus, RegRingFetch,
      RegRingDone, RegRingProd, RegDropNobuf, RegDropHalted, RegDropOverflow, RegDropSize, RegRxStatus
  };

  // Clock, reset and ports of the block
  logic clk;
  logic rst_n;
  szb_pkg::szb_axis_req_t [Cfg.NumLanes-1:0] lane_req;
  szb_pkg::szb_axis_rsp_t [Cfg.NumLanes-1:0] lane_rsp;
  logic [Cfg.NumChannels-1:0][1:0] pulser;
  logic [1:0] hv_sel;
  szb_pkg::szb_safe_limits_t safe_limits;
  logic [7:0] probe_id;
  szb_pkg::szb_apb_req_t apb_req;
  szb_pkg::szb_apb_rsp_t apb_rsp;
  szb_pkg::szb_axi_req_t axi_req;
  szb_pkg::szb_axi_rsp_t axi_rsp;
  logic irq;
  szb_pkg::szb_casc_req_t casc_in_req;
  szb_pkg::szb_casc_rsp_t casc_in_rsp;
  szb_pkg::szb_casc_req_t casc_out_req;
  szb_pkg::szb_casc_rsp_t casc_out_rsp;
  logic sync;

  // Hold the link of a single chip idle
  assign casc_in_req = '0;
  assign casc_out_rsp = '{tready: 1'b1};
  assign sync = 1'b0;

  // Check that the link of a single chip stays idle, and that its receiver
  // takes words once the reset synchronizer has let go (16 cycles at most)
  int unsigned link_settle;

  always @(posedge clk) begin
    if (!rst_n) begin
      link_settle <= 0;
    end else begin
      if (link_settle <= 16) begin
        link_settle <= link_settle + 1;
      end else if (!casc_in_rsp.tready) begin
        tb_error("casc_in_rsp_o.tready low out of reset");
      end
      if (casc_out_req.tvalid) begin
        tb_error("casc_out_req_o.tvalid set in the SINGLE role");
      end
    end
  end

  // Pulser model outputs
  logic transmit;
  longint unsigned transmit_cycle;
  int pulser_level[Cfg.NumChannels];

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  szb_top #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .lane_req_i    (lane_req),
      .lane_rsp_o    (lane_rsp),
      .pulser_o      (pulser),
      .hv_sel_o      (hv_sel),
      .safe_limits_i (safe_limits),
      .probe_id_i    (probe_id),
      .apb_req_i     (apb_req),
      .apb_rsp_o     (apb_rsp),
      .axi_req_o     (axi_req),
      .axi_rsp_i     (axi_rsp),
      .casc_in_req_i (casc_in_req),
      .casc_in_rsp_o (casc_in_rsp),
      .casc_out_req_o(casc_out_req),
      .casc_out_rsp_i(casc_out_rsp),
      .sync_i        (sync),
      .irq_o         (irq)
  );

  szb_afe_model #(
      .Cfg(Cfg)
  ) u_afe (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .lane_req_o      (lane_req),
      .lane_rsp_i      (lane_rsp),
      .transmit_i      (transmit),
      .transmit_cycle_i(transmit_cycle),
      .pulser_i        (pulser)
  );

  // Pulser with its own checks, which times the echoes of the AFE model
  szb_pulser_model #(
      .NumChannels(Cfg.NumChannels)
  ) u_pulser (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .pulser_i        (pulser),
      .hv_sel_i        (hv_sel),
      .safe_limits_i   (safe_limits),
      .level_o         (pulser_level),
      .transmit_o      (transmit),
      .transmit_cycle_o(transmit_cycle)
  );

  szb_apb_driver u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_o(apb_req),
      .apb_rsp_i(apb_rsp)
  );

  szb_axi_mem u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp)
  );

  szb_axi_checker u_axi_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_i(axi_rsp)
  );

  // Cycle count and watchdog
  longint unsigned cycle;
  longint unsigned max_cycles;
  logic irq_sampled;

  initial begin
    cycle = 0;
    max_cycles = arg_int("max_cycles", 2_000_000);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      tb_error($sformatf("watchdog: %0d cycles", max_cycles));
      finish_run();
    end
  end

  always @(negedge clk) irq_sampled <= irq;

  // Pulser trace
  szb_tb_pulser_trace #(
      .NumChannels(Cfg.NumChannels)
  ) u_trace (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .cycle_i   (cycle),
      .probe_id_i(probe_id),
      .pulser_i  (pulser),
      .hv_sel_i  (hv_sel),
      .apb_req_i (apb_req),
      .apb_rsp_i (apb_rsp)
  );

  // HV rises and bursts, which the scenario waits for
  logic [1:0] hv_last;
  bit pulser_any;
  longint unsigned hv_rise_cycle;
  logic [1:0] hv_rise_level;
  logic [1:0] hv_rise_before;

  initial begin
    hv_rise_cycle = 0;
    pulser_any = 0;
  end

  always @(negedge clk) begin
    if (hv_sel != hv_last && hv_sel != 0) begin
      hv_rise_cycle <= cycle;
      hv_rise_level <= hv_sel;
      hv_rise_before <= hv_rise_level;
    end
    hv_last <= hv_sel;
    pulser_any <= pulser != '0;
  end

  // Ports while the testbench holds the block in reset, from the assertion on
  bit reset_held;
  bit release_watch;
  bit tx_quiet;
  longint unsigned release_cycle;
  longint unsigned ready_cycle;

  initial begin
    reset_held = 0;
    release_watch = 0;
    tx_quiet = 0;
  end

  function automatic void check_held_ports(string edge_name);
    for (int lane = 0; lane < Cfg.NumLanes; lane++) begin
      if (lane_rsp[lane].tready !== 1'b0) tb_error($sformatf("lane %0d TREADY in reset (%s)", lane, edge_name));
    end
    if (apb_rsp.pready !== 1'b0) tb_error($sformatf("PREADY in reset (%s)", edge_name));
    if (axi_req.aw_valid !== 1'b0 || axi_req.w_valid !== 1'b0 || axi_req.ar_valid !== 1'b0) begin
      tb_error($sformatf("AXI valid in reset (%s): AW %b W %b AR %b", edge_name, axi_req.aw_valid,
                         axi_req.w_valid, axi_req.ar_valid));
    end
    if (reset_mode == "ports" && (axi_req.b_ready !== 1'b0 || axi_req.r_ready !== 1'b0)) begin
      tb_error($sformatf("AXI ready in reset (%s): B %b R %b", edge_name, axi_req.b_ready,
                         axi_req.r_ready));
    end
    if (pulser !== '0 || hv_sel !== '0 || irq !== 1'b0) begin
      tb_error($sformatf("pulser %h, hv_sel %h or irq %b in reset (%s)", pulser, hv_sel, irq, edge_name));
    end
  endfunction

  always @(posedge clk) begin
    if (reset_held && !rst_n) check_held_ports("rising edge");
    if (release_watch && rst_n) begin
      for (int lane = 0; lane < Cfg.NumLanes; lane++) begin
        if (lane_rsp[lane].tready && release_watch) begin
          release_watch = 0;
          ready_cycle = cycle;
        end
      end
    end
  end

  always @(negedge clk) begin
    if (reset_held && !rst_n) check_held_ports("falling edge");
    if (tx_quiet && rst_n && (pulser != '0 || hv_sel != '0)) begin
      tb_error($sformatf("pulser %h hv_sel %h after reset, before transmit was enabled again", pulser, hv_sel));
    end
  end

  // Outputs while a fault is forced
  logic [Cfg.NumChannels-1:0][1:0] forced_codes;
  logic [1:0] forced_hv;
  bit force_active;
  longint unsigned force_start;
  longint unsigned force_violation;
  longint unsigned force_drive;
  longint unsigned force_clamp;
  longint unsigned force_irq;
  int unsigned force_pulses;

  initial force_active = 0;

  always @(negedge clk) begin
    if (force_active && cycle >= force_start) begin
      if (pulser != '0 && force_drive == 0) force_drive = cycle;
      if (pulser[1] == 2'b01 && force_clamp == 0) force_pulses++;
      if (force_violation != 0 && cycle >= force_violation) begin
        if (force_clamp == 0 && pulser == '0 && hv_sel == '0) force_clamp = cycle;
        else if (force_clamp != 0 && (pulser != '0 || hv_sel != '0)) begin
          tb_error($sformatf("pulser %h hv_sel %h at cycle %0d, after the clamp", pulser, hv_sel, cycle));
        end
        if (irq && force_irq == 0) force_irq = cycle;
      end
    end
  end

  // irq_o with only HOLDOFF enabled while the probe keeps its value from reset
  bit holdoff_irq_seen;

  initial holdoff_irq_seen = 0;

  always @(negedge clk) begin
    if (holdoff_check && rst_n && irq && probe_id == probe_reset && !holdoff_irq_seen) begin
      holdoff_irq_seen = 1;
      tb_error($sformatf("irq_o high %0d cycles after the release with only HOLDOFF enabled, probe ID %h unchanged",
                         cycle - release_cycle, probe_id));
    end
  end

  // Scenario settings
  string run_dir;
  int lines_fd;
  string load_mode;
  int unsigned seed;
  int unsigned lines_target;
  int unsigned ring_log2;
  int unsigned ring_size;
  int unsigned buf_bytes;
  int unsigned buf_bytes_after;
  int unsigned small_every;
  int unsigned small_bytes;
  longint unsigned buf_stride;
  string hold_restart;
  bit done_guard;
  logic [39:0] ring_base;
  logic [39:0] buf_base;
  int unsigned irq_enable;
  int unsigned num_images;
  string image_path[MaxImages];
  string list_path[MaxImages];
  int unsigned image_words[MaxImages];
  int unsigned list_entries[MaxImages];
  int unsigned commit2_after_lines;
  longint unsigned commit2_cycle;
  bit commit2_on_line_end;
  int unsigned line_bytes;
  int unsigned line_end_delay;
  int unsigned stop_after_lines;
  int unsigned restart_gap;
  int unsigned reset_after_lines;
  int unsigned reset_delay;
  int unsigned reset_length;
  int unsigned stall_after_lines;
  int unsigned stall_length;
  bit halt_recover;
  int unsigned halt_image;
  bit expect_halt;
  int fetch_error_image;
  bit drain_reset;
  bit check_total;
  int unsigned beams_per_firing;
  int unsigned host_lag;
  longint unsigned dump_after;
  int unsigned expect_code[MaxImages];
  bit expect_code_given[MaxImages];
  bit tx_enable;
  int unsigned kick_period;
  bit duty_restart;
  int unsigned sync_hv;
  int unsigned sync_offset;
  longint unsigned commit_cycles;
  int unsigned watchdog_after_lines;
  int unsigned probe_after_lines;
  int unsigned probe_delay;
  logic [7:0] probe_new;
  string force_fault;
  int unsigned force_after_lines;
  int unsigned force_offset;
  int unsigned force_lead;
  int unsigned force_length;
  bit force_clear_early;
  bit queue_reject;
  bit holdoff_check;
  logic [7:0] probe_reset;
  bit commit_watch;
  string reset_mode;
  bit image_group[MaxImages];
  int unsigned commit_repeat;
  int unsigned commit_every;
  bit drop_watch;
  int resume_image;
  int commits_fd;

  // Host state
  logic [15:0] next_desc;
  logic [15:0] produced;
  int unsigned published;
  int unsigned published_epoch;
  // The ring in host memory is read only between building it and the next reset
  bit ring_valid = 0;
  int unsigned commits_issued;
  bit commit_open;
  int unsigned commit_open_tag;
  int unsigned commit_open_index;
  int unsigned image_tag[MaxImages];
  logic [7:0] commit_count_before;
  int unsigned commits_running;
  bit stop_done;
  bit reset_done;
  bit stall_done;
  bit halt_seen;
  bit running;
  int unsigned firing_min;
  longint unsigned last_halt_poll;
  int unsigned epoch;
  bit seen_line[string];
  logic [39:0] free_buffers[$];
  bit with_block[logic [39:0]];
  int unsigned buffer_bytes[logic [39:0]];
  int unsigned next_buffer;
  int unsigned gave_count;
  int unsigned handed_back;
  int unsigned handed_back_epoch;
  int unsigned published_unseen;
  logic [15:0] ring_done_seen;
  longint unsigned ring_done_read;
  bit hold_done;
  bit hold_recovered;
  longint unsigned hold_rebuilt;
  bit line_done_owed;
  bit line_done_unsure;
  longint unsigned last_line_cycle;
  bit dumped;
  bit kicking;
  bit tx_event_done;
  bit queued_open;
  int unsigned queued_tag;
  int unsigned queued_index;

  // Commit monitor state
  bit watch_on;
  bit watch_bank_known;
  bit watch_pending_seen;
  bit watch_swap_seen;
  logic watch_bank;
  longint unsigned watch_prev_start;
  longint unsigned watch_last_result;

  // Close the run with a verdict
  function automatic void finish_run();
    if (lines_fd != 0) $fflush(lines_fd);
    u_trace.flush();
    if (commits_fd != 0) $fflush(commits_fd);
    if (error_count == 0) begin
      $display("[%0t] cycles %0d, lines published %0d", $time, cycle, published);
      $display("PASS");
      $finish;
    end else begin
      $display("[%0t] cycles %0d, %0d errors", $time, cycle, error_count);
      $display("FAIL");
      $fatal(1, "testbench errors");
    end
  endfunction

  // Open one log of the run folder, or end the run
  function automatic int open_log(string name);
    int fd;
    fd = $fopen({run_dir, "/", name}, "w");
    if (fd == 0) begin
      tb_error($sformatf("cannot write %s/%s", run_dir, name));
      finish_run();
    end
    return fd;
  endfunction

  function automatic logic [39:0] buffer_addr(int unsigned index);
    return buf_base + 40'(index) * 40'(buf_stride);
  endfunction

  // Capacity of the next buffer that the host gives, a small one every small_every
  function automatic int unsigned wanted_bytes();
    if (small_every != 0 && gave_count % small_every == small_every - 1) return small_bytes;
    return buf_bytes;
  endfunction

  // Whether a returned buffer is given again or retired
  function automatic bit buffer_wanted(logic [39:0] buffer);
    return buffer_bytes[buffer] == buf_bytes || (small_every != 0 && buffer_bytes[buffer] == small_bytes);
  endfunction

  // Take a buffer back from the block, and keep it for a later descriptor if it is still wanted
  function automatic void return_buffer(logic [39:0] buffer);
    if (!with_block.exists(buffer)) return;
    with_block.delete(buffer);
    if (buffer_wanted(buffer)) free_buffers.push_back(buffer);
  endfunction

  function automatic logic [39:0] slot_addr(logic [15:0] number);
    return ring_base + 40'(32 * (int'(number) % ring_size));
  endfunction

  // Host software
  // The tasks are static methods of a class, because a module task is
  // inlined into its caller, which would give one coroutine for the whole
  // scenario. Each method stays a function of its own and compiles quickly.
  class host;

    // Wait, collecting lines meanwhile
    static task automatic wait_cycles(int unsigned count);
      repeat (count) begin
        @(posedge clk);
        service();
      end
    endtask

    // Read a register every period cycles until one of its bits has a level
    // The time-out message ends with the register name and gets its value appended.
    static task automatic poll_bit(logic [17:0] addr, int unsigned index, bit level, int unsigned period,
                                   longint unsigned limit, bit serve, string message,
                                   output logic [31:0] value, output bit reached);
      longint unsigned start;
      reached = 0;
      start = cycle;
      do begin
        if (serve) wait_cycles(period);
        else repeat (period) @(posedge clk);
        u_apb.read(addr, value);
        if (cycle - start > limit) begin
          tb_error($sformatf("%s %h", message, value));
          return;
        end
      end while (value[index] != level);
      reached = 1;
    endtask

    // Serve the host for one cycle of a wait that began at start, and fail it when too long
    static task automatic wait_step(longint unsigned start, string what, output bit late);
      @(posedge clk);
      service();
      late = cycle - start > IdleTimeout;
      if (late) tb_error(what);
    endtask

    // Wait for the HV rise of the next firing, collecting lines meanwhile
    static task automatic wait_firing(string purpose, output bit seen);
      longint unsigned last_rise;
      longint unsigned start;
      bit late;
      seen = 0;
      last_rise = hv_rise_cycle;
      start = cycle;
      while (hv_rise_cycle == last_rise) begin
        wait_step(start, $sformatf("no firing seen %s", purpose), late);
        if (late) return;
      end
      seen = 1;
    endtask

    // Give one descriptor to the block with a free buffer
    static task automatic give_descriptor(logic [15:0] number);
      logic [39:0] slot;
      logic [39:0] buffer;
      slot = slot_addr(number);

      // Take a kept buffer of the wanted capacity, or a new one
      buffer = '0;
      foreach (free_buffers[i]) begin
        if (buffer_bytes[free_buffers[i]] == wanted_bytes()) begin
          buffer = free_buffers[i];
          free_buffers.delete(i);
          break;
        end
      end
      if (buffer == '0) begin
        buffer = buffer_addr(next_buffer);
        buffer_bytes[buffer] = wanted_bytes();
        next_buffer++;
      end
      gave_count++;
      with_block[buffer] = 1;
      u_mem.fill(buffer, (buffer_bytes[buffer] + 15) / 16 * 16, BufferPoison);
      u_mem.write32(slot + 0, buffer[31:0]);
      u_mem.write32(slot + 4, {24'h0, buffer[39:32]});
      u_mem.write32(slot + 8, buffer_bytes[buffer]);
      u_mem.write32(slot + 12, 32'h0);
      u_mem.write32(slot + 16, 32'h0);
      u_mem.write32(slot + 20, 32'h0);
      u_mem.write32(slot + 24, 32'h0);
      u_mem.write32(slot + 28, 32'h0);
    endtask

    // Build the ring from slot 0 with new buffers and hand over every slot
    static task automatic build_ring();
      int unsigned first;
      next_desc = 0;
      produced = 0;
      free_buffers.delete();
      with_block.delete();
      first = next_buffer;
      ring_done_seen = 0;
      for (int unsigned i = 0; i < ring_size; i++) begin
        give_descriptor(produced);
        produced++;
      end
      ring_valid = 1;
      u_mem.watch_addr.delete();
      for (int unsigned i = first; i < next_buffer; i++) begin
        u_mem.watch_addr.push_back(buffer_addr(i) + 40'(line_bytes) - 40'd16);
      end
    endtask

    // Check one published descriptor and log it
    // Take a firing and beam once per epoch, whether published or handed back,
    // and log the descriptor
    static function automatic void claim_line(string record, string what, logic [15:0] number,
                                              logic [31:0] desc[8]);
      string key;
      string text;
      key = $sformatf("%0d:%0d:%0d", epoch, desc[4], desc[6][17:16]);
      if (seen_line.exists(key)) begin
        tb_error($sformatf("%s %0d: firing %0d beam %0d taken twice", what, number, desc[4],
                           desc[6][17:16]));
      end
      seen_line[key] = 1;
      if (desc[4] < firing_min) firing_min = desc[4];
      text = $sformatf("%s %0d", record, number);
      for (int i = 0; i < 8; i++) text = {text, $sformatf(" %08h", desc[i])};
      $fdisplay(lines_fd, "%s", text);
    endfunction

    static task automatic take_line(logic [15:0] number);
      logic [39:0] slot;
      logic [39:0] buffer;
      logic [31:0] desc[8];
      int unsigned count;
      int unsigned sample_bytes;
      int unsigned bytes;
      int unsigned capacity;
      string text;
      slot = slot_addr(number);
      for (int i = 0; i < 8; i++) desc[i] = u_mem.read32(slot + 40'(4 * i));
      buffer = {desc[1][7:0], desc[0]};
      capacity = with_block.exists(buffer) ? buffer_bytes[buffer] : buf_bytes;
      last_line_cycle = cycle;

      // Check the header against the buffer given
      count = desc[7][15:0];
      sample_bytes = (desc[6][29:28] == 2'd0) ? 2 : 4;
      bytes = (count * sample_bytes + 15) / 16 * 16;
      if (!with_block.exists(buffer) || desc[1][31:8] != 0) begin
        tb_error($sformatf("descriptor %0d: buffer %h%h is not one the block holds", number, desc[1],
                           desc[0]));
      end
      if (desc[2] != bytes) begin
        tb_error($sformatf("descriptor %0d: %0d bytes written, %0d samples of %0d bytes need %0d",
                           number, desc[2], count, sample_bytes, bytes));
      end
      if (desc[2] > capacity) begin
        tb_error($sformatf("descriptor %0d: %0d bytes above capacity %0d", number, desc[2], capacity));
      end
      if (desc[3][31:5] != 0 || desc[3][4:0] == 0 || desc[3][4:0] > 16 || desc[6][19] != 0 ||
          desc[7][30:22] != 0) begin
        tb_error($sformatf("descriptor %0d: reserved bits set (%h %h %h)", number, desc[3], desc[6],
                           desc[7]));
      end
      if (count == 0) tb_error($sformatf("descriptor %0d: zero sample count", number));
      for (int unsigned b = count * sample_bytes; b < bytes; b += 2) begin
        logic [31:0] word;
        word = u_mem.read32(buffer + 40'(b & ~3));
        if (word[(b&2)*8+:16] != 0) begin
          tb_error($sformatf("descriptor %0d: padding at byte %0d is %h", number, b,
                             word[(b&2)*8+:16]));
        end
      end

      // Check that no line comes twice, and log the line and its data
      claim_line("LINE", "descriptor", number, desc);
      text = "DATA";
      for (int unsigned i = 0; i < desc[2] / 4 && i < capacity / 4; i++) begin
        text = {text, $sformatf(" %08h", u_mem.read32(buffer + 40'(4 * i)))};
      end
      $fdisplay(lines_fd, "%s", text);
      if (drop_watch) begin
        logic [31:0] drops;
        u_apb.read(RegDropCompound, drops);
        $fdisplay(lines_fd, "DROPS %0d %0d %0d", number, drops, cycle);
      end
      return_buffer(buffer);
      line_done_owed = 1;
      published++;
      published_epoch++;
    endtask

    // Check a buffer handed back for a line that it could not hold, and log it
    static task automatic take_handback(logic [15:0] number);
      logic [39:0] slot;
      logic [39:0] buffer;
      logic [31:0] desc[8];
      int unsigned count;
      int unsigned bytes;
      string text;
      slot = slot_addr(number);
      for (int i = 0; i < 8; i++) desc[i] = u_mem.read32(slot + 40'(4 * i));
      buffer = {desc[1][7:0], desc[0]};
      last_line_cycle = cycle;

      // The buffer given, too small for the line that the words name
      count = desc[7][15:0];
      bytes = (count * ((desc[6][29:28] == 2'd0) ? 2 : 4) + 15) / 16 * 16;
      if (!with_block.exists(buffer) || desc[1][31:8] != 0 || desc[0][3:0] != 0) begin
        tb_error($sformatf("hand-back %0d: buffer %h%h is not one the block holds", number, desc[1],
                           desc[0]));
      end else if (bytes <= buffer_bytes[buffer]) begin
        tb_error($sformatf("hand-back %0d: buffer of %0d bytes handed back for a line of %0d bytes",
                           number, buffer_bytes[buffer], bytes));
      end
      if (desc[3] != 0 || desc[6][19] != 0 || desc[7][30:24] != 0 || count == 0) begin
        tb_error($sformatf("hand-back %0d: word 3 %h, word 6 %h, word 7 %h", number, desc[3], desc[6],
                           desc[7]));
      end

      // The line was dropped at its start, so nothing was written into the buffer
      if (with_block.exists(buffer)) begin
        for (int unsigned i = 0; i < buffer_bytes[buffer]; i += 4) begin
          if (u_mem.read32(buffer + 40'(i)) != BufferPoison) begin
            tb_error($sformatf("hand-back %0d: byte %0d of buffer %h was written", number, i, buffer));
            break;
          end
        end
      end

      // A line is handed back once and never also published
      claim_line("HANDBACK", "hand-back", number, desc);
      return_buffer(buffer);
      handed_back++;
      handed_back_epoch++;
      check_handback_irq(number);
    endtask

    // Expect no LINE_DONE from a hand-back, then clear the event
    // The check waits until no descriptor transfer is open, and it is skipped
    // when a line taken since the last clear or a later write-back may have
    // raised the event. A write-back that starts inside the check makes the
    // final LINE_DONE check unsure, because the clear may have taken its event.
    static task automatic check_handback_irq(logic [15:0] number);
      logic [31:0] events;
      longint unsigned start;
      int unsigned writes;
      start = cycle;
      while (u_mem.descriptor_outstanding() != 0 && cycle - start < 100) @(posedge clk);
      writes = u_mem.descriptor_writes;
      u_apb.read(RegIrqStatus, events);
      if (u_mem.read32(slot_addr(number + 16'd1) + 28) [DescDone]) return;
      if (events[IrqLineDone] && !line_done_owed && u_mem.descriptor_outstanding() == 0) begin
        tb_error($sformatf("hand-back %0d raised LINE_DONE, IRQ_STATUS %h", number, events));
      end
      u_apb.write(RegIrqStatus, 32'h1 << IrqLineDone);
      line_done_owed = 0;
      if (u_mem.descriptor_writes != writes) line_done_unsure = 1;
    endtask

    // Take every descriptor written back in order, a line or a hand-back
    static task automatic take_descriptor(logic [15:0] number);
      if (u_mem.read32(slot_addr(number) + 8) == 0) take_handback(number);
      else take_line(number);
    endtask

    // Print the registers that tell why no line comes
    static task automatic dump_state();
      logic [31:0] value;
      tb_info($sformatf("no line for %0d cycles: host took %0d, gave %0d, host memory %0d write and %0d read bursts, %0d open",
                        cycle - last_line_cycle, next_desc, produced, u_mem.write_bursts,
                        u_mem.read_bursts, u_mem.write_outstanding() + u_mem.read_outstanding()));
      foreach (DumpRegs[i]) begin
        u_apb.read(DumpRegs[i], value);
        tb_info($sformatf("  register %h reads %h", DumpRegs[i], value));
      end
    endtask

    // Collect published lines and return their buffers
    static task automatic service();
      logic [31:0] status;
      bit gave;
      gave = 0;
      // A descriptor written before a reset is not taken as published after it
      while (ring_valid && u_mem.read32(slot_addr(next_desc) + 28) [DescDone]) begin
        // With the guard, a descriptor counts only once RING_DONE has passed it
        if (done_guard && next_desc == ring_done_seen) begin
          if (cycle - ring_done_read < 16) break;
          u_apb.read(RegRingDone, status);
          ring_done_seen = status[15:0];
          ring_done_read = cycle;
          if (next_desc == ring_done_seen) break;
        end
        take_descriptor(next_desc);
        next_desc++;
        if (host_lag != 0) begin
          repeat (host_lag) @(posedge clk);
        end
        give_descriptor(produced);
        produced++;
        gave = 1;
      end
      if (gave) u_apb.write(RegRingProd, {16'h0, produced});

      // Dump the state once when lines stop coming
      if (running && !dumped && cycle - last_line_cycle > dump_after) begin
        dumped = 1;
        dump_state();
      end

      // Watch for a halted line writer
      if (cycle - last_halt_poll >= HaltPollPeriod && running) begin
        last_halt_poll = cycle;
        u_apb.read(RegDmaStatus, status);
        if (status[DmaHalted] && !halt_seen) begin
          halt_seen = 1;
          tb_info($sformatf("DMA halted, status %h", status));
          if (!expect_halt) tb_error("DMA halted with no error injected");
        end
      end
    endtask

    // Write one bank through the APB windows
    static task automatic load_by_apb(int unsigned index);
      logic [63:0] words[$];
      read_hex(image_path[index], 32, words);
      image_words[index] = words.size();
      tb_info($sformatf("loading image %0d by APB, %0d words", index, words.size()));
      foreach (words[i]) begin
        u_apb.write(ImageWindowBase + 18'(4 * i), words[i][31:0]);
        if (i % 16 == 15) service();
      end
      read_hex(list_path[index], 64, words);
      list_entries[index] = words.size();
      foreach (words[i]) begin
        u_apb.write(ListWindowBase + 18'(8 * i), words[i][31:0]);
        u_apb.write(ListWindowBase + 18'(8 * i + 4), words[i][63:32]);
        if (i % 8 == 7) service();
      end
    endtask

    // Place a bank in host memory and point the fetch at it
    static task automatic prepare_fetch(int unsigned index);
      logic [39:0] image_addr;
      logic [39:0] list_addr;
      image_addr = ImageHostBase + TableStride * 40'(index);
      list_addr = ListHostBase + TableStride * 40'(index);
      image_words[index] = u_mem.load_hex(image_path[index], image_addr, 32);
      list_entries[index] = u_mem.load_hex(list_path[index], list_addr, 64);
      if (int'(index) == fetch_error_image) begin
        u_mem.set_fetch_error(image_addr, image_addr + 40'(4 * image_words[index]));
      end
      tb_info($sformatf("image %0d in host memory, %0d words and %0d entries", index,
                        image_words[index], list_entries[index]));
      u_apb.write(RegCommitImageAddrLo, image_addr[31:0]);
      u_apb.write(RegCommitImageAddrHi, {24'h0, image_addr[39:32]});
      u_apb.write(RegCommitImageWords, image_words[index]);
      u_apb.write(RegCommitListAddrLo, list_addr[31:0]);
      u_apb.write(RegCommitListAddrHi, {24'h0, list_addr[39:32]});
      u_apb.write(RegCommitListEntries, list_entries[index]);
    endtask

    // Load a bank and stage its commit, leaving only the COMMIT write
    static task automatic prepare_commit(int unsigned index, bit fetch);
      if (index >= num_images) begin
        tb_error($sformatf("image %0d not given", index));
        return;
      end
      if (fetch) prepare_fetch(index);
      else load_by_apb(index);
    endtask

    static task automatic issue_commit(int unsigned index, bit fetch);
      logic [31:0] result;
      bit refused;
      u_apb.read(RegCommitResult, result);
      commit_count_before = result[31:24];
      commit_open_tag = image_tag[index] & 8'hFF;
      commit_open_index = index;
      u_apb.write_status(RegCommit, {16'h0, 8'(commit_open_tag), 5'h0, image_group[index], fetch, fetch},
                         refused);
      if (refused) tb_error($sformatf("COMMIT of tag %0d refused", commit_open_tag));
      commit_open = !refused;
      commits_issued++;
      if (commit_open && running && commit_watch) begin
        $fdisplay(commits_fd, "ISSUE %0d %0d", commit_open_tag, cycle);
        watch_start();
        watch_read(result);
      end
      if (fetch) tb_info($sformatf("commit tag %0d of image %0d issued with fetch", commit_open_tag, index));
      else tb_info($sformatf("commit tag %0d of image %0d issued", commit_open_tag, index));
    endtask

    // Post the commit result once it is there
    static task automatic poll_commit(output bit finished);
      logic [31:0] result;
      logic [31:0] status;
      int unsigned index;
      finished = 0;
      if (!commit_open) return;
      u_apb.read(RegCommitResult, result);
      if (!result[ResultValid] || result[31:24] == commit_count_before) return;
      if (watch_on) watch_read(status);
      else u_apb.read(RegStatus, status);
      if (result[7:0] != commit_open_tag[7:0]) begin
        tb_error($sformatf("commit result tag %0d, issued %0d", result[7:0], commit_open_tag));
      end
      $fdisplay(lines_fd, "COMMIT %0d %0d %0d", result[7:0], result[15:8], status[StatusActiveBank]);
      tb_info($sformatf("commit tag %0d: code %0d, active bank %0d", result[7:0], result[15:8],
                        status[StatusActiveBank]));
      index = commit_open_index;
      if (index < MaxImages && expect_code_given[index] && result[15:8] != expect_code[index]) begin
        tb_error($sformatf("commit tag %0d: code %0d, the case expects %0d", result[7:0],
                           result[15:8], expect_code[index]));
      end
      if (result[15:8] == 0 && (!status[StatusBankValid] || status[StatusHoldoff])) begin
        tb_error($sformatf("passed commit left status %h", status));
      end
      if (8'(result[31:24] - commit_count_before) != 8'd1) begin
        tb_error($sformatf("%0d commands completed since tag %0d was issued, its result was not seen",
                           8'(result[31:24] - commit_count_before), commit_open_tag));
      end
      if (watch_on) begin
        $fdisplay(commits_fd, "RESULT %0d %0d %0d %0d", result[7:0], result[15:8], cycle,
                  status[StatusActiveBank]);
      end

      // Leave the active bank untouched on a fail
      if (result[15:8] != 0) begin
        logic [31:0] events;
        u_apb.read(RegIrqStatus, events);
        if (!events[IrqCommitFail]) tb_error($sformatf("IRQ_STATUS %h lacks COMMIT_FAIL", events));
        if (watch_on && watch_bank_known &&
            (status[StatusActiveBank] != watch_bank || !status[StatusBankValid])) begin
          tb_error($sformatf("failed commit tag %0d left STATUS %h, active bank was %0d",
                             result[7:0], status, watch_bank));
        end
      end
      watch_on = 0;
      commit_open = 0;
      finished = 1;

      // Follow the waiting command next
      if (queued_open) begin
        queued_open = 0;
        commit_open = 1;
        commit_open_tag = queued_tag;
        commit_open_index = queued_index;
        commit_count_before = result[31:24];
        if (running && commit_watch) watch_start();
      end
    endtask

    // Start following a commit written while running
    static task automatic watch_start();
      watch_on = 1;
      watch_bank_known = 0;
      watch_pending_seen = 0;
      watch_swap_seen = 0;
      watch_last_result = cycle;
    endtask

    // Read STATUS once and log the pass and the swap as the host sees them
    // A record gives the start of the last read that did not show the event and
    // the end of the first read that did, so the event lies between the two.
    static task automatic watch_read(output logic [31:0] status);
      longint unsigned start;
      start = cycle;
      u_apb.read(RegStatus, status);
      if (!watch_bank_known) begin
        watch_bank = status[StatusActiveBank];
        watch_bank_known = 1;
      end else begin
        if (!watch_pending_seen && (status[StatusSwapPending] || status[StatusActiveBank] != watch_bank))
        begin
          $fdisplay(commits_fd, "PENDING %0d %0d %0d", commit_open_tag, watch_prev_start, cycle);
          watch_pending_seen = 1;
        end
        if (!watch_swap_seen && status[StatusActiveBank] != watch_bank) begin
          $fdisplay(commits_fd, "SWAP %0d %0d %0d %0d", commit_open_tag, watch_prev_start, cycle,
                    status[StatusActiveBank]);
          watch_swap_seen = 1;
        end
      end
      watch_prev_start = start;
    endtask

    static task automatic watch_commit(output bit finished);
      logic [31:0] status;
      finished = 0;
      watch_read(status);
      if (watch_swap_seen || cycle - watch_last_result >= 64) begin
        watch_last_result = cycle;
        poll_commit(finished);
      end
    endtask

    static task automatic wait_commit();
      bit finished;
      longint unsigned start;
      start = cycle;
      do begin
        if (watch_on) begin
          @(posedge clk);
          service();
          watch_commit(finished);
        end else begin
          wait_cycles(16);
          poll_commit(finished);
        end
        if (cycle - start > ResultTimeout) begin
          tb_error("commit result not posted");
          commit_open = 0;
          watch_on = 0;
          break;
        end
      end while (!finished);
    endtask

    // Compare irq_o with the enabled status in a quiet moment
    static task automatic check_irq(int unsigned must_set, int unsigned must_clear);
      logic [31:0] first;
      logic [31:0] second;
      bit done;
      done = 0;
      for (int attempt = 0; attempt < 4 && !done; attempt++) begin
        u_apb.read(RegIrqStatus, first);
        repeat (4) @(posedge clk);
        u_apb.read(RegIrqStatus, second);
        if (first == second) begin
          done = 1;
          if (irq_sampled !== |(second[IrqBits-1:0] & irq_enable[IrqBits-1:0])) begin
            tb_error($sformatf("irq_o %b with IRQ_STATUS %h and IRQ_ENABLE %h", irq_sampled, second,
                               irq_enable));
          end
          if ((second & must_set) != must_set) begin
            tb_error($sformatf("IRQ_STATUS %h lacks %h", second, must_set));
          end
          if ((second & must_clear) != 0) begin
            tb_error($sformatf("IRQ_STATUS %h has %h set", second, second & must_clear));
          end
        end
      end
      if (!done) tb_error("IRQ_STATUS never settled, irq_o not checked");
    endtask

    // Clear the interrupt events and check that irq_o follows
    static task automatic clear_irq(int unsigned events);
      logic [31:0] status;
      u_apb.write(RegIrqStatus, events);
      if (events[IrqLineDone]) line_done_owed = 0;
      repeat (4) @(posedge clk);
      u_apb.read(RegIrqStatus, status);
      if ((status & events & ((1 << IrqLineDone) | (1 << IrqCommitDone) | (1 << IrqCommitFail))) != 0)
      begin
        tb_error($sformatf("IRQ_STATUS %h after clearing %h", status, events));
      end
      check_irq(0, 0);
    endtask

    // Checks that need no model, right after reset
    static task automatic check_after_reset(bit first_time);
      logic [31:0] value;
      int unsigned refused;
      u_apb.read(RegId, value);
      if (value != IdValue) tb_error($sformatf("ID reads %h", value));
      u_apb.read(RegBuild, value);
      if (value[7:0] != 8'(Cfg.NumChannels) || value[15:8] != 8'(Cfg.NumLanes) ||
          value[19:16] != 4'(Cfg.NumBeams) || value[31:24] != 8'(Cfg.NumRxProfiles)) begin
        tb_error($sformatf("BUILD reads %h", value));
      end
      u_apb.read(RegStatus, value);
      if (value[StatusRunning] || value[StatusBankValid] || !value[StatusHoldoff] ||
          value[StatusActiveBank] || value[23:16] != probe_id) begin
        tb_error($sformatf("STATUS after reset reads %h", value));
      end
      u_apb.read(RegRingDone, value);
      if (value != 0) tb_error($sformatf("RING_DONE after reset reads %h", value));
      u_apb.read(RegLinesPublished, value);
      if (value != 0) tb_error($sformatf("LINES_PUBLISHED after reset reads %h", value));
      u_apb.read(RegDmaStatus, value);
      if (!value[DmaIdle] || value[DmaHalted]) tb_error($sformatf("DMA_STATUS after reset reads %h", value));
      if (!first_time) return;

      // Refusals: RUN in holdoff, an unlisted address, beyond the image RAM if the window reaches it
      u_apb.write_refused(RegCtrl, 32'h1 << CtrlRun);
      u_apb.read_refused(18'h000FC);
      u_apb.write_refused(18'h001FC, 32'h0);
      refused = 3;
      if (4 * Cfg.ImageWords < 32'h10000) begin
        u_apb.read_refused(ImageWindowBase + 18'(4 * Cfg.ImageWords));
        refused++;
      end
      u_apb.read(RegRefusedCount, value);
      if (value != refused) tb_error($sformatf("REFUSED_COUNT reads %0d after %0d refusals", value, refused));
      u_apb.write(RegRefusedCount, 32'h0);
      u_apb.read(RegRefusedCount, value);
      if (value != 0) tb_error($sformatf("REFUSED_COUNT reads %0d after clearing", value));
      u_apb.read(RegStatus, value);
      if (value[StatusRunning]) tb_error("refused RUN started the sequencer");

      // Strobes on a read-write register
      u_apb.write(RegCommitImageAddrLo, 32'h1234_5670);
      u_apb.write(RegCommitImageAddrLo, 32'hABCD_EF00, 4'b0101);
      u_apb.read(RegCommitImageAddrLo, value);
      if (value != 32'h12CD_5600) tb_error($sformatf("strobed write gives %h", value));
    endtask

    // Expect no interrupt event at all in the first accesses after a release
    static task automatic check_irq_released();
      logic [31:0] value;
      u_apb.read(RegIrqStatus, value);
      if (value != 0) begin
        tb_error($sformatf("IRQ_STATUS reads %h %0d cycles after the release, probe ID %h unchanged",
                           value, cycle - release_cycle, probe_id));
      end
    endtask

    // Change the probe once the block has been reset, and expect the HOLDOFF event
    static task automatic holdoff_probe();
      logic [31:0] value;
      bit seen;
      wait_cycles(64);
      check_irq(0, 32'h1 << IrqHoldoff);
      @(negedge clk);
      probe_id = probe_new;
      tb_info($sformatf("probe ID changed from %h to %h after the reset", probe_reset, probe_new));
      poll_bit(RegIrqStatus, IrqHoldoff, 1, 4, 256, 0, "no HOLDOFF event after the probe change, IRQ_STATUS",
               value, seen);
      if (!seen) return;
      repeat (2) @(posedge clk);
      if (irq_sampled !== 1'b1) tb_error($sformatf("irq_o %b with IRQ_STATUS %h and IRQ_ENABLE %h",
                                                   irq_sampled, value, irq_enable));
      u_apb.read(RegStatus, value);
      if (!value[StatusHoldoff] || value[23:16] != probe_new) begin
        tb_error($sformatf("STATUS %h after the probe change to %h", value, probe_new));
      end
      check_irq(32'h1 << IrqHoldoff, 0);
    endtask

    // Reset the block and the host memory together
    static task automatic reset_block(bit planned);
      logic [31:0] value;
      int unsigned waiting;
      longint unsigned start;
      #(HalfPeriod / 2);
      reset_held = 1;
      rst_n = 1'b0;
      tx_quiet = 1;
      ring_valid = 0;
      if (planned) tb_info("planned reset asserted");
      else tb_info("reset asserted under traffic");
      repeat (reset_length) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
      reset_held = 0;
      release_cycle = cycle;
      release_watch = 1;
      holdoff_irq_seen = 0;
      $fdisplay(commits_fd, "RELEASE %0d", cycle);
      u_afe.clear_marked();
      waiting = 0;
      for (int lane = 0; lane < Cfg.NumLanes; lane++) waiting += lane_req[lane].tvalid;

      // Write and read back in the first cycle after reset
      u_apb.write(RegIrqEnable, irq_enable);
      u_apb.read(RegIrqEnable, value);
      if (value != irq_enable) tb_error($sformatf("IRQ_ENABLE reads %h after writing %h", value, irq_enable));
      u_apb.read(RegId, value);
      if (value != IdValue) tb_error($sformatf("first access after reset reads ID %h", value));
      if (holdoff_check) check_irq_released();

      // Lane words offered at the release wait for TREADY
      start = cycle;
      while (release_watch && cycle - start < 64) @(posedge clk);
      if (release_watch) tb_error("no TREADY within 64 cycles of the release");
      else tb_info($sformatf("reset released: %0d of %0d lanes offering a word, first TREADY %0d cycles later",
                             waiting, Cfg.NumLanes, ready_cycle - release_cycle));
      epoch++;
      published_epoch = 0;
      handed_back_epoch = 0;
      line_done_owed = 0;
      firing_min = '1;
      running = 0;
      halt_seen = 0;
      commit_open = 0;
      queued_open = 0;
      watch_on = 0;
    endtask

    // Wait for lock and log it
    static task automatic log_lock();
      logic [31:0] value;
      bit locked;
      int marker;
      poll_bit(RegRxStatus, RxLocked, 1, 32, LockTimeout, 1, "receiver not locked, RX_STATUS", value,
               locked);
      u_apb.read(RegRxLockIndex, value);
      marker = u_afe.aligning_marker();
      for (int lane = 0; lane < Cfg.NumLanes; lane++) begin
        tb_info($sformatf("lane %0d: %0d words sent, skew %0d cycles, first marked sample %0d",
                          lane, u_afe.words_sent[lane], u_afe.lane_skew(lane), u_afe.first_marked[lane]));
      end
      if (marker < 0) tb_error("no marked group accepted on every lane");
      else u_afe.set_alignment(longint'(value), longint'(marker));
      $fdisplay(lines_fd, "LOCK %0d %0d", value, marker);
      tb_info($sformatf("locked at index %0d, AFE sample %0d", value, marker));
    endtask

    // Give the ring and start the DMA
    static task automatic start_dma();
      u_apb.write(RegDmaCtrl, 32'h0);
      build_ring();
      u_mem.set_ring(ring_base, 32 * ring_size);
      u_apb.write(RegRingBaseLo, ring_base[31:0]);
      u_apb.write(RegRingBaseHi, {24'h0, ring_base[39:32]});
      u_apb.write(RegRingSizeLog2, ring_log2);
      u_apb.write(RegRingProd, {16'h0, produced});
      u_apb.write(RegDmaCtrl, 32'h1 << DmaEnable);
    endtask

    // Restart a halted line writer, and rebuild the ring from slot 0 once the restart has taken effect
    static task automatic restart_dma();
      logic [31:0] value;
      bit settled;
      ring_valid = 0;
      u_apb.write(RegDmaCtrl, (32'h1 << DmaEnable) | (32'h1 << DmaRestart));
      poll_bit(RegDmaStatus, DmaRestarting, 0, 8, IdleTimeout, 1,
               "restart never took effect, DMA_STATUS", value, settled);
      if (value[DmaHalted]) tb_error($sformatf("DMA_STATUS %h after restart", value));
      u_apb.read(RegRingDone, value);
      if (value[15:0] != 0) tb_error($sformatf("RING_DONE %h after restart", value));
      u_mem.set_stale(buf_base, buffer_addr(next_buffer));
      epoch++;
      build_ring();
      u_apb.write(RegRingProd, {16'h0, produced});
      last_line_cycle = cycle;
      dumped = 0;
      tb_info("DMA restarted");
    endtask

    // Restart the DMA while the W beats of a descriptor write-back are held
    // With hold_restart=wait the host rebuilds the ring once RESTARTING reads 0.
    // With at_once it rebuilds right after the restart write, as a host that
    // ignores RESTARTING would, and only RING_DONE tells it which slots hold lines.
    static task automatic restart_in_hold();
      logic [31:0] value;
      bit restarting_held;
      longint unsigned start;
      int unsigned first_new;
      hold_done = 1;
      tb_info($sformatf("write-back to slot %0d held, restarting the DMA",
                        (u_mem.hold_addr - ring_base) / 32));
      ring_valid = 0;
      u_apb.write(RegDmaCtrl, (32'h1 << DmaEnable) | (32'h1 << DmaRestart));
      restarting_held = 0;
      first_new = next_buffer;

      // Rebuild at once, with the held beats still to come
      if (hold_restart == "at_once") begin
        epoch++;
        build_ring();
        u_apb.write(RegRingProd, {16'h0, produced});
        hold_rebuilt = cycle;
        done_guard = 1;
        if (!u_mem.holding()) tb_error("held write-back landed before the ring was rebuilt");
        else tb_info($sformatf("ring rebuilt and RING_PROD written, held beats due in %0d cycles",
                               u_mem.hold_start + u_mem.hold_cycles - cycle));
      end

      // Follow RESTARTING until the restart takes effect
      start = cycle;
      do begin
        u_apb.read(RegDmaStatus, value);
        if (value[DmaRestarting] && u_mem.holding()) restarting_held = 1;
        if (cycle - start > IdleTimeout) begin
          tb_error($sformatf("RESTARTING still set %0d cycles after the restart, DMA_STATUS %h",
                             cycle - start, value));
          break;
        end
        if (value[DmaRestarting]) wait_cycles(4);
      end while (value[DmaRestarting]);
      tb_info($sformatf("RESTARTING read 0 %0d cycles after the restart write", cycle - start));
      if (!restarting_held) tb_error("DMA_STATUS never showed RESTARTING while the held W beats waited");
      if (!u_mem.hold_retired) tb_error("RESTARTING read 0 with the held write-back still in flight");

      if (hold_restart == "wait") begin
        if (u_mem.descriptor_outstanding() != 0) begin
          tb_error($sformatf("RESTARTING read 0 with %0d descriptor transfers open in host memory",
                             u_mem.descriptor_outstanding()));
        end

        // Take what landed in the old ring before the restart took effect
        ring_valid = 1;
        while (next_desc != produced && u_mem.read32(slot_addr(next_desc) + 28) [DescDone]) begin
          take_descriptor(next_desc);
          next_desc++;
        end
        u_apb.read(RegRingDone, value);
        if (value[15:0] != 0) tb_error($sformatf("RING_DONE %h after restart", value));
        u_mem.set_stale(buf_base, buffer_addr(next_buffer));
        epoch++;
        build_ring();
        u_apb.write(RegRingProd, {16'h0, produced});
        tb_info("ring rebuilt after RESTARTING read 0");
      end else begin
        u_mem.set_stale(buf_base, buffer_addr(first_new));
      end
      last_line_cycle = cycle;
      dumped = 0;
    endtask

    // Check the halt on the stale slot of the rebuilt ring, then restart as the specification asks
    static task automatic recover_done_fetched();
      logic [31:0] value;
      int unsigned held_slot;
      hold_recovered = 1;
      held_slot = (u_mem.hold_addr - ring_base) / 32;
      u_apb.read(RegDmaStatus, value);
      tb_info($sformatf("DMA halted on the rebuilt ring, DMA_STATUS %h", value));
      if (!value[DmaHalted] || !value[DmaDoneFetched]) begin
        tb_error($sformatf("DMA_STATUS %h lacks HALTED or DONE_FETCHED", value));
      end
      check_irq(32'h1 << IrqDmaHalt, 0);
      u_apb.read(RegRingFetch, value);
      if (value[15:0] != 16'(held_slot)) begin
        tb_error($sformatf("RING_FETCH %0d at the halt, the stale descriptor sits in slot %0d", value[15:0],
                           held_slot));
      end
      u_apb.read(RegRingDone, value);
      if (value[15:0] > 16'(held_slot)) tb_error($sformatf("RING_DONE %0d past the stale slot", value[15:0]));
      clear_irq(32'h1 << IrqDmaHalt);
      restart_dma();
      done_guard = 0;
      expect_halt = 0;
      halt_seen = 0;
    endtask

    // Stop the sequencer and wait until every line is out
    static task automatic stop_and_settle();
      logic [31:0] value;
      logic [15:0] done_before;
      longint unsigned start;
      bit stopped;
      u_apb.write(RegCtrl, 32'h1 << CtrlStop);
      poll_bit(RegStatus, StatusRunning, 0, 64, IdleTimeout, 1,
               "sequencer still running after STOP, STATUS", value, stopped);
      running = 0;

      // Wait for DMA idle with no new line for a while
      start = cycle;
      do begin
        done_before = next_desc;
        wait_cycles(2000);
        u_apb.read(RegDmaStatus, value);
        if (cycle - start > IdleTimeout) begin
          tb_error($sformatf("DMA not idle after STOP, DMA_STATUS %h", value));
          break;
        end
      end while (!value[DmaIdle] || next_desc != done_before);
      tb_info($sformatf("stopped, %0d lines published", published));
    endtask

    // Write the counters and cross-check them with the host view
    static task automatic log_counters();
      logic [31:0] nobuf;
      logic [31:0] overflow;
      logic [31:0] bresp;
      logic [31:0] halted;
      logic [31:0] size;
      logic [31:0] lines;
      logic [31:0] done;
      logic [31:0] firing;
      logic [31:0] lane_errors;
      logic [31:0] compound;
      logic [31:0] cmp_sat;
      logic [31:0] sticky;
      logic [31:0] fetch;
      logic [31:0] prod;
      int unsigned expected;
      if (hold_restart == "at_once" && u_mem.hold_landed && u_mem.hold_landed_cycle >= hold_rebuilt) begin
        published_unseen = 1;
        tb_info("the held write-back landed in the rebuilt ring");
      end
      u_apb.read(RegDropNobuf, nobuf);
      u_apb.read(RegDropOverflow, overflow);
      u_apb.read(RegDropBresp, bresp);
      u_apb.read(RegDropHalted, halted);
      u_apb.read(RegDropSize, size);
      u_apb.read(RegLinesPublished, lines);
      u_apb.read(RegRingDone, done);
      u_apb.read(RegFiringCount, firing);
      u_apb.read(RegDropCompound, compound);
      u_apb.read(RegCmpSatCount, cmp_sat);
      u_apb.read(RegSticky, sticky);
      $fdisplay(lines_fd, "COUNTERS nobuf=%0d overflow=%0d bresp=%0d halted=%0d size=%0d published=%0d compound=%0d cmp_sat=%0d firing=%0d sticky=%0d unseen=%0d",
                nobuf, overflow, bresp, halted, size, lines, compound, cmp_sat, firing, sticky,
                published_unseen);
      tb_info($sformatf("counters: nobuf %0d overflow %0d bresp %0d halted %0d size %0d published %0d",
                        nobuf, overflow, bresp, halted, size, lines));
      // A line written back into a slot that the host had given again is not seen by the host
      if (lines != published_epoch && lines != published_epoch + published_unseen) begin
        tb_error($sformatf("LINES_PUBLISHED %0d, host saw %0d since reset", lines, published_epoch));
      end
      if (done[15:0] != next_desc) begin
        tb_error($sformatf("RING_DONE %0d, host took %0d", done[15:0], next_desc));
      end
      if (size != handed_back_epoch) begin
        tb_error($sformatf("DROP_SIZE %0d, host took %0d hand-backs since reset", size, handed_back_epoch));
      end

      // Every buffer given is back with the host or still with the block
      u_apb.read(RegRingFetch, fetch);
      u_apb.read(RegRingProd, prod);
      tb_info($sformatf("ring: %0d descriptors given, %0d taken back (%0d hand-backs in all), RING_FETCH %0d, %0d buffers with the block",
                        produced, next_desc, handed_back, fetch[15:0], with_block.size()));
      if (prod[15:0] != produced) begin
        tb_error($sformatf("RING_PROD reads %0d, host gave %0d", prod[15:0], produced));
      end
      if (16'(fetch[15:0] - done[15:0]) > 16'(produced - done[15:0])) begin
        tb_error($sformatf("RING_FETCH %0d outside RING_DONE %0d to RING_PROD %0d", fetch[15:0],
                           done[15:0], produced));
      end
      if (with_block.size() != int'(16'(produced - next_desc))) begin
        tb_error($sformatf("%0d buffers with the block, %0d descriptors given and not written back",
                           with_block.size(), 16'(produced - next_desc)));
      end
      u_apb.read(RegLaneErrorCount, lane_errors);
      tb_info($sformatf("lane errors %0d", lane_errors));
      if (arg_str("fault", "none") == "none" && lane_errors != 0) begin
        tb_error($sformatf("%0d lane errors with no lane fault injected", lane_errors));
      end
      if (arg_str("fault", "none") != "none" && lane_errors == 0) begin
        tb_error("lane fault injected but no lane error counted");
      end
      if (arg_int("expect_overflow", 0) != 0 && overflow == 0) begin
        tb_error("no line was dropped for overflow");
      end
      if (arg_int("expect_drops", 0) == 0 && nobuf + overflow + bresp + halted + size != 0 &&
          !expect_halt && arg_int("expect_overflow", 0) == 0) begin
        tb_error("lines were dropped in a case that expects none");
      end
      if (check_total) begin
        if (published_epoch == 0) begin
          tb_error("line total not checked: nothing published");
        end else begin
          expected = (firing - firing_min + 1) * beams_per_firing;
          if (lines + nobuf + overflow + bresp + halted + size != expected) begin
            tb_error($sformatf("published and dropped lines %0d, firings %0d to %0d give %0d",
                               lines + nobuf + overflow + bresp + halted + size, firing_min, firing,
                               expected));
          end
        end
      end
    endtask

    // Planned reset: STOP, drain, IDLE, then reset
    static task automatic drain_and_reset();
      logic [31:0] value;
      logic [31:0] status;
      bit idle;
      u_apb.write(RegDmaCtrl, (32'h1 << DmaEnable) | (32'h1 << DmaDrain));
      poll_bit(RegDmaStatus, DmaIdle, 1, 16, IdleTimeout, 0, "DMA not idle after drain, DMA_STATUS",
               value, idle);
      u_apb.read(RegStatus, status);
      if (!status[StatusDmaIdle]) tb_error($sformatf("STATUS %h lacks DMA_IDLE", status));
      if (u_mem.write_outstanding() != 0 || u_mem.read_outstanding() != 0) begin
        tb_error($sformatf("DMA idle with %0d writes and %0d reads outstanding in host memory",
                           u_mem.write_outstanding(), u_mem.read_outstanding()));
      end
      tb_info("drained and idle, resetting");
      reset_block(1);
      check_after_reset(0);
    endtask

    // Check the transmit registers against the limits port
    static task automatic check_tx_registers();
      logic [31:0] value;
      u_apb.read(RegTxLimits, value);
      if (value != {safe_limits.duty_block_log2, safe_limits.duty_blocks, 2'b00, safe_limits.hv_max,
                    safe_limits.burst_max}) begin
        tb_error($sformatf("TX_LIMITS reads %h", value));
      end
      u_apb.read(RegTxDutyMax, value);
      if (value != {8'h0, safe_limits.duty_max}) tb_error($sformatf("TX_DUTY_MAX reads %h", value));
      u_apb.read(RegTxWatchdogTimeout, value);
      if (value != {8'h0, safe_limits.watchdog_timeout}) begin
        tb_error($sformatf("TX_WATCHDOG_TIMEOUT reads %h", value));
      end
      u_apb.read(RegTxCtrl, value);
      if (value != 0) tb_error($sformatf("TX_CTRL reads %h before the first write", value));
      u_apb.read(RegTxStatus, value);
      if (value != 0) tb_error($sformatf("TX_STATUS reads %h before any transmit", value));

      // Clear with no fault latched, which does nothing
      u_apb.write(RegTxClear, TxClearKey);
      u_apb.read(RegTxStatus, value);
      if (value != 0) tb_error($sformatf("TX_STATUS reads %h after a clear with no fault", value));
    endtask

    // Wait for the start of a burst, so that the firing's line is still in progress
    static task automatic wait_burst();
      longint unsigned start;
      bit late;
      start = cycle;
      while (pulser_any) begin
        wait_step(start, "pulser outputs never return to clamp", late);
        if (late) return;
      end
      while (!pulser_any) begin
        wait_step(start, "no burst on any pulser output", late);
        if (late) return;
      end
    endtask

    // Wait until the sequencer has stopped by itself
    static task automatic wait_stopped();
      logic [31:0] value;
      bit stopped;
      poll_bit(RegStatus, StatusRunning, 0, 64, IdleTimeout, 1, "sequencer still running, STATUS",
               value, stopped);
      if (!stopped) return;
      tb_info($sformatf("sequencer stopped, %0d lines published", published));
    endtask

    // Wait for a transmit fault with one cause and check the status bits
    static task automatic wait_fault(int unsigned cause, output bit latched);
      logic [31:0] value;
      poll_bit(RegTxStatus, TxFault, 1, 16, IdleTimeout, 1, "no transmit fault, TX_STATUS", value,
               latched);
      if (!latched) return;
      tb_info($sformatf("transmit fault latched, TX_STATUS %h", value));
      if (value[4:0] != 5'(1 << cause)) begin
        tb_error($sformatf("TX_STATUS %h, expected cause bit %0d alone", value, cause));
      end
      u_apb.read(RegStatus, value);
      if (!value[StatusTxFault]) tb_error($sformatf("STATUS %h lacks TX_FAULT", value));
      u_apb.read(RegIrqStatus, value);
      if (!value[IrqTxFault]) tb_error($sformatf("IRQ_STATUS %h lacks TX_FAULT", value));
    endtask

    // Let the watchdog run out in a burst, then refuse and accept the clear
    static task automatic watchdog_fault();
      logic [31:0] value;
      bit latched;
      wait_burst();
      u_apb.write(RegTxKick, TxKickKey);
      kicking = 0;
      tb_info("last kick written in a burst");
      wait_fault(TxCauseWatchdog, latched);
      if (!latched) return;

      // Refuse RUN, the clear and wrong keys while the violation persists
      u_apb.write_refused(RegCtrl, 32'h1 << CtrlRun);
      u_apb.write_refused(RegTxClear, TxClearKey);
      u_apb.write_refused(RegTxClear, ~TxClearKey);
      u_apb.write_refused(RegTxKick, ~TxKickKey);
      u_apb.read(RegTxStatus, value);
      if (!value[TxFault] || !value[TxViolation]) begin
        tb_error($sformatf("TX_STATUS %h after refused writes", value));
      end
      wait_stopped();

      // Kick, so that nothing persists, then clear
      u_apb.write(RegTxKick, TxKickKey);
      u_apb.read(RegTxStatus, value);
      if (value[TxViolation]) tb_error($sformatf("TX_STATUS %h after the kick", value));
      u_apb.write(RegTxClear, TxClearKey);
      u_apb.read(RegTxStatus, value);
      if (value != 0) tb_error($sformatf("TX_STATUS %h after the clear", value));
      u_apb.write(RegTxCtrl, 32'h0);
      tb_info("fault cleared and transmit disabled");
    endtask

    // Force the transmit codes and the HV level at the safety unit's inputs
    // Only the reduced testbench forces them, because Verilator reads a net
    // that is forced anywhere through its force table in every cycle, which
    // slows the full build, and no full-build case forces.
    static task automatic force_codes();
`ifdef SZB_REDUCED
      force u_dut.tx_code = forced_codes;
`else
      tb_error("only the reduced testbench can force the transmit codes");
`endif
    endtask

    static task automatic force_hv();
`ifdef SZB_REDUCED
      force u_dut.tx_hv = forced_hv;
`else
      tb_error("only the reduced testbench can force the HV level");
`endif
    endtask

    // Release the forced transmit codes, and the HV level if it was forced
    static task automatic release_force(bit with_hv);
      @(negedge clk);
`ifdef SZB_REDUCED
      release u_dut.tx_code;
      if (with_hv) release u_dut.tx_hv;
`endif
      force_active = 0;
      u_trace.note($sformatf("RELEASE %0d", cycle + 1));
    endtask

    // Check that the fault outlives the released violation
    static task automatic check_released(int unsigned cause);
      logic [31:0] value;
      wait_cycles(16);
      u_apb.read(RegTxStatus, value);
      if (value[TxViolation] || !value[TxFault] || value[4:0] != 5'(1 << cause)) begin
        tb_error($sformatf("TX_STATUS %h after the release", value));
      end
    endtask

    // Clear a latched fault and its interrupt event, and check that both go
    static task automatic clear_tx_fault();
      logic [31:0] value;
      u_apb.write(RegTxClear, TxClearKey);
      u_apb.read(RegTxStatus, value);
      if (value != 0) tb_error($sformatf("TX_STATUS %h after the clear", value));
      u_apb.read(RegStatus, value);
      if (value[StatusTxFault]) tb_error($sformatf("STATUS %h keeps TX_FAULT after the clear", value));
      u_apb.write(RegIrqStatus, 32'h1 << IrqTxFault);
      repeat (4) @(posedge clk);
      if (irq_sampled !== 1'b0 && (irq_enable & ~(32'h1 << IrqTxFault)) == 0) begin
        tb_error("irq_o high after TX_FAULT was cleared");
      end
    endtask

    // Force bursts in successive firings until DUTY trips, then clear and run again
    // Each firing gets one forced burst of force_length pulse cycles, under
    // burst_max and before the next announcement, so only the duty bound can
    // stop the pattern. The force is held after the trip to keep the violation.
    static task automatic duty_fault();
      logic [31:0] value;
      bit seen;
      int unsigned bursts;
      bit latched;
      if (!irq_enable[IrqTxFault] || force_length == 0 || force_length >= safe_limits.burst_max) begin
        tb_error($sformatf("duty_restart needs TX_FAULT in irq_enable and force_length from 1 to %0d",
                           safe_limits.burst_max - 1));
        return;
      end
      for (int channel = 0; channel < Cfg.NumChannels; channel++) forced_codes[channel] = 2'b01;
      bursts = 0;
      while (!irq) begin
        if (bursts == MaxDutyBursts) begin
          tb_error($sformatf("no DUTY fault after %0d forced bursts", bursts));
          release_force(0);
          return;
        end

        // Wait for the HV rise of the next firing
        wait_firing("for the forced duty pattern", seen);
        if (!seen) return;
        wait_cycles(force_offset);

        // Drive every channel at +HV for one burst
        @(negedge clk);
        force_codes();
        u_trace.note($sformatf("FORCE %0d - %h", cycle + 1, forced_codes));
        bursts++;
        repeat (force_length) @(posedge clk);
        if (irq) break;
        release_force(0);
      end
      tb_info($sformatf("irq_o high in forced burst %0d of %0d pulse cycles", bursts, force_length));

      // Latched cause, duty estimate and refused writes while the force holds
      wait_fault(TxCauseDuty, latched);
      if (!latched) return;
      u_apb.read(RegTxStatus, value);
      if (!value[TxViolation]) tb_error($sformatf("TX_STATUS %h lacks VIOLATION while forced", value));
      u_apb.read(RegTxDutyUsed, value);
      tb_info($sformatf("TX_DUTY_USED %0d in the violation, duty_max %0d", value[23:0], safe_limits.duty_max));
      if (value[23:0] < safe_limits.duty_max) tb_error("duty estimate below duty_max in a DUTY violation");
      u_apb.write_refused(RegTxClear, TxClearKey);
      u_apb.write_refused(RegCtrl, 32'h1 << CtrlRun);
      u_apb.read(RegTxStatus, value);
      if (value[4:0] != 5'(1 << TxCauseDuty) || !value[TxFault] || !value[TxViolation]) begin
        tb_error($sformatf("TX_STATUS %h after the refused clear", value));
      end

      // Release, then clear once the sequencer has stopped
      release_force(0);
      check_released(TxCauseDuty);
      wait_stopped();
      running = 0;
      clear_tx_fault();
      tb_info("DUTY fault cleared");

      // Run again, the first boundary waits for the duty window
      u_apb.write(RegCtrl, 32'h1 << CtrlRun);
      running = 1;
      last_line_cycle = cycle;
      u_apb.read(RegStatus, value);
      if (!value[StatusRunning]) tb_error($sformatf("STATUS %h lacks RUNNING after RUN", value));
      tb_info("RUN written after the clear");
    endtask

    // Change the probe in a burst and wait for the holdoff to stop the sequencer
    static task automatic probe_change();
      logic [31:0] value;
      bit held;
      wait_burst();
      repeat (probe_delay) @(posedge clk);
      @(negedge clk);
      probe_id = probe_new;
      tb_info($sformatf("probe ID changed to %0d in a burst", probe_new));
      poll_bit(RegStatus, StatusHoldoff, 1, 16, IdleTimeout, 1,
               "no holdoff after the probe change, STATUS", value, held);
      if (!held) return;
      if (value[23:16] != probe_new) tb_error($sformatf("STATUS %h, probe ID %0d", value, probe_new));
      u_apb.read(RegIrqStatus, value);
      if (!value[IrqHoldoff]) tb_error($sformatf("IRQ_STATUS %h lacks HOLDOFF", value));
      wait_stopped();
      u_apb.write_refused(RegCtrl, 32'h1 << CtrlRun);
      u_apb.write(RegTxCtrl, 32'h0);
      kicking = 0;
    endtask

    // Wait for the first firing with HV level sync_hv after one with another
    // level, and time the commit from its start
    // The commit is written early by the validation time of the first commit,
    // so that its pass falls sync_offset cycles after the HV rise.
    static task automatic wait_sync();
      longint unsigned seen;
      longint unsigned start;
      longint unsigned target;
      bit late;
      seen = hv_rise_cycle;
      start = cycle;
      while (hv_rise_cycle == seen || hv_rise_level != 2'(sync_hv) ||
             hv_rise_before == 2'(sync_hv)) begin
        wait_step(start, $sformatf("no firing with HV level %0d", sync_hv), late);
        if (late) return;
      end
      target = hv_rise_cycle + sync_offset - commit_cycles;
      tb_info($sformatf("HV level %0d at cycle %0d, commit due at cycle %0d", sync_hv,
                        hv_rise_cycle, target));
      if (target < cycle) tb_error("commit due before the HV rise was seen");
      while (cycle < target) begin
        @(posedge clk);
        if (target - cycle > 64) service();
      end
    endtask

    // Log the cycle at which the pass leaves the swap pending
    static task automatic log_pending();
      logic [31:0] value;
      logic [31:0] result;
      longint unsigned start;
      start = cycle;
      do begin
        if (watch_on) watch_read(value);
        else u_apb.read(RegStatus, value);
        u_apb.read(RegCommitResult, result);
        if (cycle - start > ResultTimeout) begin
          tb_error("swap never pending after the commit");
          return;
        end
      end while (!value[StatusSwapPending] && result[31:24] == commit_count_before);
      u_trace.note($sformatf("PENDING %0d %0d", cycle, value[StatusSwapPending]));
      if (value[StatusSwapPending]) begin
        tb_info($sformatf("swap pending at cycle %0d, %0d cycles after the commit", cycle, cycle - start));
      end else begin
        tb_info($sformatf("commit finished at cycle %0d, %0d cycles after it was written", cycle,
                          cycle - start));
      end
    endtask

    // Queue a command behind a failing one while running
    // Image 1 fails validation and image 2 waits behind it, so both fetches are
    // taken from the fetch registers at their own COMMIT writes.
    static task automatic reject_and_queue();
      logic [31:0] value;
      logic [31:0] full_before;
      bit refused;
      if (num_images < 3 || load_mode != "fetch") begin
        tb_error("queue_reject needs three images loaded by fetch");
        return;
      end
      issue_commit(1, 1);
      prepare_fetch(2);
      u_apb.write_status(RegCommit, {16'h0, 8'(image_tag[2]), 6'h0, 2'b11}, refused);
      if (refused) begin
        tb_error($sformatf("COMMIT of tag %0d refused behind tag %0d", image_tag[2], commit_open_tag));
        return;
      end
      queued_open = 1;
      queued_tag = image_tag[2] & 8'hFF;
      queued_index = 2;
      commits_issued++;
      $fdisplay(commits_fd, "ISSUE %0d %0d", queued_tag, cycle);
      tb_info($sformatf("commit tag %0d of image 2 queued behind tag %0d", queued_tag, commit_open_tag));
      u_apb.read(RegStatus, value);
      if (!value[StatusCommitBusy] || !value[StatusCommitWaiting]) begin
        tb_error($sformatf("STATUS %h with one command executing and one waiting", value));
      end

      // A third command finds both places taken
      u_apb.read(RegCommitFullCount, full_before);
      u_apb.write_refused(RegCommit, {16'h0, 8'hEE, 6'h0, 2'b11});
      u_apb.read(RegCommitFullCount, value);
      if (value != full_before + 1) begin
        tb_error($sformatf("COMMIT_FULL_COUNT %0d after a refused COMMIT, was %0d", value, full_before));
      end
    endtask

    // Reset with every port busy: lanes, an APB access, a table fetch, line writes and a burst
    static task automatic reset_in_traffic();
      longint unsigned start;
      bit seen;
      bit cut_error;
      bit cut_done;
      bit late;

      // Start a table fetch at a firing start, so that it overlaps the burst and the line writes
      wait_firing("before the reset", seen);
      prepare_fetch(0);
      issue_commit(0, 1);
      start = cycle;
      while (!(pulser_any && u_mem.read_outstanding() != 0 && u_mem.write_outstanding() != 0)) begin
        wait_step(start, "no moment with a burst, a table fetch and line writes in flight", late);
        if (late) break;
      end
      tb_info($sformatf("in flight at cycle %0d: %0d pulser outputs driving, %0d reads and %0d writes open in host memory",
                        cycle, $countones(pulser), u_mem.read_outstanding(), u_mem.write_outstanding()));

      // Hold an APB read in its access phase and reset under it
      cut_done = 0;
      fork
        begin
          logic [31:0] data;
          u_apb.transfer(RegStatus, 1'b0, '0, '0, data, cut_error);
          cut_done = 1;
        end
      join_none
      do @(posedge clk); while (!(apb_req.psel && apb_req.penable));
      if (apb_rsp.pready) tb_error("APB read completed before the reset could cut it");
      tb_info("APB read in its access phase, asserting reset");
      reset_block(0);
      if (!cut_done || !cut_error) tb_error("APB read in progress at the reset was not ended with an error");
    endtask

    // Force the transmit beamformer's outputs over a limit and check the clamp
    // The force reaches the inputs of the safety unit only, from the testbench.
    static task automatic forced_fault();
      logic [31:0] value;
      bit seen;
      int unsigned cause;
      bit latched;
      cause = force_fault == "burst" ? 0 : force_fault == "hv" ? 2 : force_fault == "code" ? 3 : 5;
      if (cause == 5) begin
        tb_error($sformatf("force_fault %s unknown", force_fault));
        return;
      end
      if (cause == 2 && safe_limits.hv_max == 2'd3) begin
        tb_error("an HV level over the limit needs hv_max below 3");
        return;
      end

      // Start in a firing, after its HV window
      wait_firing("for the forced fault", seen);
      if (!seen) return;
      wait_cycles(force_offset);

      // Select the HV level ahead of the pulses, as a pulser needs
      @(negedge clk);
      if (cause == 2) begin
        forced_hv = safe_limits.hv_max;
        force_hv();
        u_trace.note($sformatf("FORCE %0d %h -", cycle + 1, forced_hv));
        repeat (4) @(negedge clk);
      end

      // Drive every channel at +HV, then cross the limit
      for (int channel = 0; channel < Cfg.NumChannels; channel++) forced_codes[channel] = 2'b01;
      force_codes();
      force_start = cycle + 1;
      force_violation = 0;
      force_drive = 0;
      force_clamp = 0;
      force_irq = 0;
      force_pulses = 0;
      force_active = 1;
      u_trace.note($sformatf("FORCE %0d %s %h", cycle + 1, cause == 2 ? $sformatf("%h", forced_hv) : "-",
                             forced_codes));
      tb_info($sformatf("forcing every transmit code to 01 from cycle %0d", force_start));
      if (cause == 0) begin
        force_violation = force_start + safe_limits.burst_max;
      end else begin
        repeat (force_lead) @(negedge clk);
        if (cause == 2) begin
          forced_hv = safe_limits.hv_max + 2'd1;
          u_trace.note($sformatf("FORCE %0d %h %h", cycle + 1, forced_hv, forced_codes));
        end else begin
          forced_codes[0] = 2'b11;
          u_trace.note($sformatf("FORCE %0d - %h", cycle + 1, forced_codes));
        end
        force_violation = cycle + 1;
      end
      tb_info($sformatf("%s violation due in cycle %0d", force_fault, force_violation));

      // Clamp within the requirement's 4 cycles
      while (cycle < force_violation + 64 && force_clamp == 0) @(posedge clk);
      if (force_clamp == 0) begin
        tb_error($sformatf("outputs not at clamp 64 cycles after the %s violation", force_fault));
      end else begin
        $display("clamp: cause=%s violation=%0d clamp=%0d latency=%0d limit=4 first_drive=%0d pulse_cycles=%0d",
                 force_fault, force_violation, force_clamp, force_clamp - force_violation,
                 force_drive == 0 ? -1 : longint'(force_drive - force_start), force_pulses);
        if (force_clamp - force_violation > 4) begin
          tb_error($sformatf("clamp %0d cycles after the %s violation, the limit is 4",
                             force_clamp - force_violation, force_fault));
        end
        if (force_pulses != (cause == 0 ? safe_limits.burst_max : force_lead)) begin
          tb_error($sformatf("%0d pulse cycles driven before the clamp, expected %0d", force_pulses,
                             cause == 0 ? safe_limits.burst_max : force_lead));
        end
      end

      // Latched cause, status and interrupt while the violation persists
      wait_fault(cause, latched);
      if (!latched) return;
      if (!irq) tb_error("irq_o low with TX_FAULT set and enabled");
      else tb_info($sformatf("irq_o high %0d cycles after the violation", force_irq - force_violation));
      u_apb.read(RegTxStatus, value);
      if (!value[TxViolation]) tb_error($sformatf("TX_STATUS %h lacks VIOLATION while forced", value));
      u_apb.write_refused(RegTxClear, TxClearKey);
      u_apb.write_refused(RegTxClear, ~TxClearKey);
      u_apb.write_refused(RegCtrl, 32'h1 << CtrlRun);
      u_apb.read(RegTxStatus, value);
      if (value[4:0] != 5'(1 << cause) || !value[TxFault]) begin
        tb_error($sformatf("TX_STATUS %h after the refused clears", value));
      end

      // Release, refuse a wrong key, then clear
      release_force(cause == 2);
      check_released(cause);

      // The latched fault stops the sequencer at the next boundary, whether it
      // is cleared before that boundary or after it
      if (!force_clear_early) wait_stopped();
      u_apb.write_refused(RegTxClear, 32'h0);
      clear_tx_fault();
      if (force_clear_early) wait_stopped();
      u_apb.write(RegTxCtrl, 32'h0);
      tb_info($sformatf("%s fault cleared and transmit disabled", force_fault));
    endtask

    // Run again after a fault or a holdoff stopped the sequencer
    // A non-negative index first commits that image, which a probe change needs.
    static task automatic resume_run(int index);
      logic [31:0] value;
      wait_stopped();
      running = 0;
      if (index >= 0) begin
        prepare_commit(index, load_mode == "fetch");
        issue_commit(index, load_mode == "fetch");
        wait_commit();
        u_apb.read(RegStatus, value);
        if (value[StatusHoldoff]) tb_error($sformatf("holdoff still set after the commit, STATUS %h", value));
      end
      if (tx_enable) begin
        u_apb.write(RegTxCtrl, 32'h1 << TxEnable);
        kicking = kick_period != 0;
      end
      u_apb.write(RegCtrl, 32'h1 << CtrlRun);
      running = 1;
      last_line_cycle = cycle;
      tb_info("RUN written after the stop");
    endtask

    // Bring the block up and run one session until the line target
    static task automatic run_session(bit first_time);
      bit finished;
      logic [31:0] value;
      bit fetch;
      fetch = (load_mode == "fetch");

      check_after_reset(first_time);
      u_apb.write(RegIrqEnable, irq_enable);
      if ($test$plusargs("rx_ctrl")) u_apb.write(RegRxCtrl, 32'(arg_hex("rx_ctrl", 0)));
      log_lock();

      // Load and commit the first image
      prepare_commit(0, fetch);
      commit_cycles = cycle;
      issue_commit(0, fetch);
      wait_commit();
      commit_cycles = cycle - commit_cycles;
      if (first_time) begin
        check_irq(32'h1 << IrqCommitDone, (32'h1 << IrqLineDone) | (32'(holdoff_check) << IrqHoldoff));
        clear_irq(32'h1FF);
      end

      // Enable transmit before the first firing
      if (tx_enable) begin
        if (first_time) check_tx_registers();
        tx_quiet = 0;
        u_apb.write(RegTxCtrl, 32'h1 << TxEnable);
        kicking = kick_period != 0;
        tb_info($sformatf("transmit enabled, kick every %0d cycles", kick_period));
      end

      // Start the DMA and the sequencer
      start_dma();
      u_apb.read(RegFiringCount, value);
      u_apb.write(RegCtrl, 32'h1 << CtrlRun);
      running = 1;
      last_line_cycle = cycle;
      last_halt_poll = cycle;
      tb_info("RUN written");

      // Serve the scenario until the line target
      while (published < lines_target) begin
        @(posedge clk);
        service();

        if (commits_running < commit_repeat && num_images > commits_running + 1 && !expect_halt &&
            !commit_open &&
            ((commit2_after_lines != 0 &&
              published >= commit2_after_lines + commits_running * commit_every) ||
             (commit2_cycle != 0 && commits_running == 0 && cycle >= commit2_cycle))) begin
          commits_running++;
          prepare_commit(commits_running, fetch);
          if (commit2_on_line_end) begin
            u_mem.watch_hit = 0;
            u_mem.watch_enable = 1;
            while (!u_mem.watch_hit) begin
              @(posedge clk);
              service();
            end
            u_mem.watch_enable = 0;
            repeat (line_end_delay) @(posedge clk);
            tb_info($sformatf("line end seen at cycle %0d", u_mem.watch_cycle));
          end
          if (sync_hv != 0) wait_sync();
          if (queue_reject) reject_and_queue();
          else issue_commit(commits_running, fetch);
          if (sync_hv != 0) log_pending();

          // Give buffers sized for the new list from now on
          if (buf_bytes_after != 0) begin
            buf_bytes = buf_bytes_after;
            tb_info($sformatf("giving buffers of %0d bytes from now on", buf_bytes));
          end
        end
        if (commit_open && watch_on) watch_commit(finished);
        else if (commit_open && cycle % 64 == 0) poll_commit(finished);

        if (!stall_done && stall_after_lines != 0 && published >= stall_after_lines) begin
          stall_done = 1;
          u_mem.start_stall(stall_length);
        end

        if (!stop_done && stop_after_lines != 0 && published >= stop_after_lines) begin
          stop_done = 1;
          stop_and_settle();
          wait_cycles(restart_gap);
          u_apb.write(RegCtrl, 32'h1 << CtrlRun);
          running = 1;
          tb_info("RUN written again");
          if (duty_restart) duty_fault();
        end

        if (!reset_done && reset_after_lines != 0 && published >= reset_after_lines) begin
          reset_done = 1;
          if (reset_mode == "ports") begin
            reset_in_traffic();
          end else begin
            while (!(axi_req.w_valid && axi_rsp.w_ready)) @(posedge clk);
            repeat (reset_delay) @(posedge clk);
            reset_block(0);
          end
          return;
        end
        if (!tx_event_done && force_after_lines != 0 && published >= force_after_lines) begin
          tx_event_done = 1;
          forced_fault();
          if (resume_image == -2) break;
          resume_run(resume_image);
        end

        if (!tx_event_done && watchdog_after_lines != 0 && published >= watchdog_after_lines) begin
          tx_event_done = 1;
          watchdog_fault();
          break;
        end
        if (!tx_event_done && probe_after_lines != 0 && published >= probe_after_lines) begin
          tx_event_done = 1;
          probe_change();
          if (resume_image == -2) break;
          resume_run(resume_image);
        end

        if (hold_restart != "" && !hold_done && u_mem.hold_active) restart_in_hold();
        if (hold_restart == "at_once" && hold_done && halt_seen && !hold_recovered) recover_done_fetched();

        if (halt_seen && halt_recover) begin
          halt_recover = 0;
          check_irq(32'h1 << IrqDmaHalt, 0);
          u_apb.read(RegStatus, value);
          if (!value[StatusDmaHalted]) tb_error($sformatf("STATUS %h lacks DMA_HALTED", value));
          prepare_commit(halt_image, 1);
          issue_commit(halt_image, 1);
          wait_commit();
          restart_dma();
        end
      end
      if (commit_open) wait_commit();
    endtask
  endclass

  // Read RX_STATUS through an injected lane fault and expect the lanes to show it
  // The reads start 16 samples before the fault and end 256 samples after it,
  // longer than the two marker periods that a resynchronization or a
  // realignment may take.
  initial begin
    int unsigned period;
    string expect_state;
    longint unsigned first;
    longint unsigned last;
    logic [31:0] value;
    logic [31:0] previous;
    bit unlocked_seen;
    bit out_of_sync_seen;
    period = arg_int("rx_status_watch", 0);
    expect_state = arg_str("rx_status_expect", "");
    if (period != 0) begin
      wait (u_afe.started);
      first = u_afe.base_cycle + longint'(szb_pkg::SlotsPerFrame) * longint'(u_afe.fault_sample - 16);
      last = u_afe.base_cycle +
             longint'(szb_pkg::SlotsPerFrame) * longint'(u_afe.fault_sample + u_afe.fault_len + 256);
      while (u_afe.cycle < first) @(posedge clk);
      tb_info($sformatf("reading RX_STATUS every %0d cycles around the lane fault", period));
      unlocked_seen = 0;
      out_of_sync_seen = 0;
      previous = 32'hFFFF_FFFF;
      while (u_afe.cycle < last) begin
        u_apb.read(RegRxStatus, value);
        if (value != previous) tb_info($sformatf("RX_STATUS %h", value));
        previous = value;
        if (!value[RxLocked]) unlocked_seen = 1;
        else if (value[31:16] != 16'((1 << Cfg.NumLanes) - 1)) out_of_sync_seen = 1;
        repeat (period) @(posedge clk);
      end

      // Check what the fault must show
      case (expect_state)
        "unlocked": if (!unlocked_seen) tb_error("RX_STATUS never showed the receiver unlocked");
        "out_of_sync": begin
          if (!out_of_sync_seen) tb_error("RX_STATUS never showed a lane out of sync");
          if (unlocked_seen) tb_error("RX_STATUS showed the receiver unlocked for a fault of one lane");
        end
        default: tb_error($sformatf("rx_status_expect %s unknown", expect_state));
      endcase
    end
  end

  // Kick the watchdog while the scenario asks for it
  initial begin
    kicking = 0;
    forever begin
      @(posedge clk);
      if (kicking && kick_period != 0 && cycle % kick_period == 0) u_apb.write(RegTxKick, TxKickKey);
    end
  end


  initial begin
    string name;
    logic [31:0] first_id;

    // Fall from high so that the first reset is an edge for random initial state
    rst_n = 1'b1;
    #(HalfPeriod / 4);
    rst_n = 1'b0;
    lines_fd = 0;
    error_count = 0;
    seed = arg_int("seed", 1);
    run_dir = arg_str("run_dir", ".");
    load_mode = arg_str("load", "apb");
    lines_target = arg_int("lines", 4);
    ring_log2 = arg_int("ring_log2", 4);
    ring_size = 1 << ring_log2;
    buf_bytes = arg_int("buf_bytes", 4096);
    buf_bytes_after = arg_int("buf_bytes_after", 0);
    small_every = arg_int("small_every", 0);
    small_bytes = arg_int("small_bytes", 64);
    buf_stride = (buf_bytes + 15) / 16 * 16;
    if (buf_bytes_after > buf_stride) buf_stride = (buf_bytes_after + 15) / 16 * 16;
    buf_stride += 48;
    hold_restart = arg_str("hold_restart", "");
    done_guard = 0;
    next_buffer = 0;
    gave_count = 0;
    handed_back = 0;
    handed_back_epoch = 0;
    published_unseen = 0;
    ring_done_seen = 0;
    ring_done_read = 0;
    hold_done = 0;
    hold_recovered = 0;
    line_done_owed = 0;
    line_done_unsure = 0;
    ring_base = 40'(arg_hex("ring_base", 40'h80_0000_1000));
    buf_base = 40'(arg_hex("buf_base", 40'h80_1000_0000));
    irq_enable = arg_int("irq_enable", (1 << IrqCommitDone) | (1 << IrqCommitFail) |
                         (1 << IrqLineDone) | (1 << IrqDmaHalt));
    commit2_after_lines = arg_int("commit2_after_lines", 0);
    commit2_cycle = arg_int("commit2_cycle", 0);
    commit2_on_line_end = arg_int("commit2_on_line_end", 0) != 0;
    line_bytes = arg_int("line_bytes", 16);
    line_end_delay = arg_int("line_end_delay", 0);
    stop_after_lines = arg_int("stop_after_lines", 0);
    restart_gap = arg_int("restart_gap", 100);
    reset_after_lines = arg_int("reset_after_lines", 0);
    reset_delay = arg_int("reset_delay", 0);
    reset_length = arg_int("reset_length", 4);
    stall_after_lines = arg_int("stall_after_lines", 0);
    stall_length = arg_int("stall_length", 0);
    halt_recover = arg_int("halt_recover", 0) != 0;
    halt_image = arg_int("halt_image", 1);
    expect_halt = arg_int("error_descriptor", 0) != 0 || arg_int("error_descriptor_fetch", 0) != 0 ||
                  arg_hex("error_high", 0) != 0 || arg_str("hold_restart", "") == "at_once";
    fetch_error_image = arg_int("fetch_error_image", -1);
    drain_reset = arg_int("drain_reset", 0) != 0;
    check_total = arg_int("check_total", 0) != 0;
    beams_per_firing = arg_int("beams_per_firing", 1);
    host_lag = arg_int("host_lag", 0);
    dump_after = arg_int("dump_after", 100_000);
    tx_enable = arg_int("tx_enable", 0) != 0;
    sync_hv = arg_int("sync_hv", 0);
    duty_restart = arg_int("duty_restart", 0) != 0;
    sync_offset = arg_int("sync_offset", 0);
    commit_cycles = 0;
    kick_period = arg_int("kick_period", 0);
    watchdog_after_lines = arg_int("watchdog_after_lines", 0);
    probe_after_lines = arg_int("probe_after_lines", 0);
    probe_delay = arg_int("probe_delay", 0);
    force_fault = arg_str("force_fault", "none");
    force_after_lines = arg_int("force_after_lines", 0);
    force_offset = arg_int("force_offset", 200);
    force_lead = arg_int("force_lead", 20);
    force_length = arg_int("force_length", 0);
    force_clear_early = arg_int("force_clear_early", 0) != 0;
    queue_reject = arg_int("queue_reject", 0) != 0;
    holdoff_check = arg_int("holdoff_check", 0) != 0;
    commit_watch = arg_int("commit_watch", 1) != 0;
    reset_mode = arg_str("reset_mode", "write");
    commit_repeat = arg_int("commit_repeat", 1);
    commit_every = arg_int("commit_every", 0);
    drop_watch = arg_int("drop_watch", 0) != 0;
    resume_image = arg_int("resume_image", -2);
    tx_event_done = 0;
    last_line_cycle = 0;
    dumped = 0;
    num_images = 0;
    for (int i = 0; i < MaxImages; i++) begin
      image_path[i] = arg_str($sformatf("image%0d", i), "");
      list_path[i] = arg_str($sformatf("list%0d", i), "");
      if (image_path[i] != "" && num_images == i) num_images = i + 1;
      name = $sformatf("expect_code%0d", i);
      expect_code_given[i] = $test$plusargs(name);
      expect_code[i] = arg_int(name, 0);
      image_tag[i] = arg_int($sformatf("tag%0d", i), i + 1);
      image_group[i] = arg_int($sformatf("group%0d", i), 0) != 0;
    end
    next_desc = 0;
    produced = 0;
    published = 0;
    published_epoch = 0;
    commits_issued = 0;
    commit_open = 0;
    commits_running = 0;
    stop_done = 0;
    reset_done = 0;
    stall_done = 0;
    halt_seen = 0;
    running = 0;
    firing_min = '1;
    epoch = 0;
    queued_open = 0;
    watch_on = 0;

    // Static inputs
    safe_limits.burst_max = 16'(arg_hex("safe_burst_max", 16'hFFFF));
    safe_limits.duty_block_log2 = 8'(arg_hex("safe_duty_block_log2", 8'd10));
    safe_limits.duty_blocks = 4'(arg_hex("safe_duty_blocks", 4'd8));
    safe_limits.duty_max = 24'(arg_hex("safe_duty_max", 24'hFF_FFFF));
    safe_limits.hv_max = 2'(arg_hex("safe_hv_max", 2'd3));
    safe_limits.watchdog_timeout = 24'(arg_hex("safe_watchdog_timeout", 24'hFF_FFFF));
    probe_id = 8'(arg_hex("probe_id", 0));
    probe_new = 8'(arg_hex("probe_new", 0));

    // Take the probe and the first line's size from the first image, as its author knows them
    if (num_images != 0) begin
      logic [63:0] words[$];
      logic [63:0] entries[$];
      int unsigned profile_base;
      read_hex(image_path[0], 32, words);
      read_hex(list_path[0], 64, entries);
      if (!$test$plusargs("probe_id") && words.size() > 1) probe_id = words[1][7:0];
      if (!$test$plusargs("line_bytes") && entries.size() != 0) begin
        profile_base = szb_pkg::rx_base(Cfg) + szb_pkg::RxProfileWords * int'(entries[0][15:8]);
        if (profile_base + 2 < words.size()) begin
          line_bytes = (int'(words[profile_base+1][31:16]) *
                        ((words[profile_base+2][17:16] == 2'd0) ? 2 : 4) + 15) / 16 * 16;
        end
      end
    end

    probe_reset = probe_id;
    if (holdoff_check && (irq_enable != 1 << IrqHoldoff || !drain_reset || probe_new == probe_id)) begin
      tb_error("holdoff_check needs irq_enable of HOLDOFF alone, drain_reset and a new probe ID");
    end

    // Open the logs
    lines_fd  = open_log("lines.txt");
    if (!u_trace.open({run_dir, "/pulser.txt"})) begin
      tb_error($sformatf("cannot write %s/pulser.txt", run_dir));
      finish_run();
    end
    commits_fd = open_log("commits.txt");
    if (num_images == 0) tb_error("no +image0 given");
    tb_info($sformatf("testbench: %0d channels, %0d lanes, load %s, %0d lines, seed %0d",
                      Cfg.NumChannels, Cfg.NumLanes, load_mode, lines_target, seed));

    // Reset and the first access in the cycle after it
    repeat (reset_length + 4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    release_cycle = cycle;
    $fdisplay(commits_fd, "RELEASE %0d", cycle);
    u_apb.read(RegId, first_id);
    if (first_id != IdValue) tb_error($sformatf("first access after reset reads ID %h", first_id));
    if (holdoff_check) host::check_irq_released();

    // Run, then run again after a reset under traffic
    host::run_session(1);
    if (reset_done) host::run_session(0);
    host::stop_and_settle();
    if (halt_recover) tb_error("halt recovery requested but the DMA never halted");
    if (hold_restart != "" && !hold_done) tb_error("the held descriptor write-back never came");
    if (hold_restart == "at_once" && hold_done && !hold_recovered) begin
      tb_error("no halt after the rebuilt ring's stale slot was fetched");
    end
    host::check_irq(line_done_owed && !line_done_unsure ? (32'h1 << IrqLineDone) : 0, 0);
    host::clear_irq(32'h1FF);
    host::log_counters();
    if (drain_reset) host::drain_and_reset();
    if (holdoff_check) host::holdoff_probe();
    $fdisplay(lines_fd, "END");
    $fclose(lines_fd);
    lines_fd = 0;
    u_trace.close();
    $fdisplay(commits_fd, "END %0d", cycle);
    $fclose(commits_fd);
    commits_fd = 0;
    finish_run();
  end

`ifndef SYNTHESIS
  // Port behaviour in and out of reset
  // Check reset values from the second edge of reset. A reset that starts low
  // without an edge, as random initialization gives, reaches the flops at the
  // first edge.
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !apb_rsp.pready && !irq && hv_sel == '0)
  else tb_error("APB ready, irq or hv_sel active in reset");
  for (genvar lane = 0; lane < Cfg.NumLanes; lane++) begin : gen_lane_check
    assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !lane_rsp[lane].tready)
    else tb_error($sformatf("lane %0d tready high in reset", lane));
  end
  for (genvar channel = 0; channel < Cfg.NumChannels; channel++) begin : gen_pulser_check
    assert property (@(posedge clk) disable iff (!rst_n) pulser[channel] != 2'b11)
    else tb_error($sformatf("pulser %0d drives %b", channel, pulser[channel]));
    assert property (@(posedge clk) !rst_n ##1 !rst_n |-> pulser[channel] == 2'b00)
    else tb_error($sformatf("pulser %0d drives %b in reset", channel, pulser[channel]));
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_req.psel && apb_req.penable && apb_rsp.pready |=> !apb_req.penable)
  else tb_error("APB driver held PENABLE after PREADY");
`endif

endmodule
