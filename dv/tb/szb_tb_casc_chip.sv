// One chip of the two-chip testbench

module szb_tb_casc_chip
  import szb_tb_pkg::*;
#(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull,
    parameter type casc_req_t = szb_pkg::szb_casc_req_t,
    parameter type casc_rsp_t = szb_pkg::szb_casc_rsp_t,
    parameter type axi_req_t = szb_pkg::szb_axi_req_t,
    parameter type axi_rsp_t = szb_pkg::szb_axi_rsp_t,
    // root or leaf, the prefix of the chip's own plusargs and run folder
    parameter string Name = "root",
    // Offset of the chip's tables, ring and buffers in the shared host memory
    parameter logic [39:0] HostBase = 40'h0
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            sync_i,
    input  longint unsigned cycle_i,
    input  casc_req_t       casc_in_req_i,
    output casc_rsp_t       casc_in_rsp_o,
    output casc_req_t       casc_out_req_o,
    input  casc_rsp_t       casc_out_rsp_i,
    output axi_req_t        axi_req_o,
    input  axi_rsp_t        axi_rsp_i,
    output logic            irq_o,
    output logic            transmit_o,
    output longint unsigned transmit_cycle_o
);

  localparam int unsigned MaxImages = 4;
  localparam int unsigned ResultTimeout = 400_000;
  localparam int unsigned LockTimeout = 40_000;
  localparam int unsigned IdleTimeout = 200_000;
  localparam logic [31:0] BufferPoison = 32'hA5A5_A5A5;

  // Ports of the block
  szb_pkg::szb_axis_req_t [Cfg.NumLanes-1:0] lane_req;
  szb_pkg::szb_axis_rsp_t [Cfg.NumLanes-1:0] lane_rsp;
  logic [Cfg.NumChannels-1:0][1:0] pulser;
  logic [1:0] hv_sel;
  szb_pkg::szb_safe_limits_t safe_limits;
  logic [7:0] probe_id;
  szb_pkg::szb_apb_req_t apb_req;
  szb_pkg::szb_apb_rsp_t apb_rsp;
  int pulser_level[Cfg.NumChannels];

  szb_top #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lane_req_i    (lane_req),
      .lane_rsp_o    (lane_rsp),
      .pulser_o      (pulser),
      .hv_sel_o      (hv_sel),
      .safe_limits_i (safe_limits),
      .probe_id_i    (probe_id),
      .apb_req_i     (apb_req),
      .apb_rsp_o     (apb_rsp),
      .axi_req_o     (axi_req_o),
      .axi_rsp_i     (axi_rsp_i),
      .casc_in_req_i (casc_in_req_i),
      .casc_in_rsp_o (casc_in_rsp_o),
      .casc_out_req_o(casc_out_req_o),
      .casc_out_rsp_i(casc_out_rsp_i),
      .sync_i        (sync_i),
      .irq_o         (irq_o)
  );

  szb_afe_model #(
      .Cfg (Cfg),
      .Name(Name)
  ) u_afe (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lane_req_o      (lane_req),
      .lane_rsp_i      (lane_rsp),
      .transmit_i      (transmit_o),
      .transmit_cycle_i(transmit_cycle_o),
      .pulser_i        (pulser)
  );

  szb_pulser_model #(
      .NumChannels(Cfg.NumChannels)
  ) u_pulser (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .pulser_i        (pulser),
      .hv_sel_i        (hv_sel),
      .safe_limits_i   (safe_limits),
      .level_o         (pulser_level),
      .transmit_o      (transmit_o),
      .transmit_cycle_o(transmit_cycle_o)
  );

  szb_apb_driver u_apb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .apb_req_o(apb_req),
      .apb_rsp_i(apb_rsp)
  );

  szb_axi_checker u_axi_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .axi_req_i(axi_req_o),
      .axi_rsp_i(axi_rsp_i)
  );

  szb_tb_pulser_trace #(
      .NumChannels(Cfg.NumChannels)
  ) u_trace (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .cycle_i   (cycle_i),
      .probe_id_i(probe_id),
      .pulser_i  (pulser),
      .hv_sel_i  (hv_sel),
      .apb_req_i (apb_req),
      .apb_rsp_i (apb_rsp)
  );

  // Settings of this chip, or the shared ones
  function automatic string own_key(string key);
    if ($test$plusargs({Name, "_", key, "="})) return {Name, "_", key};
    return key;
  endfunction

  function automatic int unsigned own_int(string key, int unsigned fallback);
    return arg_int(own_key(key), fallback);
  endfunction

  string run_dir;
  int lines_fd;
  int commits_fd;
  int unsigned num_images;
  string image_path[MaxImages];
  string list_path[MaxImages];
  int unsigned image_tag[MaxImages];
  int unsigned expect_code[MaxImages];
  int unsigned irq_enable;
  int unsigned ring_log2;
  int unsigned ring_size;
  int unsigned buf_bytes;
  longint unsigned buf_stride;
  logic [39:0] ring_base;
  logic [39:0] buf_base;

  // Host state
  bit ring_valid;
  logic [15:0] next_desc;
  int unsigned published;
  int unsigned epoch;
  bit seen_line[string];
  longint unsigned last_line_cycle;
  bit watching;
  logic watch_bank;
  bit watch_pending_seen;
  bit watch_swap_seen;
  longint unsigned watch_prev_start;
  int unsigned watch_tag;
  bit issued_running[int unsigned];

  initial begin
    ring_valid = 0;
    next_desc = 0;
    published = 0;
    epoch = 0;
    lines_fd = 0;
    commits_fd = 0;
    watching = 0;
    last_line_cycle = 0;
    run_dir = arg_str({Name, "_dir"}, ".");
    irq_enable = own_int("irq_enable", (1 << IrqCommitDone) | (1 << IrqCommitFail) | (1 << IrqLineDone) |
                         (1 << IrqDmaHalt));
    ring_log2 = own_int("ring_log2", 5);
    ring_size = 1 << ring_log2;
    buf_bytes = own_int("buf_bytes", 4096);
    buf_stride = (buf_bytes + 15) / 16 * 16 + 48;
    ring_base = 40'h80_0000_1000 + HostBase;
    buf_base = 40'h80_1000_0000 + HostBase;
    num_images = 0;
    for (int i = 0; i < MaxImages; i++) begin
      image_path[i] = arg_str({Name, $sformatf("_image%0d", i)}, "");
      list_path[i] = arg_str({Name, $sformatf("_list%0d", i)}, "");
      if (image_path[i] != "" && num_images == i) num_images = i + 1;
      image_tag[i] = arg_int({Name, $sformatf("_tag%0d", i)}, i + 1);
      expect_code[i] = arg_int({Name, $sformatf("_expect_code%0d", i)}, 0);
    end
    safe_limits.burst_max = 16'(arg_hex(own_key("safe_burst_max"), 16'hFFFF));
    safe_limits.duty_block_log2 = 8'(arg_hex(own_key("safe_duty_block_log2"), 8'd10));
    safe_limits.duty_blocks = 4'(arg_hex(own_key("safe_duty_blocks"), 4'd8));
    safe_limits.duty_max = 24'(arg_hex(own_key("safe_duty_max"), 24'hFF_FFFF));
    safe_limits.hv_max = 2'(arg_hex(own_key("safe_hv_max"), 2'd3));
    safe_limits.watchdog_timeout = 24'(arg_hex(own_key("safe_watchdog_timeout"), 24'hFF_FFFF));
    probe_id = 8'(arg_hex(own_key("probe_id"), 0));
    if (num_images != 0) begin
      logic [63:0] words[$];
      read_hex(image_path[0], 32, words);
      if (!$test$plusargs(own_key("probe_id")) && words.size() > 1) probe_id = words[1][7:0];
    end
    lines_fd = $fopen({run_dir, "/lines.txt"}, "w");
    commits_fd = $fopen({run_dir, "/commits.txt"}, "w");
    if (!u_trace.open({run_dir, "/pulser.txt"})) lines_fd = 0;
    if (lines_fd == 0 || commits_fd == 0) tb_error($sformatf("%s: cannot write the logs in %s", Name, run_dir));
    if (num_images == 0) tb_error($sformatf("%s: no +%s_image0 given", Name, Name));
  end

  function automatic void say(string message);
    tb_info({Name, ": ", message});
  endfunction

  function automatic void fail(string message);
    tb_error({Name, ": ", message});
  endfunction

  // Logs
  // Start of a time base: the release of reset, or one cycle before frame 0 of a sync restart
  function automatic void log_release(longint unsigned at);
    if (commits_fd != 0) $fdisplay(commits_fd, "RELEASE %0d", at);
  endfunction

  function automatic void close_logs();
    if (lines_fd != 0) begin
      $fdisplay(lines_fd, "END");
      $fclose(lines_fd);
      lines_fd = 0;
    end
    if (commits_fd != 0) begin
      $fdisplay(commits_fd, "END %0d", cycle_i);
      $fclose(commits_fd);
      commits_fd = 0;
    end
    u_trace.close();
  endfunction

  // Register access
  task automatic write(logic [17:0] addr, logic [31:0] data);
    u_apb.write(addr, data);
  endtask

  task automatic read(logic [17:0] addr, output logic [31:0] data);
    u_apb.read(addr, data);
  endtask

  task automatic write_refused(logic [17:0] addr, logic [31:0] data, string what);
    bit error;
    u_apb.write_status(addr, data, error);
    if (!error) fail({what, " was accepted, PSLVERR expected"});
    else say({what, " refused with PSLVERR"});
  endtask

  task automatic write_accepted(logic [17:0] addr, logic [31:0] data, string what);
    bit error;
    u_apb.write_status(addr, data, error);
    if (error) fail({what, " got PSLVERR"});
  endtask

  // Poll a register until a bit has a level
  task automatic poll_bit(logic [17:0] addr, int unsigned index, bit level, longint unsigned limit,
                          string what, output logic [31:0] value, output bit reached);
    longint unsigned start;
    start = cycle_i;
    reached = 0;
    do begin
      repeat (16) @(posedge clk_i);
      u_apb.read(addr, value);
      if (cycle_i - start > limit) begin
        fail($sformatf("%s, register %h reads %h", what, addr, value));
        return;
      end
    end while (value[index] != level);
    reached = 1;
  endtask

  // Set-up after each reset
  task automatic after_reset();
    logic [31:0] value;
    u_apb.write(RegIrqEnable, irq_enable);
    if ($test$plusargs(own_key("rx_ctrl"))) u_apb.write(RegRxCtrl, 32'(arg_hex(own_key("rx_ctrl"), 0)));
    u_apb.read(RegCascCtrl, value);
    if (value[1:0] != RoleSingle) fail($sformatf("CASC_CTRL reads %h after reset", value));
    u_apb.read(RegCascStatus, value);
    if (value[CascSynced]) fail($sformatf("CASC_STATUS %h shows SYNCED after reset", value));
    ring_valid = 0;
    published = 0;
    epoch++;
  endtask

  task automatic set_role(int unsigned role);
    logic [31:0] value;
    write_accepted(RegCascCtrl, 32'(role), $sformatf("CASC_CTRL role %0d", role));
    u_apb.read(RegCascCtrl, value);
    if (value[1:0] != 2'(role)) fail($sformatf("CASC_CTRL reads %h after writing role %0d", value, role));
    u_apb.read(RegCascStatus, value);
    if (value[CascSynced]) fail($sformatf("CASC_STATUS %h shows SYNCED after a CASC_CTRL write", value));
  endtask

  task automatic wait_locked();
    logic [31:0] value;
    bit locked;
    poll_bit(RegRxStatus, RxLocked, 1, LockTimeout, "receiver not locked", value, locked);
  endtask

  // Wait for lock and log it
  task automatic log_lock();
    logic [31:0] value;
    bit locked;
    int marker;
    poll_bit(RegRxStatus, RxLocked, 1, LockTimeout, "receiver not locked", value, locked);
    u_apb.read(RegRxLockIndex, value);
    marker = u_afe.aligning_marker();
    if (marker < 0) fail("no marked group accepted on every lane");
    else u_afe.set_alignment(longint'(value), longint'(marker));
    $fdisplay(lines_fd, "LOCK %0d %0d", value, marker);
    say($sformatf("locked at index %0d, AFE sample %0d", value, marker));
  endtask

  // Write one bank through the APB windows
  task automatic load(int unsigned index);
    logic [63:0] words[$];
    read_hex(image_path[index], 32, words);
    say($sformatf("loading image %0d by APB, %0d words", index, words.size()));
    foreach (words[i]) u_apb.write(ImageWindowBase + 18'(4 * i), words[i][31:0]);
    read_hex(list_path[index], 64, words);
    foreach (words[i]) begin
      u_apb.write(ListWindowBase + 18'(8 * i), words[i][31:0]);
      u_apb.write(ListWindowBase + 18'(8 * i + 4), words[i][63:32]);
    end
  endtask

  // Place a bank in host memory and point the table fetch at it
  task automatic stage_fetch(int unsigned index);
    logic [39:0] image_addr;
    logic [39:0] list_addr;
    int unsigned words;
    int unsigned entries;
    image_addr = 40'h40_0000_0000 + HostBase + 40'h00_0010_0000 * 40'(index);
    list_addr = 40'h40_0800_0000 + HostBase + 40'h00_0010_0000 * 40'(index);
    words = u_mem.load_hex(image_path[index], image_addr, 32);
    entries = u_mem.load_hex(list_path[index], list_addr, 64);
    u_apb.write(RegCommitImageAddrLo, image_addr[31:0]);
    u_apb.write(RegCommitImageAddrHi, {24'h0, image_addr[39:32]});
    u_apb.write(RegCommitImageWords, words);
    u_apb.write(RegCommitListAddrLo, list_addr[31:0]);
    u_apb.write(RegCommitListAddrHi, {24'h0, list_addr[39:32]});
    u_apb.write(RegCommitListEntries, entries);
  endtask

  // Write COMMIT, with the table fetch or of the bank in the windows, and note the count of results before it
  task automatic issue(int unsigned index, bit running, output logic [7:0] count_before, input bit fetch = 1);
    logic [31:0] result;
    bit refused;
    if (fetch) stage_fetch(index);
    u_apb.read(RegCommitResult, result);
    count_before = result[31:24];
    u_apb.write_status(RegCommit, {16'h0, 8'(image_tag[index]), 6'h0, fetch, fetch}, refused);
    if (refused) fail($sformatf("COMMIT of tag %0d refused", image_tag[index]));
    say($sformatf("commit tag %0d of image %0d issued", image_tag[index], index));
    if (running) begin
      $fdisplay(commits_fd, "ISSUE %0d %0d", image_tag[index], cycle_i);
      issued_running[image_tag[index]] = 1;
      watching = 1;
      watch_tag = image_tag[index];
      watch_pending_seen = 0;
      watch_swap_seen = 0;
      u_apb.read(RegStatus, result);
      watch_bank = result[StatusActiveBank];
      watch_prev_start = cycle_i;
    end
  endtask

  // Read STATUS once and log the pass and the swap as the host sees them
  task automatic watch_read(output logic [31:0] status);
    longint unsigned start;
    start = cycle_i;
    u_apb.read(RegStatus, status);
    if (watching) begin
      if (!watch_pending_seen && (status[StatusSwapPending] || status[StatusActiveBank] != watch_bank)) begin
        $fdisplay(commits_fd, "PENDING %0d %0d %0d", watch_tag, watch_prev_start, cycle_i);
        watch_pending_seen = 1;
      end
      if (!watch_swap_seen && status[StatusActiveBank] != watch_bank) begin
        $fdisplay(commits_fd, "SWAP %0d %0d %0d %0d", watch_tag, watch_prev_start, cycle_i,
                  status[StatusActiveBank]);
        watch_swap_seen = 1;
      end
    end
    watch_prev_start = start;
  endtask

  // Wait for the result of a command, following the swap while running
  task automatic wait_result(int unsigned index, logic [7:0] count_before, bit until_swap,
                             output logic [7:0] code);
    logic [31:0] result;
    logic [31:0] status;
    longint unsigned start;
    start = cycle_i;
    code = 8'hFF;
    forever begin
      watch_read(status);
      u_apb.read(RegCommitResult, result);
      if (result[ResultValid] && result[31:24] != count_before &&
          (!until_swap || watch_swap_seen || result[15:8] != 0)) begin
        break;
      end
      if (cycle_i - start > ResultTimeout) begin
        fail($sformatf("commit tag %0d: no result", image_tag[index]));
        watching = 0;
        return;
      end
    end
    watch_read(status);
    code = result[15:8];
    if (result[7:0] != 8'(image_tag[index])) fail($sformatf("result tag %0d, issued %0d", result[7:0], image_tag[index]));
    $fdisplay(lines_fd, "COMMIT %0d %0d %0d", result[7:0], result[15:8], status[StatusActiveBank]);
    if (issued_running.exists(int'(result[7:0]))) begin
      issued_running.delete(int'(result[7:0]));
      $fdisplay(commits_fd, "RESULT %0d %0d %0d %0d", result[7:0], result[15:8], cycle_i,
                status[StatusActiveBank]);
    end
    say($sformatf("commit tag %0d: code %0d, active bank %0d", result[7:0], result[15:8],
                  status[StatusActiveBank]));
    if (result[15:8] != 8'(expect_code[index])) begin
      fail($sformatf("commit tag %0d: code %0d, the case expects %0d", result[7:0], result[15:8],
                     expect_code[index]));
    end
    if (result[7:0] == 8'(watch_tag)) watching = 0;
  endtask

  task automatic commit(int unsigned index, bit running, bit fetch = 1);
    logic [7:0] earlier;
    logic [7:0] code;
    issue(index, running, earlier, fetch);
    wait_result(index, earlier, running, code);
  endtask

  // Transmit enable with the watchdog off
  task automatic enable_transmit();
    u_apb.write(RegTxCtrl, 32'h1 << TxEnable);
  endtask

  // Ring of descriptors, one buffer each, never refilled
  task automatic start_dma();
    logic [39:0] slot;
    logic [39:0] buffer;
    u_apb.write(RegDmaCtrl, 32'h0);
    next_desc = 0;
    seen_line.delete();
    for (int unsigned i = 0; i < ring_size; i++) begin
      slot = ring_base + 40'(32 * i);
      buffer = buf_base + 40'(i) * 40'(buf_stride);
      u_mem.fill(buffer, (buf_bytes + 15) / 16 * 16, BufferPoison);
      u_mem.write32(slot + 0, buffer[31:0]);
      u_mem.write32(slot + 4, {24'h0, buffer[39:32]});
      u_mem.write32(slot + 8, buf_bytes);
      for (int w = 3; w < 8; w++) u_mem.write32(slot + 40'(4 * w), 32'h0);
    end
    u_mem.set_ring(ring_base, 32 * ring_size);
    u_apb.write(RegRingBaseLo, ring_base[31:0]);
    u_apb.write(RegRingBaseHi, {24'h0, ring_base[39:32]});
    u_apb.write(RegRingSizeLog2, ring_log2);
    u_apb.write(RegRingProd, ring_size);
    u_apb.write(RegDmaCtrl, 32'h1 << DmaEnable);
    ring_valid = 1;
  endtask

  // Collect every published descriptor from host memory
  always @(posedge clk_i) begin
    if (ring_valid && rst_ni && next_desc < ring_size &&
        u_mem.read32(ring_base + 40'(32 * next_desc) + 28) [DescDone]) begin
      take_line(next_desc);
      next_desc++;
      if (next_desc == ring_size) fail("ring full, the host gives no more descriptors");
    end
  end

  function automatic void take_line(logic [15:0] number);
    logic [39:0] slot;
    logic [31:0] desc[8];
    logic [39:0] buffer;
    string text;
    string key;
    slot = ring_base + 40'(32 * number);
    for (int i = 0; i < 8; i++) desc[i] = u_mem.read32(slot + 40'(4 * i));
    buffer = {desc[1][7:0], desc[0]};
    key = $sformatf("%0d:%0d:%0d", epoch, desc[4], desc[6][17:16]);
    if (seen_line.exists(key)) fail($sformatf("firing %0d beam %0d published twice", desc[4], desc[6][17:16]));
    seen_line[key] = 1;
    if (desc[2] > buf_bytes) fail($sformatf("descriptor %0d: %0d bytes above capacity", number, desc[2]));
    text = $sformatf("LINE %0d", number);
    for (int i = 0; i < 8; i++) text = {text, $sformatf(" %08h", desc[i])};
    $fdisplay(lines_fd, "%s", text);
    text = "DATA";
    for (int unsigned i = 0; i < desc[2] / 4 && i < buf_bytes / 4; i++) begin
      text = {text, $sformatf(" %08h", u_mem.read32(buffer + 40'(4 * i)))};
    end
    $fdisplay(lines_fd, "%s", text);
    published++;
    last_line_cycle = cycle_i;
  endfunction

  // Wait until the host holds a number of lines
  task automatic wait_lines(int unsigned count, string what);
    longint unsigned start;
    start = cycle_i;
    while (published < count) begin
      @(posedge clk_i);
      if (cycle_i - start > IdleTimeout && cycle_i - last_line_cycle > IdleTimeout) begin
        fail($sformatf("%s: %0d of %0d lines after %0d cycles", what, published, count, cycle_i - start));
        return;
      end
    end
  endtask

  // Stop the sequencer, or wait for it to stop, and let the lines in flight land
  task automatic stop(bit write_stop);
    logic [31:0] value;
    bit stopped;
    int unsigned earlier;
    if (write_stop) u_apb.write(RegCtrl, 32'h1 << CtrlStop);
    poll_bit(RegStatus, StatusRunning, 0, IdleTimeout, "sequencer still running", value, stopped);
    do begin
      earlier = published;
      repeat (4000) @(posedge clk_i);
      u_apb.read(RegDmaStatus, value);
    end while (!value[DmaIdle] || published != earlier);
  endtask

  // Counters of the line log and the cascade registers of casc.txt
  task automatic log_counters(int fd);
    logic [31:0] value[13];
    logic [17:0] addr[13] = '{RegDropNobuf, RegDropOverflow, RegDropBresp, RegDropHalted, RegDropSize,
                              RegLinesPublished, RegFiringCount, RegCascStatus, RegCascCause,
                              RegCascMissCount, RegCascDropCount, RegDropCompound, RegCmpSatCount};
    string name[4] = '{"CASC_STATUS", "CASC_CAUSE", "CASC_MISS_COUNT", "CASC_DROP_COUNT"};
    foreach (addr[i]) u_apb.read(addr[i], value[i]);
    $fdisplay(lines_fd, "COUNTERS nobuf=%0d overflow=%0d bresp=%0d halted=%0d size=%0d published=%0d compound=%0d cmp_sat=%0d firing=%0d",
              value[0], value[1], value[2], value[3], value[4], value[5], value[11], value[12], value[6]);
    for (int i = 0; i < 4; i++) $fdisplay(fd, "REG %s %s %08h", Name, name[i], value[7+i]);
    $fdisplay(fd, "REG %s FIRING_COUNT %08h", Name, value[6]);
    say($sformatf("published %0d, firings %0d, CASC_STATUS %h CASC_CAUSE %h MISS %0d DROP %0d", value[5],
                  value[6], value[7], value[8], value[9], value[10]));
    if (value[5] != published && ring_valid) fail($sformatf("LINES_PUBLISHED %0d, host took %0d", value[5], published));
  endtask

endmodule
