// Configuration unit testbench

module tb_cfg;
  import szb_pkg::*;

`ifdef CFG_REDUCED
  localparam szb_cfg_t Cfg = SzbCfgReduced;
  localparam string CfgName = "reduced";
`else
  localparam szb_cfg_t Cfg = SzbCfgFull;
  localparam string CfgName = "full";
`endif

  localparam int ImageWords = Cfg.ImageWords;
  localparam int UsedWords = image_used_words(Cfg);
  localparam int NumTx = Cfg.NumTxProfiles;
  localparam int NumRx = Cfg.NumRxProfiles;
  localparam int RxBase = rx_base(Cfg);
  localparam longint unsigned Watchdog = 4_000_000;

  localparam logic [31:0] KickKey = 32'h4B49434B;
  localparam logic [31:0] ClearKey = 32'h434C5246;

  // Status bits
  localparam int StActiveBank = 1;
  localparam int StBankValid = 2;
  localparam int StHoldoff = 3;
  localparam int StBusy = 7;
  localparam int StWaiting = 8;
  localparam int StSwapPending = 9;
  localparam int StGroupOpen = 12;

  localparam int unsigned RngSeed = 32'h1234_5678;
  localparam string UnitName = "cfg";
  localparam int UnitErrorsShown = 100;
  `include "szb_unit_check.svh"
  `include "tb_unit_common.svh"

  logic rst_n = 1'b0;

  // Ports
  szb_apb_req_t apb_req = '0;
  szb_apb_rsp_t apb_rsp;
  logic [7:0] probe_id = 8'h5A;
  szb_safe_limits_t safe_limits = '{
      burst_max: '1,
      duty_block_log2: 8'd10,
      duty_blocks: 4'd8,
      duty_max: '1,
      hv_max: 2'd3,
      watchdog_timeout: '1
  };
  szb_time_t time_base = '0;
  logic run_req, stop_req, holdoff, bank_valid, active_bank;
  logic [12:0] list_length;
  szb_list_req_t list_rd_req = '0;
  szb_list_rsp_t list_rd_rsp;
  logic swap_req;
  logic swap_ack = 1'b0;
  logic seq_boundary = 1'b0;
  logic seq_idle = 1'b1;
  logic running = 1'b0;
  logic group_open = 1'b0;
  logic [Cfg.NumBeams-1:0] cmp_sat = '0;
  logic [31:0] firing_count = '0;
  szb_firing_t firing = '0;
  szb_load_t load;
  logic load_done;
  szb_fetch_req_t fetch_req;
  logic fetch_ack = 1'b0;
  logic fetch_beat_valid = 1'b0;
  logic [127:0] fetch_beat_data = '0;
  logic fetch_beat_ready;
  logic fetch_done = 1'b0;
  logic fetch_error = 1'b0;
  szb_reg_req_t dma_reg_req, rx_reg_req;
  szb_reg_rsp_t dma_reg_rsp = '0, rx_reg_rsp = '0;
  logic rx_locked = 1'b1;
  logic rx_lane_error = 1'b0;
  logic delay_range = 1'b0;
  logic sum_sat = 1'b0;
  logic dma_idle = 1'b1;
  logic dma_halted = 1'b0;
  logic dma_line_done = 1'b0;
  logic dma_line_drop = 1'b0;
  logic dma_halt = 1'b0;
  logic tx_fault = 1'b0;
  logic irq;
  szb_safe_cause_t tx_cause = '0;
  logic tx_violation = 1'b0;
  logic [23:0] duty_used = '0;
  logic tx_enable;
  logic tx_kick;
  logic tx_clear;
  int kicks = 0;
  int clears = 0;

  // Cascade ports, idle in SINGLE role
  szb_role_e role;
  logic role_write;
  logic synced = 1'b0;
  logic quiet = 1'b0;
  szb_casc_cause_t seq_cause = '0;
  logic list_rd_pending = 1'b0;
  logic [7:0] active_tag, pending_tag;
  logic active_valid, pending_valid;
  logic [12:0] pending_length;
  logic casc_stop, casc_abort, casc_fault;
  logic link_up = 1'b0;
  szb_casc_leaf_status_t peer_leaf = '0;
  szb_casc_root_status_t peer_root = '0;
  szb_casc_cause_t casc_cause = '0;
  logic [MaxBeams-1:0] casc_miss = '0;
  logic casc_drop = 1'b0;
  szb_casc_leaf_status_t leaf_status;
  szb_casc_root_status_t root_status;

  `include "tb_cfg_dut.svh"

  // Count the kick and clear pulses to the safety unit
  always @(posedge clk) begin
    if (tx_kick) kicks <= kicks + 1;
    if (tx_clear) clears <= clears + 1;
  end

  `include "tb_cfg_access.svh"

  // Bank models
  logic [31:0] image_model[2][ImageWords];
  logic [63:0] list_model[2][4096];
  int model_active = 0;
  int model_count = 0;

  // Scratch images and host memory
  logic [31:0] image_a[ImageWords];
  logic [63:0] list_a[4096];
  logic [127:0] host[int unsigned];

  function automatic void make_image(input logic [7:0] probe, input int length);
    logic [31:0] crc;
    for (int w = 0; w < ImageWords; w++) image_a[w] = rnd();
    for (int w = 6; w < 16; w++) image_a[w] = '0;
    image_a[0] = ImageMagic;
    image_a[1] = {24'b0, probe};
    image_a[2] = {16'b0, 8'(NumRx), 8'(NumTx)};
    image_a[3] = 32'(length);
    for (int e = 0; e < 128; e += 4) image_a[16+e/4] = {8'(e + 3), 8'(e + 2), 8'(e + 1), 8'(e)};
    for (int w = 48; w < 52; w++) image_a[w] = '1;
    for (int w = 52; w < 64; w++) image_a[w] = '0;
    for (int w = 96; w < 128; w++) image_a[w] = '0;

    // Place a linear array at 0.2 mm pitch
    for (int e = 0; e < 128; e++) image_a[128+e] = {16'b0, 16'((e - 64) * 200)};

    // Fill every transmit profile with short delays and one pulse
    for (int t = 0; t < NumTx; t++) begin
      int base;
      base = 256 + 128 * t;
      for (int w = 0; w < 64; w++) image_a[base+w] = {2'b0, 14'(rnd() % 64), 2'b0, 14'(rnd() % 64)};
      for (int w = 64; w < 68; w++) image_a[base+w] = '1;
      for (int w = 68; w < 128; w++) image_a[base+w] = '0;
      image_a[base+68] = {16'b0, 2'd1, 14'd16};
    end

    // Fill every receive profile with 1,540 m/s, F-number 2 and a short RF line
    for (int r = 0; r < NumRx; r++) begin
      int base;
      base = RxBase + 64 * r;
      image_a[base+0] = {8'b0, 8'd32, 16'd49280};
      image_a[base+1] = {16'(64 + r), 16'(4 * r)};
      image_a[base+2] = {12'b0, 2'b0, 2'b0, 16'd100};
      for (int w = 4; w < 16; w++) image_a[base+w] = '0;
      for (int w = 16; w < 20; w++) image_a[base+w] = '1;
      for (int w = 60; w < 64; w++) image_a[base+w] = '0;
    end

    for (int j = 0; j < 4096; j++) begin
      list_a[j] = {9'b0, 3'd1, 20'd4000, 16'(j), 8'(rnd() % NumRx), 8'(rnd() % NumTx)};
    end
    crc = '1;
    for (int w = 0; w < UsedWords; w++)
    crc = crc_word(crc, (w == 4 || w == 5) ? 32'b0 : image_a[w]);
    image_a[4] = ~crc;
    crc = '1;
    for (int j = 0; j < length; j++) begin
      crc = crc_word(crc, list_a[j][31:0]);
      crc = crc_word(crc, list_a[j][63:32]);
    end
    image_a[5] = ~crc;
  endfunction

  // Place the scratch image and list in host memory
  function automatic void host_put(input int unsigned image_base, input int unsigned list_base);
    for (int b = 0; b < ImageWords / 4; b++) begin
      host[image_base/16+b] = {image_a[4*b+3], image_a[4*b+2], image_a[4*b+1], image_a[4*b]};
    end
    for (int b = 0; b < 2048; b++) begin
      host[list_base/16+b] = {list_a[2*b+1], list_a[2*b]};
    end
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    return result;
  endfunction

  // Write the scratch image and list through the windows
  task automatic window_load(input int length);
    int inactive;
    inactive = 1 - model_active;
    for (int w = 0; w < UsedWords; w++) begin
      wr(ImageWindow + 18'(4 * w), image_a[w]);
      image_model[inactive][w] = image_a[w];
    end
    for (int j = 0; j < length; j++) begin
      wr(ListWindow + 18'(8 * j), list_a[j][31:0]);
      wr(ListWindow + 18'(8 * j + 4), list_a[j][63:32]);
      list_model[inactive][j] = list_a[j];
    end
  endtask

  // Copy the scratch image into the model of the inactive bank
  function automatic void model_fetch(input int words, input int entries);
    for (int w = 0; w < words; w++) image_model[1-model_active][w] = image_a[w];
    for (int j = 0; j < entries; j++) list_model[1-model_active][j] = list_a[j];
  endfunction

  // Issue a commit and wait for its result
  task automatic commit(input logic [7:0] tag, input bit image, input bit list,
                        input bit expect_refused = 0);
    wr(AddrCommit, {16'b0, tag, 6'b0, list, image}, expect_refused);
  endtask

  task automatic wait_result(input int count, output logic [31:0] result);
    int polls;
    polls = 0;
    do begin
      rd(AddrResult, result);
      polls++;
      if (polls > 20000) check_abort($sformatf("no commit result %0d", count));
    end while (result[31:24] != 8'(count));
  endtask

  task automatic expect_result(input logic [7:0] tag, input logic [3:0] code, input string what);
    logic [31:0] result;
    model_count++;
    wait_result(model_count, result);
    check(result[7:0] == tag && result[15:8] == 8'(code) && result[16], $sformatf(
          "%s: result tag %h code %0d valid %0d, expected tag %h code %0d",
          what,
          result[7:0],
          result[15:8],
          result[16],
          tag,
          code
          ));
  endtask

  // Fetch responder, abandoned at a reset
  int reset_count = 0;
  int fetch_requests = 0;
  int fetch_gap = 0;
  int fetch_error_after = -1;

  initial begin : fetch_responder
    int unsigned base;
    int beats;
    int epoch;
    forever begin
      step();
      fetch_beat_valid = 1'b0;
      if (!rst_n || !fetch_req.valid) continue;
      epoch = reset_count;
      fetch_requests++;
      base  = fetch_req.addr[31:0] / 16;
      beats = int'(fetch_req.beats);
      step(rnd() % 3);
      if (epoch != reset_count) continue;
      fetch_ack = 1'b1;
      step();
      fetch_ack = 1'b0;
      for (int b = 0; b < beats && epoch == reset_count; b++) begin
        if (b == fetch_error_after) break;
        step(fetch_gap + rnd() % 2);
        fetch_beat_valid = 1'b1;
        fetch_beat_data  = host.exists(base + b) ? host[base+b] : 128'(rnd());
        forever begin
          bit accepted;
          accepted = fetch_beat_ready;
          step();
          if (accepted || epoch != reset_count) break;
        end
        fetch_beat_valid = 1'b0;
      end
      if (epoch != reset_count) continue;
      step(2);
      fetch_done  = 1'b1;
      fetch_error = (fetch_error_after >= 0);
      step();
      fetch_done  = 1'b0;
      fetch_error = 1'b0;
    end
  end

  // Unit register models
  logic [31:0] dma_regs[1024];
  logic [31:0] rx_regs [1024];

  initial begin : unit_responder
    int delay;
    delay = 0;
    forever begin
      step();
      dma_reg_rsp = '0;
      rx_reg_rsp  = '0;
      if (dma_reg_req.valid && rx_reg_req.valid) check(0, "both unit requests at once");
      if (dma_reg_req.valid || rx_reg_req.valid) begin
        if (delay < 2) begin
          delay++;
          continue;
        end
        delay = 0;
        if (dma_reg_req.valid) begin
          dma_reg_rsp.ready = 1'b1;
          dma_reg_rsp.error = (dma_reg_req.addr == 12'h1FC);
          if (dma_reg_req.write) dma_regs[dma_reg_req.addr[11:2]] = dma_reg_req.wdata;
          else dma_reg_rsp.rdata = dma_regs[dma_reg_req.addr[11:2]];
        end else begin
          rx_reg_rsp.ready = 1'b1;
          if (rx_reg_req.write) rx_regs[rx_reg_req.addr[11:2]] = rx_reg_req.wdata;
          else rx_reg_rsp.rdata = rx_regs[rx_reg_req.addr[11:2]];
        end
        step();
        dma_reg_rsp = '0;
        rx_reg_rsp  = '0;
      end
    end
  end

  // Pulse counters
  int run_pulses = 0;
  int stop_pulses = 0;
  always @(negedge clk) begin
    if (run_req) run_pulses++;
    if (stop_req) stop_pulses++;
  end

  // Sequencer stand-in: one firing boundary with the list read and the setup load. Like the
  // sequencer, it answers the swap request of the cycle before the boundary.
  int   seq_index = 0;
  logic swap_req_before = 1'b0;

  always @(posedge clk) swap_req_before <= swap_req;

  task automatic boundary(input bit expect_swap, input string what);
    bit swapped;
    logic [63:0] entry;
    int tx, rx, expect_addr, cycles;
    logic [31:0] expect_data;

    swapped = swap_req_before;
    check(swapped == expect_swap, $sformatf(
          "%s: swap request %0d before the boundary", what, swapped));
    swap_ack = swapped;
    seq_boundary = 1'b1;
    step();
    swap_ack = 1'b0;
    seq_boundary = 1'b0;
    if (swapped) begin
      model_active = 1 - model_active;
      seq_index = 0;
    end
    check(active_bank == 1'(model_active), $sformatf(
          "%s: active bank %0d, model %0d", what, active_bank, model_active));

    // Read the entry
    list_rd_req.valid = 1'b1;
    list_rd_req.index = 12'(seq_index);
    step();
    list_rd_req.valid = 1'b0;
    check(!list_rd_rsp.valid, $sformatf("%s: list answer one cycle early", what));
    step();
    check(list_rd_rsp.valid, $sformatf("%s: no list answer after two cycles", what));
    entry = list_rd_rsp.entry;
    check(entry == list_model[model_active][seq_index], $sformatf(
          "%s: list entry %0d = %h, expected %h",
          what,
          seq_index,
          entry,
          list_model[model_active][seq_index]
          ));
    seq_index = (seq_index + 1) % int'(list_length);

    // Announce the firing and check the load
    tx = int'(entry[7:0]);
    rx = int'(entry[15:8]);
    step();
    firing.valid = 1'b1;
    firing.tx_profile = entry[7:0];
    firing.rx_profile = entry[15:8];
    firing.bank = 1'(model_active);
    firing.line = entry[31:16];
    step();
    firing.valid = 1'b0;
    expect_addr = 16;
    cycles = 0;
    while (!load_done) begin
      if (load.valid) begin
        if (expect_addr == 16)
          check(cycles == 2, $sformatf(
                "%s: first load word %0d cycles after the firing", what, cycles + 1));
        if (expect_addr < 256) expect_data = image_model[model_active][expect_addr];
        else if (expect_addr < 384)
          expect_data = image_model[model_active][256+128*tx+expect_addr-256];
        else expect_data = image_model[model_active][RxBase+64*rx+expect_addr-384];
        if (load.addr != 9'(expect_addr) || load.data != expect_data) begin
          check(0, $sformatf(
                "%s: load addr %0d data %h, expected addr %0d data %h",
                what,
                load.addr,
                load.data,
                expect_addr,
                expect_data
                ));
        end
        expect_addr++;
      end
      step();
      cycles++;
      if (cycles > 640) begin
        check(0, $sformatf("%s: load not done within 64 frames", what));
        break;
      end
    end
    check(expect_addr == 448, $sformatf("%s: %0d load words before done", what, expect_addr - 16));
    check(cycles == 434, $sformatf("%s: load done %0d cycles after the firing", what, cycles + 1));
  endtask

  // Read one entry of the active list outside a firing
  task automatic list_check(input int index, input string what);
    list_rd_req.valid = 1'b1;
    list_rd_req.index = 12'(index);
    step();
    list_rd_req.valid = 1'b0;
    step();
    check(list_rd_rsp.valid && list_rd_rsp.entry == list_model[model_active][index], $sformatf(
          "%s: active entry %0d = %h, expected %h",
          what,
          index,
          list_rd_rsp.entry,
          list_model[model_active][index]
          ));
  endtask

  // Poll the status until a bit takes a value
  task automatic wait_status(input int bit_index, input bit value, input string what);
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      rd(AddrStatus, status);
      polls++;
      if (polls > 20000) begin
        check_abort($sformatf("%s: status bit %0d never %0d", what, bit_index, value));
      end
    end while (status[bit_index] != value);
  endtask

  task automatic set_fetch(input int unsigned image_base, input int words,
                           input int unsigned list_base, input int entries);
    wr(AddrImageLo, image_base);
    wr(AddrImageHi, 32'h0);
    wr(AddrImageWords, 32'(words));
    wr(AddrListLo, list_base);
    wr(AddrListHi, 32'h0);
    wr(AddrListEntries, 32'(entries));
  endtask

  task automatic do_reset();
    reset_count++;
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    model_active = 0;
    model_count = 0;
    seq_index = 0;
  endtask

  logic [31:0] value;
  logic [31:0] status;
  logic [31:0] expected;
  int refused;
  int requests_before;

  initial begin
    $display("tb_cfg: %s build, %0d image words, %0d used", CfgName, ImageWords, UsedWords);

    // Check the reference CRC against the standard check value
    begin
      logic [31:0] crc;
      string check_string;
      check_string = "123456789";
      crc = '1;
      for (int i = 0; i < 9; i++) crc = crc_byte(crc, check_string[i]);
      check(~crc == 32'hCBF43926, "reference CRC check value");
    end

    step(2);
    do_reset();

    // ------------------------------------------------------------------
    $display("case: reset values and refused accesses");
    rd_check(AddrId, 32'h535A0001);
    expected = {8'(NumTx), 4'b0, 4'(Cfg.NumBeams), 8'(Cfg.NumLanes), 8'(Cfg.NumChannels)};
    rd_check(AddrBuild, expected);
    rd(AddrStatus, status);
    check(status[StHoldoff] && !status[StBankValid] && !status[StActiveBank] && !status[StBusy],
          $sformatf("status after reset %h", status));
    check(status[23:16] == probe_id, "probe ID in the status");
    wr(AddrCtrl, 32'h1, 1);
    check(run_pulses == 0, "RUN refused under holdoff");
    wr(AddrCtrl, 32'h3);
    step(2);
    check(run_pulses == 0 && stop_pulses == 1,
          "RUN with STOP under holdoff is a STOP, not refused");
    wr(18'h048, 32'h0, 1);
    check(last_waits == 4, $sformatf("unlisted register with %0d wait states", last_waits));
    rd(18'h200, value, 1);
    check(last_waits == 2, $sformatf("address outside the regions with %0d wait states", last_waits
          ));
    rd(18'h28000, value, 1);
    rd(18'h30000, value, 1);
    wr(AddrId, 32'h0, 1);
    rd_check(AddrRefused, 32'd6);
    wr(AddrRefused, 32'h0);
    rd_check(AddrRefused, 32'd0);
    rd_check(AddrCtrl, 32'h0);
    check(last_waits == 4, $sformatf("register access with %0d wait states", last_waits));

    // ------------------------------------------------------------------
    $display("case: window writes and reads with partial strobes");
    wr(ImageWindow + 18'h14, 32'hDEADBEEF);
    wr(ImageWindow + 18'h14, 32'h11223344, 0, 4'b0101);
    check(last_waits == 5, $sformatf("read-modify-write with %0d wait states", last_waits));
    rd_check(ImageWindow + 18'h14, merge(32'hDEADBEEF, 32'h11223344, 4'b0101));
    check(last_waits == 4, $sformatf("window read with %0d wait states", last_waits));
    wr(ImageWindow + 18'(4 * (ImageWords - 1)), 32'hCAFEF00D);
    check(last_waits == 3, $sformatf("window write with %0d wait states", last_waits));
    wr(ImageWindow + 18'(4 * (ImageWords - 1)), 32'h00AA0000, 0, 4'b0100);
    rd_check(ImageWindow + 18'(4 * (ImageWords - 1)), 32'hCAAAF00D);
    wr(ListWindow + 18'h18, 32'h01234567);
    wr(ListWindow + 18'h1C, 32'h89ABCDEF);
    wr(ListWindow + 18'h1C, 32'h00000055, 0, 4'b0001);
    rd_check(ListWindow + 18'h18, 32'h01234567);
    rd_check(ListWindow + 18'h1C, 32'h89ABCD55);
    wr(ListWindow + 18'h18, 32'hFF000000, 0, 4'b1000);
    rd_check(ListWindow + 18'h18, 32'hFF234567);
    rd_check(ListWindow + 18'h1C, 32'h89ABCD55);
    rd_check(ListWindow + 18'h7FF8, 32'h0, 32'h0);
    if (ImageWords < 16384) begin
      wr(ImageWindow + 18'(4 * ImageWords), 32'h0, 1);
      rd(ImageWindow + 18'(4 * ImageWords), value, 1);
    end

    // ------------------------------------------------------------------
    $display("case: random window traffic against the bank model");
    begin
      bit image_known[int];
      bit list_known [int];
      for (int w = 0; w < 64; w++) begin
        wr(ImageWindow + 18'(4 * w), 32'(w));
        image_model[1][w] = 32'(w);
        image_known[w] = 1;
        wr(ListWindow + 18'(8 * w), 32'(w));
        wr(ListWindow + 18'(8 * w + 4), ~32'(w));
        list_model[1][w]  = {~32'(w), 32'(w)};
        list_known[2*w]   = 1;
        list_known[2*w+1] = 1;
      end
      for (int i = 0; i < 400; i++) begin
        bit to_list, write, known;
        int index, half, key;
        logic [3:0] strb;
        logic [31:0] data, old;
        to_list = rnd() % 2;
        write = rnd() % 2;
        index = (rnd() % 2) ? int'(rnd() % 64) : int'(rnd() % (to_list ? 4096 : ImageWords));
        half = rnd() % 2;
        key = to_list ? 2 * index + half : index;
        known = to_list ? list_known.exists(key) : image_known.exists(key);
        strb = known ? 4'(rnd()) : 4'hF;
        data = rnd();
        if (to_list) begin
          old = half ? list_model[1][index][63:32] : list_model[1][index][31:0];
          if (write) begin
            wr(ListWindow + 18'(8 * index + 4 * half), data, 0, strb);
            if (half) list_model[1][index][63:32] = merge(old, data, strb);
            else list_model[1][index][31:0] = merge(old, data, strb);
            list_known[key] = 1;
          end else if (known) begin
            rd_check(ListWindow + 18'(8 * index + 4 * half), old);
          end else begin
            rd(ListWindow + 18'(8 * index + 4 * half), data);
          end
        end else begin
          old = image_model[1][index];
          if (write) begin
            wr(ImageWindow + 18'(4 * index), data, 0, strb);
            image_model[1][index] = merge(old, data, strb);
            image_known[key] = 1;
          end else if (known) begin
            rd_check(ImageWindow + 18'(4 * index), old);
          end else begin
            rd(ImageWindow + 18'(4 * index), data);
          end
        end
      end
    end

    // ------------------------------------------------------------------
    $display("case: DMA and receiver register forwarding");
    wr(AddrRefused, 32'h0);
    wr(18'h108, 32'hAABBCCDD);
    check(last_waits == 5, $sformatf("forwarded write with %0d wait states", last_waits));
    rd_check(18'h108, 32'hAABBCCDD);
    check(last_waits == 5, $sformatf("forwarded read with %0d wait states", last_waits));
    wr(18'h108, 32'h11223344, 0, 4'b0010);
    check(last_waits == 9, $sformatf("forwarded partial write with %0d wait states", last_waits));
    rd_check(18'h108, 32'hAABB33DD);
    check(dma_regs[12'h108>>2] == 32'hAABB33DD, "DMA register model after merge");
    wr(18'h804, 32'h76543210);
    rd_check(18'h804, 32'h76543210);
    wr(18'hA04, 32'h0000_1234);
    wr(18'hA04, 32'hFFFF_FF00, 0, 4'b0010);
    rd_check(18'hA04, 32'h0000_FF34);
    rd(18'h1FC, value, 1);
    rd_check(AddrRefused, 32'd1);

    // ------------------------------------------------------------------
    $display("case: commit pass and swap while idle");
    wr(AddrIrqEnable, 32'h1FF);
    wr(AddrIrqStatus, 32'h1FF);
    make_image(probe_id, 8);
    window_load(8);
    seq_idle = 1'b1;
    commit(8'h11, 0, 0);
    expect_result(8'h11, ValPass, "idle commit");
    model_active = 1;
    rd(AddrStatus, status);
    check(status[StActiveBank] && status[StBankValid] && !status[StHoldoff] && !status[StBusy],
          $sformatf("status after the first swap %h", status));
    check(list_length == 13'd8, $sformatf("list length %0d", list_length));
    rd_check(AddrIrqStatus, 32'h1, 32'h3);
    check(irq, "interrupt for COMMIT_DONE");
    wr(AddrIrqStatus, 32'h1);
    step(2);
    check(!irq, "interrupt cleared");
    boundary(0, "after the idle swap");
    boundary(0, "second firing");

    // ------------------------------------------------------------------
    $display("case: RUN and STOP after the holdoff is released");
    wr(AddrCtrl, 32'h1);
    wr(AddrCtrl, 32'h2);
    step(2);
    check(run_pulses == 1 && stop_pulses == 2, $sformatf(
          "RUN %0d and STOP %0d pulses", run_pulses, stop_pulses));

    // ------------------------------------------------------------------
    $display("case: RUN with STOP is a STOP, and RUN is refused while a STOP waits");
    wr(AddrRefused, 32'h0);
    wr(AddrCtrl, 32'h3);
    step(2);
    check(run_pulses == 1 && stop_pulses == 3, $sformatf(
          "RUN with STOP while idle: RUN %0d and STOP %0d pulses", run_pulses, stop_pulses));
    running  = 1'b1;
    seq_idle = 1'b0;
    wr(AddrCtrl, 32'h1);
    step(2);
    check(run_pulses == 2, "RUN while running without a waiting STOP is not refused");
    wr(AddrCtrl, 32'h2);
    wr(AddrCtrl, 32'h1, 1);
    wr(AddrCtrl, 32'h1, 1);
    wr(AddrCtrl, 32'h3);
    step(2);
    check(run_pulses == 2 && stop_pulses == 5, $sformatf(
          "RUN refused while the STOP waits: RUN %0d and STOP %0d pulses", run_pulses, stop_pulses
          ));
    rd_check(AddrRefused, 32'd2);
    running  = 1'b0;
    seq_idle = 1'b1;
    step();
    wr(AddrCtrl, 32'h1);
    step(2);
    check(run_pulses == 3, "RUN taken once the sequencer has stopped");
    running  = 1'b1;
    seq_idle = 1'b0;
    wr(AddrCtrl, 32'h3);
    running  = 1'b0;
    seq_idle = 1'b1;
    step();
    wr(AddrCtrl, 32'h1);
    step(2);
    check(run_pulses == 4 && stop_pulses == 6, "a STOP by RUN with STOP ends with the stop");
    rd_check(AddrRefused, 32'd2);

    // ------------------------------------------------------------------
    $display("case: image and list fetch in one command, swap only at a boundary");
    seq_idle = 1'b0;
    running  = 1'b1;
    make_image(probe_id, 37);
    host_put(32'h0010_0000, 32'h0020_0000);
    set_fetch(32'h0010_0000, UsedWords, 32'h0020_0000, 37);
    requests_before = fetch_requests;
    commit(8'h22, 1, 1);
    model_fetch(UsedWords, 37);
    wait_status(StSwapPending, 1, "image and list fetch");
    check(fetch_requests == requests_before + 2, "two fetch requests for one command");
    step(300);
    check(active_bank == 1'(model_active), "no swap without a boundary");
    rd(AddrResult, value);
    check(value[31:24] == 8'(model_count), "no result before the swap");
    boundary(1, "boundary with a pending swap");
    expect_result(8'h22, ValPass, "fetch commit");
    check(list_length == 13'd37, $sformatf("list length %0d after the fetch", list_length));
    boundary(0, "next firing");
    boundary(0, "third firing");

    // ------------------------------------------------------------------
    $display("case: pass in the cycle of a boundary and a commit as a line ends");
    fork
      commit(8'h23, 0, 0);
      begin
        while (!(apb_req.psel && apb_req.penable && apb_rsp.pready)) step();
        dma_line_done = 1'b1;
        step();
        dma_line_done = 1'b0;
      end
      begin
        while (!(apb_req.psel && apb_req.penable && apb_rsp.pready)) step();
        boundary(0, "boundary in the cycle of the commit write");
      end
    join
    model_fetch(0, 0);
    check(u_cfg.u_commit.validating_o, "validation still running after the boundary");
    while (!u_cfg.u_valid.done_o) step();
    boundary(0, "boundary in the cycle of the pass");
    step(20);
    boundary(1, "boundary after the pass");
    expect_result(8'h23, ValPass, "commit as a line ends");
    rd_check(AddrIrqStatus, 32'h5, 32'h5);

    // ------------------------------------------------------------------
    $display("case: a boundary in the cycle in which the swap request rises");
    commit(8'h33, 0, 0);
    model_fetch(0, 0);
    while (!u_cfg.u_valid.done_o) step();
    step(3);
    check(swap_req && !swap_req_before, "swap request rises three cycles after the pass");
    boundary(0, "boundary in the cycle in which the request rises");
    check(swap_req, "request still pending after that boundary");
    step(20);
    boundary(1, "boundary after the request");
    expect_result(8'h33, ValPass, "request raised at a boundary");

    // ------------------------------------------------------------------
    $display("case: a GROUP commit swaps at the first boundary with no group open");
    group_open = 1'b1;
    wr(AddrCommit, {16'b0, 8'h24, 8'h04});
    model_fetch(0, 0);
    wait_status(StSwapPending, 1, "GROUP commit");
    rd(AddrStatus, status);
    check(status[StGroupOpen], $sformatf("GROUP_OPEN in status %h", status));
    boundary(0, "first boundary with the group open");
    boundary(0, "second boundary with the group open");
    boundary(0, "third boundary with the group open");
    rd(AddrStatus, status);
    check(status[StSwapPending] && status[StBusy], $sformatf(
          "swap still pending with the group open, status %h", status));
    group_open = 1'b0;
    step();
    rd(AddrStatus, status);
    check(!status[StGroupOpen], $sformatf("GROUP_OPEN clear in status %h", status));
    boundary(1, "first boundary with no group open");
    expect_result(8'h24, ValPass, "GROUP commit");
    boundary(0, "firing after the GROUP swap");

    // ------------------------------------------------------------------
    $display("case: failing commits leave the active bank untouched");
    seq_idle = 1'b1;
    running  = 1'b0;
    wr(ImageWindow, 32'h0BAD_0BAD);
    image_model[1-model_active][0] = 32'h0BAD_0BAD;
    wr(AddrIrqStatus, 32'h1FF);
    commit(8'h41, 0, 0);
    expect_result(8'h41, ValBadMagic, "bad magic");
    check(active_bank == 1'(model_active), "no swap after a fail");
    rd_check(AddrIrqStatus, 32'h2, 32'h3);
    wr(ImageWindow, ImageMagic);
    image_model[1-model_active][0] = ImageMagic;
    wr(ImageWindow + 18'(4 * 200), ~image_model[1-model_active][200]);
    image_model[1-model_active][200] = ~image_model[1-model_active][200];
    commit(8'h42, 0, 0);
    expect_result(8'h42, ValBadImageCrc, "bad image CRC");
    wr(ImageWindow + 18'(4 * 200), ~image_model[1-model_active][200]);
    image_model[1-model_active][200] = ~image_model[1-model_active][200];
    wr(ListWindow + 18'h4, 32'h0010_0FA1);
    list_model[1-model_active][0][63:32] = 32'h0010_0FA1;
    commit(8'h43, 0, 0);
    expect_result(8'h43, ValBadListCrc, "bad list CRC");
    check(active_bank == 1'(model_active), "active bank kept after three fails");
    boundary(0, "active list and image after the fails");

    // ------------------------------------------------------------------
    $display("case: a waiting command behind a failing one, and a third refused");
    make_image(probe_id, 100);
    host_put(32'h0030_0000, 32'h0040_0000);
    set_fetch(32'h0030_0000, UsedWords, 32'h0040_0000, 100);
    fetch_gap = 3;
    wr(AddrFullCount, 32'h0);
    wr(AddrRefused, 32'h0);
    commit(8'h51, 0, 0);
    commit(8'h52, 1, 1);
    rd(AddrStatus, status);
    check(status[StBusy] && status[StWaiting], $sformatf("queue status %h", status));
    commit(8'h53, 0, 0, 1);
    rd_check(AddrFullCount, 32'd1);
    rd_check(AddrRefused, 32'd1);
    expect_result(8'h51, ValBadListCrc, "first of two");
    rd(AddrStatus, status);
    check(status[StBusy] && !status[StWaiting], $sformatf("second command running %h", status));
    model_fetch(UsedWords, 100);
    expect_result(8'h52, ValPass, "second of two");
    model_active = 1 - model_active;
    seq_index = 0;
    fetch_gap = 0;
    boundary(0, "bank of the second command");

    // ------------------------------------------------------------------
    $display("case: windows locked during validation (DR-09)");
    seq_idle = 1'b0;
    running  = 1'b1;
    wr(AddrRefused, 32'h0);
    commit(8'h61, 0, 0);
    step(50);
    check(u_cfg.u_valid.busy_o, "validator running");
    wr(ListWindow + 18'h0, 32'hFFFF_FFFF, 1);
    check(last_waits == 2, $sformatf("locked window with %0d wait states", last_waits));
    wr(ListWindow + 18'h4, 32'h0000_0001, 1);
    wr(ImageWindow + 18'h40, 32'h0, 1);
    rd(ListWindow, value, 1);
    wait_status(StSwapPending, 1, "locked commit");
    wr(ListWindow + 18'h8, 32'h0, 1);
    wr(ListWindow + 18'hC, 32'h0, 1, 4'b0011);
    rd_check(AddrRefused, 32'd6);
    boundary(1, "swap of the locked bank");
    expect_result(8'h61, ValPass, "locked commit");
    boundary(0, "second entry of the locked bank");

    // ------------------------------------------------------------------
    $display("case: probe change, holdoff and release");
    seq_idle = 1'b1;
    running  = 1'b0;
    wr(AddrIrqStatus, 32'h1FF);
    probe_id = 8'hC3;
    step(3);
    check(holdoff, "holdoff after a probe change");
    rd(AddrStatus, status);
    check(status[StHoldoff] && status[23:16] == 8'hC3, $sformatf(
          "status after probe change %h", status));
    rd_check(AddrIrqStatus, 32'h100, 32'h100);
    wr(AddrCtrl, 32'h1, 1);
    commit(8'h71, 0, 0);
    expect_result(8'h71, ValBadProbe, "old probe");
    check(holdoff, "holdoff kept after a bad probe");
    make_image(8'hC3, 5);
    host_put(32'h0050_0000, 32'h0060_0000);
    set_fetch(32'h0050_0000, UsedWords, 32'h0060_0000, 5);
    commit(8'h72, 1, 1);
    model_fetch(UsedWords, 5);
    expect_result(8'h72, ValPass, "new probe");
    model_active = 1 - model_active;
    seq_index = 0;
    step(2);
    check(!holdoff, "holdoff released by the matching swap");
    wr(AddrCtrl, 32'h1);
    wr(AddrCtrl, 32'h2);
    boundary(0, "bank of the new probe");

    // ------------------------------------------------------------------
    $display("case: fetch errors");
    fetch_error_after = 2;
    set_fetch(32'h0050_0000, UsedWords, 32'h0060_0000, 5);
    commit(8'h81, 1, 0);
    expect_result(8'h81, ValFetchError, "RRESP error");
    fetch_error_after = 1 << 20;
    commit(8'h86, 1, 1);
    expect_result(8'h86, ValFetchError, "RRESP error reported after the last beat");
    fetch_error_after = -1;
    for (int w = 0; w < UsedWords; w++) image_model[1-model_active][w] = 'x;
    wr(ImageWindow + 18'h20, 32'h1357_9BDF);
    image_model[1-model_active][8] = 32'h1357_9BDF;
    requests_before = fetch_requests;
    set_fetch(32'h0050_0000, ImageWords + 1, 32'h0060_0000, 5);
    commit(8'h82, 1, 0);
    expect_result(8'h82, ValFetchError, "image too long");
    set_fetch(32'h0050_0000, 16, 32'h0060_0000, 4097);
    commit(8'h83, 1, 1);
    expect_result(8'h83, ValFetchError, "list too long");
    check(fetch_requests == requests_before, "no fetch for a fetch that is too long");
    rd_check(ImageWindow + 18'h20, 32'h1357_9BDF);
    check(active_bank == 1'(model_active), "active bank kept after fetch errors");
    boundary(0, "active bank after fetch errors");

    // ------------------------------------------------------------------
    $display("case: short fetches write only the words asked for");
    wr(ImageWindow + 18'h28, 32'hA5A5_0010);
    wr(ImageWindow + 18'h2C, 32'hA5A5_0011);
    wr(ListWindow + 18'h18, 32'h5A5A_0030);
    wr(ListWindow + 18'h1C, 32'h5A5A_0031);
    set_fetch(32'h0050_0000, 10, 32'h0060_0000, 3);
    commit(8'h84, 1, 1);
    expect_result(8'h84, ValBadImageCrc, "short fetch");
    for (int w = 0; w < 10; w++) rd_check(ImageWindow + 18'(4 * w), image_a[w]);
    rd_check(ImageWindow + 18'h28, 32'hA5A5_0010);
    rd_check(ImageWindow + 18'h2C, 32'hA5A5_0011);
    for (int j = 0; j < 3; j++) begin
      rd_check(ListWindow + 18'(8 * j), list_a[j][31:0]);
      rd_check(ListWindow + 18'(8 * j + 4), list_a[j][63:32]);
    end
    rd_check(ListWindow + 18'h18, 32'h5A5A_0030);
    rd_check(ListWindow + 18'h1C, 32'h5A5A_0031);

    // ------------------------------------------------------------------
    $display("case: probe change while a swap is pending keeps the holdoff");
    seq_idle = 1'b0;
    running  = 1'b1;
    make_image(8'hC3, 6);
    host_put(32'h0090_0000, 32'h00A0_0000);
    set_fetch(32'h0090_0000, UsedWords, 32'h00A0_0000, 6);
    commit(8'h85, 1, 1);
    model_fetch(UsedWords, 6);
    wait_status(StSwapPending, 1, "commit before the probe change");
    check(!holdoff, "no holdoff before the probe change");
    probe_id = 8'h3C;
    step(3);
    check(holdoff, "holdoff after the probe change");
    boundary(1, "swap after the probe change");
    expect_result(8'h85, ValPass, "commit validated against the old probe");
    step(2);
    check(holdoff, "holdoff kept by a swap validated against the old probe");
    wr(AddrCtrl, 32'h1, 1);
    probe_id = 8'hC3;
    seq_idle = 1'b1;
    running  = 1'b0;

    // ------------------------------------------------------------------
    $display("case: a full-length list replaced by another");
    for (int round = 0; round < 2; round++) begin
      make_image(8'hC3, 4096);
      host_put(32'h00B0_0000, 32'h00C0_0000);
      set_fetch(32'h00B0_0000, UsedWords, 32'h00C0_0000, 4096);
      commit(8'(8'hA0 + round), 1, 1);
      model_fetch(UsedWords, 4096);
      expect_result(8'(8'hA0 + round), ValPass, "full-length list");
      model_active = 1 - model_active;
      seq_index = 0;
      check(list_length == 13'd4096, $sformatf("list length %0d", list_length));
      list_check(0, "full-length list");
      list_check(2047, "full-length list");
      list_check(4095, "full-length list");
    end

    // ------------------------------------------------------------------
    $display("case: reset in the middle of a command");
    make_image(8'hC3, 9);
    host_put(32'h0070_0000, 32'h0080_0000);
    set_fetch(32'h0070_0000, UsedWords, 32'h0080_0000, 9);
    fetch_gap = 4;
    commit(8'h91, 1, 1);
    step(200);
    check(u_cfg.u_commit.busy_o && !u_cfg.u_commit.validating_o, "fetch in progress at the reset");
    reset_count++;
    rst_n = 1'b0;
    step(3);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = 1'b0;
    apb_req.paddr = AddrStatus;
    step();
    rst_n = 1'b1;
    model_active = 0;
    model_count = 0;
    seq_index = 0;
    fetch_gap = 0;
    apb_req.penable = 1'b1;
    begin
      int waits;
      waits = 0;
      do begin
        step();
        waits++;
      end while (!apb_rsp.pready && waits < 50);
      check(apb_rsp.pready && !apb_rsp.pslverr, "first access after reset completes");
      check(
          apb_rsp.prdata[StHoldoff] && !apb_rsp.prdata[StBankValid] && !apb_rsp.prdata[StBusy]
            && !apb_rsp.prdata[StActiveBank],
          $sformatf("status after reset %h", apb_rsp.prdata));
      step();
      apb_req.psel = 1'b0;
      apb_req.penable = 1'b0;
    end
    rd_check(AddrResult, 32'h0);
    check(!fetch_req.valid && !swap_req, "no fetch or swap after reset");
    step(100);
    make_image(8'hC3, 9);
    host_put(32'h0070_0000, 32'h0080_0000);
    set_fetch(32'h0070_0000, UsedWords, 32'h0080_0000, 9);
    commit(8'h92, 1, 1);
    model_fetch(UsedWords, 9);
    expect_result(8'h92, ValPass, "commit after reset");
    model_active = 1;
    seq_index = 0;
    check(!holdoff, "holdoff released after reset");
    boundary(0, "bank loaded after reset");

    // ------------------------------------------------------------------
    $display("case: status, sticky bits and counters");
    sum_sat = 1'b1;
    step();
    sum_sat = 1'b0;
    delay_range = 1'b1;
    step();
    delay_range = 1'b0;
    tx_fault = 1'b1;
    firing_count = 32'd77;
    step(2);
    rd_check(AddrSumSat, 32'd1);
    rd_check(AddrSticky, 32'h3);
    rd_check(AddrFiringCount, 32'd77);
    rd(AddrStatus, status);
    check(status[10] && status[11], $sformatf("DELAY_RANGE and TX_FAULT in status %h", status));
    rd_check(AddrIrqStatus, 32'h0C0, 32'h0C0);
    wr(AddrIrqStatus, 32'h13F);
    wr(AddrIrqEnable, 32'h13F);
    step(2);
    check(!irq, "interrupt masked by IRQ_ENABLE");
    wr(AddrIrqEnable, 32'h080, 0, 4'b0001);
    step(2);
    check(irq, "interrupt for an enabled TX_FAULT");
    rd_check(AddrIrqEnable, 32'h180);
    wr(AddrIrqStatus, 32'h080);
    step(2);
    check(!irq, "interrupt cleared with its status bit");
    wr(AddrSticky, 32'h1);
    rd_check(AddrSticky, 32'h2);
    wr(AddrSumSat, 32'h0);
    rd_check(AddrSumSat, 32'd0);
    tx_fault = 1'b0;

    // ------------------------------------------------------------------
    $display("case: compound saturations");
    rd_check(AddrCmpSat, 32'd0);
    rd_check(AddrSticky, 32'h2);
    cmp_sat = '1;
    step();
    cmp_sat = '0;
    step();
    cmp_sat = Cfg.NumBeams'(1);
    step();
    cmp_sat = Cfg.NumBeams'(2);
    step();
    cmp_sat = '0;
    rd_check(AddrCmpSat, 32'(Cfg.NumBeams + 2));
    rd_check(AddrSticky, 32'hA);
    wr(AddrSticky, 32'h8);
    rd_check(AddrSticky, 32'h2);
    wr(AddrCmpSat, 32'h0);
    rd_check(AddrCmpSat, 32'd0);
    wr(AddrSticky, 32'h2);

    // ------------------------------------------------------------------
    $display("case: transmit safety registers, keys and refusals");
    begin
      int kicks_before;
      int clears_before;
      rd_check(AddrTxCtrl, 32'h0);
      check(!tx_enable, "transmit disabled after reset");
      wr(AddrTxCtrl, 32'h1);
      rd_check(AddrTxCtrl, 32'h1);
      check(tx_enable, "transmit enable follows TX_CTRL");
      kicks_before = kicks;
      wr(AddrTxKick, KickKey);
      wr(AddrTxKick, 32'h1234_5678, 1);
      wr(AddrTxKick, KickKey, 1, 4'b0111);
      step(2);
      check(kicks == kicks_before + 1, $sformatf("%0d kicks for one good key", kicks - kicks_before
            ));
      clears_before = clears;
      tx_violation  = 1'b1;
      wr(AddrTxClear, ClearKey, 1);
      tx_violation = 1'b0;
      wr(AddrTxClear, 32'h0, 1);
      wr(AddrTxClear, ClearKey);
      step(2);
      check(clears == clears_before + 1, $sformatf(
            "%0d clears for one accepted key", clears - clears_before));

      // A violation up to the cycle before the access holds the clear back, one in the access
      // cycle refuses it as the safety unit drops it, and one after it changes nothing
      for (int offset = -1; offset <= 1; offset++) begin
        bit clear_in_violation;
        clears_before = clears;
        clear_in_violation = 1'b0;
        tx_violation = (offset == -1);
        fork
          wr(AddrTxClear, ClearKey, offset <= 0);
          begin
            while (!u_cfg.u_regs.access_i) step();
            tx_violation = (offset == 0);
            if (tx_clear && tx_violation) clear_in_violation = 1'b1;
            step();
            tx_violation = (offset == 1);
            step();
            tx_violation = 1'b0;
          end
        join
        step(2);
        check(
            clears == clears_before + int'(offset >= 0), $sformatf(
            "violation %0d cycles from the access: %0d clears sent", offset, clears - clears_before
            ));
        check(clear_in_violation == (offset == 0), $sformatf(
              "violation %0d cycles from the access: clear sent in a violation %0d",
              offset,
              clear_in_violation
              ));
      end
      tx_fault = 1'b1;
      tx_violation = 1'b1;
      tx_cause = 5'b10101;
      step(2);
      rd_check(AddrTxStatus, 32'h0000_0315);
      rd(AddrStatus, status);
      check(status[11], "TX_FAULT in status");
      check(bank_valid && !holdoff, "bank valid and holdoff clear before the RUN under a fault");
      wr(AddrCtrl, 32'h1, 1);
      wr(AddrTxStatus, 32'h0, 1);
      tx_fault = 1'b0;
      tx_violation = 1'b0;
      tx_cause = '0;
      duty_used = 24'hABC123;
      step(2);
      rd_check(AddrTxDutyUsed, 32'h00AB_C123);
      duty_used = '0;
      rd_check(AddrTxLimits, {8'd10, 4'd8, 2'b0, 2'd3, 16'hFFFF});
      rd_check(AddrTxDutyMax, 32'h00FF_FFFF);
      rd_check(AddrTxWatchdog, 32'h00FF_FFFF);
      wr(AddrTxCtrl, 32'h0);
      check(!tx_enable, "transmit disabled again");
    end

    step(10);
    $display("tb_cfg: %s build, %0d cycles", CfgName, cycle);
    check_verdict(checks_made);
  end

endmodule
