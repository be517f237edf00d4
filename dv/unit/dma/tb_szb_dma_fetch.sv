// DMA read side testbench

`timescale 1ns / 1ps

module tb_szb_dma_fetch;
  import szb_pkg::*;

`ifdef SZB_REDUCED
  localparam szb_cfg_t Cfg = SzbCfgReduced;
`else
  localparam szb_cfg_t Cfg = SzbCfgFull;
`endif
  localparam int NumBeams = Cfg.NumBeams;
  localparam longint WatchdogCycles = 400_000;
  localparam logic [39:0] RingBase = 40'h00_4000_0000;
  localparam logic [39:0] TableBase = 40'h02_0000_0000;
  localparam int RingLog2 = 6;
  localparam logic [1:0] RespSlverr = 2'b10;

  // Descriptors given per round, which the pool always has room for
  localparam int RoundDescriptors = 8;

  // Image and list fetch of one commit, 12,544 words in all
  localparam int ImageBeats = 2112;
  localparam int ListBeats = 1024;

  // Longest burst, reads in flight, and the cycles the unit may take to turn a
  // register write or an accepted address into its next read address
  localparam int MaxBurstBeats = 16;
  localparam int MaxReads = 8;
  localparam int IssueCycles = 8;
  localparam int NoticeCycles = 4;

  // Register offsets
  localparam logic [11:0] RegCtrl = 12'h100;
  localparam logic [11:0] RegStatus = 12'h104;
  localparam logic [11:0] RegBaseLo = 12'h108;
  localparam logic [11:0] RegBaseHi = 12'h10C;
  localparam logic [11:0] RegSizeLog2 = 12'h110;
  localparam logic [11:0] RegProd = 12'h114;
  localparam logic [11:0] RegFetch = 12'h118;
  localparam logic [31:0] CtrlEnable = 32'h1;
  localparam logic [31:0] CtrlRestart = 32'h4;

  // Clock, reset and watchdog
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  longint reset_release = 0;

  localparam string UnitName = "dma_fetch";
  localparam int UnitErrorsShown = 40;
  `include "szb_unit_check.svh"

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) check_abort($sformatf("watchdog expired at cycle %0d", cycle));
  end

  // Count an error with its cycle
  function automatic void fail(string message);
    check_fail($sformatf("[%0d] %s", cycle, message));
    if (errors > UnitErrorsShown) check_abort("too many errors");
  endfunction

  // Seeded generator
  int unsigned gen_state = 32'h2468_ace1;

  function automatic int unsigned gen_next();
    gen_state ^= gen_state << 13;
    gen_state ^= gen_state >> 17;
    gen_state ^= gen_state << 5;
    return gen_state;
  endfunction

  function automatic bit chance(int percent);
    return (gen_next() % 100) < 32'(percent);
  endfunction

  // Memory contents, a hash of the beat address
  function automatic logic [127:0] table_beat(logic [39:0] addr);
    logic [127:0] beat;
    logic [ 31:0] h;
    h = addr[35:4] ^ 32'h5bd1_e995;
    for (int word = 0; word < 4; word++) begin
      h ^= h << 13;
      h ^= h >> 17;
      h ^= h << 5;
      beat[word*32+:32] = h + 32'(word);
    end
    return beat;
  endfunction

  // A descriptor as the host gives it: a buffer of 4 KB, DONE clear
  function automatic logic [127:0] desc_beat(logic [39:0] addr);
    logic [127:0] beat;
    beat = '0;
    if (addr[4] == 1'b0) begin
      beat[31:0]  = 32'(addr[9:5]) << 12;
      beat[39:32] = 8'h10;
      beat[95:64] = 32'h0000_1000;
    end
    return beat;
  endfunction

  function automatic bit is_ring(logic [39:0] addr);
    return (addr >= RingBase) && (addr < RingBase + 40'(32 << RingLog2));
  endfunction

  // Device under test
  szb_beam_t [NumBeams-1:0] beam;
  logic [NumBeams-1:0] cmp_drop;
  szb_axi_req_t axi_req;
  szb_axi_rsp_t axi_rsp;
  szb_reg_req_t reg_req;
  szb_reg_rsp_t reg_rsp;
  szb_fetch_req_t fetch_req;
  logic fetch_ack;
  logic fetch_beat_valid;
  logic [127:0] fetch_beat_data;
  logic fetch_beat_ready;
  logic fetch_done;
  logic fetch_error;
  logic dma_idle;
  logic dma_halted;
  logic line_done;
  logic line_drop;
  logic halt;

  assign beam = '0;
  assign cmp_drop = '0;

  szb_dma #(
      .Cfg(Cfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .beam_i            (beam),
      .cmp_drop_i        (cmp_drop),
      .axi_req_o         (axi_req),
      .axi_rsp_i         (axi_rsp),
      .reg_req_i         (reg_req),
      .reg_rsp_o         (reg_rsp),
      .fetch_req_i       (fetch_req),
      .fetch_ack_o       (fetch_ack),
      .fetch_beat_valid_o(fetch_beat_valid),
      .fetch_beat_data_o (fetch_beat_data),
      .fetch_beat_ready_i(fetch_beat_ready),
      .fetch_done_o      (fetch_done),
      .fetch_error_o     (fetch_error),
      .idle_o            (dma_idle),
      .halted_o          (dma_halted),
      .line_done_o       (line_done),
      .line_drop_o       (line_drop),
      .halt_o            (halt)
  );

  // ------------------------------------------------------------------
  // Host memory, reads only, in order, one beat per cycle at most
  // ------------------------------------------------------------------
  typedef struct {
    logic [39:0] addr;
    int beats;
    bit ring;
    int desc_number;
    longint answer_at;
  } read_t;

  read_t reads[$];
  int beat_index = 0;
  int read_latency = 4;
  int ar_ready_percent = 100;
  int r_gap_percent = 0;
  logic [39:0] error_beat_addr = '1;

  // Traffic seen at the port
  int table_beats_owed = 0;
  int table_reads_owed = 0;
  int desc_reads_owed = 0;
  int desc_issued = 0;
  int desc_returned = 0;
  int desc_reads_total = 0;
  bit last_ar_table = 0;
  longint desc_deadline[int];
  bit ar_shown = 0;
  int late_reads = 0;
  int rready_low = 0;
  int table_twice = 0;
  int worst_desc_margin = 1 << 30;

  // Descriptors the host has given since the last restart, and since when one is owed
  int host_prod = 0;
  bit desc_owed = 0;
  longint owed_since = 0;
  bit check_deadlines = 0;

  // Start the deadline of the next descriptor read from what the port owes now
  function automatic void owe_next(longint now);
    int table_ahead;
    int desc_ahead;
    int reads_ahead;
    desc_owed = (desc_issued < host_prod);
    if (!desc_owed) return;
    owed_since  = now;
    table_ahead = table_beats_owed;
    desc_ahead  = desc_reads_owed;
    if (axi_req.ar_valid && !is_ring(axi_req.ar.addr)) table_ahead += int'(axi_req.ar.len) + 1;
    if (axi_req.ar_valid && is_ring(axi_req.ar.addr)) desc_ahead++;
    reads_ahead = table_reads_owed + desc_ahead + int'(axi_req.ar_valid);
    desc_deadline[desc_issued] = now + table_ahead + MaxBurstBeats + 2 * (desc_ahead + 1) +
        read_latency + IssueCycles;

    // With every read slot taken, the read waits for the oldest to return
    if (reads_ahead >= MaxReads) desc_deadline[desc_issued] += read_latency;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reads.delete();
      beat_index = 0;
      ar_shown = 0;
      table_beats_owed = 0;
      table_reads_owed = 0;
      desc_reads_owed = 0;
      axi_rsp <= '0;
    end else begin
      bit offer;

      // Allow a table read after a table read only when no descriptor read waits
      if (axi_req.ar_valid && !ar_shown) begin
        bit twice;
        twice = !is_ring(axi_req.ar.addr) && last_ar_table && desc_owed &&
            (owed_since + NoticeCycles <= cycle);
        checks_made++;
        if (twice) begin
          table_twice++;
          if (table_twice == 1) begin
            fail($sformatf(
                 "second table read in a row while descriptor %0d waits since %0d",
                 desc_issued,
                 owed_since
                 ));
          end
        end
      end
      ar_shown = axi_req.ar_valid && !axi_rsp.ar_ready;

      // Accept a read address
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        read_t read;
        read.addr = axi_req.ar.addr;
        read.beats = int'(axi_req.ar.len) + 1;
        read.ring = is_ring(read.addr);
        read.desc_number = read.ring ? desc_issued : -1;
        read.answer_at = cycle + longint'(read_latency);
        check(axi_req.ar.id == '0 && axi_req.ar.burst == AxiBurstIncr && axi_req.ar.size == 3'd4,
              "read address fields");
        if (read.ring) begin
          check(read.beats == 2, $sformatf("descriptor read of %0d beats", read.beats));
          check(desc_issued < host_prod, "descriptor read beyond RING_PROD");
          desc_issued++;
          desc_reads_owed++;
          desc_reads_total++;
          last_ar_table = 0;
        end else begin
          check(read.addr >= TableBase, $sformatf("read of %h outside ring and tables", read.addr));
          table_beats_owed += read.beats;
          table_reads_owed++;
          last_ar_table = 1;
        end
        reads.push_back(read);
      end

      // Take the beat offered in the last cycle
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        if (reads[0].ring) begin
          if (beat_index == 1) begin
            int number;
            number = reads[0].desc_number;
            desc_reads_owed--;
            desc_returned++;
            if (check_deadlines && desc_deadline.exists(number)) begin
              int margin;
              margin = int'(desc_deadline[number] - cycle);
              if (margin < worst_desc_margin) worst_desc_margin = margin;
              checks_made++;
              if (margin < 0) begin
                late_reads++;
                if (late_reads == 1) begin
                  fail($sformatf(
                       "descriptor read %0d returned %0d cycles after its bound", number, -margin));
                end
              end
            end
            desc_deadline.delete(number);
          end
        end else begin
          table_beats_owed--;
        end
        beat_index++;
        if (beat_index == reads[0].beats) begin
          if (!reads[0].ring) table_reads_owed--;
          reads.pop_front();
          beat_index = 0;
        end
      end

      // Start the next descriptor deadline
      if (axi_req.ar_valid && axi_rsp.ar_ready && is_ring(axi_req.ar.addr)) owe_next(cycle);

      // Offer the next beat, or hold one not taken
      if (axi_rsp.r_valid && !axi_req.r_ready) begin
        offer = 1;
      end else begin
        offer = (reads.size() > 0) && (cycle >= reads[0].answer_at) && !chance(r_gap_percent);
        if (offer) begin
          logic [39:0] addr;
          addr = reads[0].addr + 40'(beat_index * 16);
          axi_rsp.r.data <= reads[0].ring ? desc_beat(addr) : table_beat(addr);
          axi_rsp.r.resp <= (addr == error_beat_addr) ? RespSlverr : AxiRespOkay;
          axi_rsp.r.last <= (beat_index == reads[0].beats - 1);
          axi_rsp.r.id   <= '0;
        end
      end
      axi_rsp.r_valid  <= offer;
      axi_rsp.ar_ready <= chance(ar_ready_percent);
    end
  end

  // ------------------------------------------------------------------
  // Port rules
  // ------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      // RREADY rises one cycle after reset and stays high
      if (cycle > reset_release + 1) begin
        checks_made++;
        if (!axi_req.r_ready) begin
          rready_low++;
          if (rready_low == 1) fail("RREADY low out of reset");
        end
      end
      check(!axi_req.aw_valid && !axi_req.w_valid, "write without a line");
    end
  end

  // ------------------------------------------------------------------
  // Configuration unit model: one beat held while its words are written
  // ------------------------------------------------------------------
  int words_per_beat = 4;
  int writer_left = 0;
  int ready_percent = 100;
  bit consumer_random = 0;
  bit fetch_running = 0;
  bit fetch_started = 0;
  int starved = 0;
  int handed = 0;
  int fetch_beats = 0;
  logic [39:0] fetch_addr;
  bit done_seen = 0;
  bit error_seen = 0;
  bit consumer_gate = 1;

  assign fetch_beat_ready = rst_n && consumer_gate && (writer_left <= 1);

  always @(posedge clk) begin
    if (!rst_n) begin
      writer_left   <= 0;
      consumer_gate <= 1'b1;
    end else begin
      if (fetch_beat_valid && fetch_beat_ready) begin
        logic [127:0] want;
        want = table_beat(fetch_addr + 40'(handed * 16));
        check(fetch_running, "table beat outside a fetch");
        check(fetch_beat_data == want, $sformatf("table beat %0d data", handed));
        handed++;
        fetch_started = 1;
        writer_left <= words_per_beat;
      end else if (writer_left > 0) begin
        writer_left <= writer_left - 1;
      end
      if (fetch_started && (handed < fetch_beats) && fetch_beat_ready && !fetch_beat_valid) begin
        starved++;
      end
      if (fetch_done) begin
        check(fetch_running && !done_seen, "fetch done outside a fetch");
        done_seen  = 1;
        error_seen = fetch_error;
      end
      consumer_gate <= !consumer_random || chance(ready_percent);
    end
  end

  // Run one table fetch and check its beats, its end and its pace
  task automatic table_fetch(string name, logic [39:0] addr, int beats, bit to_list,
                             bit expect_error, int starve_limit);
    longint start;
    words_per_beat = to_list ? 2 : 4;
    fetch_addr = addr;
    handed = 0;
    fetch_beats = beats;
    starved = 0;
    done_seen = 0;
    error_seen = 0;
    fetch_started = 0;
    fetch_running = 1;
    start = cycle;
    fetch_req <= '{valid: 1'b1, addr: addr, beats: 16'(beats), to_list: to_list};
    do @(posedge clk); while (!fetch_ack);
    fetch_req <= '0;
    while (!done_seen) begin
      @(posedge clk);
      if (cycle - start > 200_000) begin
        fail($sformatf("%s: fetch never ended", name));
        break;
      end
    end
    fetch_running = 0;
    check(handed == beats, $sformatf("%s: %0d of %0d beats handed over", name, handed, beats));
    check(error_seen == expect_error, $sformatf(
          "%s: error %0d, expected %0d", name, error_seen, expect_error));
    if (starve_limit >= 0) begin
      check(starved <= starve_limit, $sformatf(
            "%s: the writer waited %0d cycles for beats (limit %0d)", name, starved, starve_limit));
    end
    $display("[%0d] %s: %0d beats in %0d cycles, writer waited %0d cycles, error %0d", cycle, name,
             handed, cycle - start, starved, error_seen);
  endtask

  // ------------------------------------------------------------------
  // Register bus and host
  // ------------------------------------------------------------------
  bit reg_lock = 0;

  task automatic reg_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata);
    while (reg_lock) @(posedge clk);
    reg_lock = 1;
    reg_req <= '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    do @(posedge clk); while (!reg_rsp.ready);
    rdata = reg_rsp.rdata;
    check(!reg_rsp.error, $sformatf("register access %h refused", addr));
    reg_req <= '0;
    @(posedge clk);
    reg_lock = 0;
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] wdata);
    logic [31:0] rdata;
    reg_access(1, addr, wdata, rdata);
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] rdata);
    reg_access(0, addr, '0, rdata);
  endtask

  task automatic ring_setup();
    reg_write(RegCtrl, 32'h0);
    reg_write(RegBaseLo, RingBase[31:0]);
    reg_write(RegBaseHi, 32'(RingBase[39:32]));
    reg_write(RegSizeLog2, 32'(RingLog2));
    reg_write(RegCtrl, CtrlEnable);
  endtask

  // Give descriptors and wait until the pool holds them
  task automatic give_round(int round);
    logic [31:0] fetched;
    longint start;
    reg_write(RegProd, 32'(RoundDescriptors));
    host_prod = RoundDescriptors;
    owe_next(cycle);
    start = cycle;
    do begin
      reg_read(RegFetch, fetched);
      if (cycle - start > 20_000) begin
        fail($sformatf("round %0d: RING_FETCH stays at %0d", round, fetched[15:0]));
        break;
      end
    end while (fetched[15:0] != 16'(RoundDescriptors));
  endtask

  // Empty the pool, so that the prefetch can run again
  task automatic restart_ring();
    logic [31:0] status;
    logic [31:0] fetched;
    longint start;
    host_prod = 0;
    desc_owed = 0;
    reg_write(RegCtrl, CtrlEnable | CtrlRestart);
    start = cycle;
    do begin
      reg_read(RegStatus, status);
      reg_read(RegFetch, fetched);
      if (cycle - start > 20_000) begin
        fail("restart never took effect");
        break;
      end
    end while (status[4] || (fetched[15:0] != '0));
    check(desc_returned == desc_issued, "descriptor read in flight after a restart");
    desc_issued   = 0;
    desc_returned = 0;
  endtask

  // Keep the descriptor prefetch busy while a table fetch runs
  bit host_busy = 0;
  int rounds = 0;

  task automatic host_rounds();
    while (host_busy) begin
      give_round(rounds);
      rounds++;
      restart_ring();
    end
  endtask

  // Run a commit's image and list fetch beside the prefetch
  task automatic commit_fetch(string name, logic [39:0] base, int starve_limit);
    host_busy = 1;
    rounds = 0;
    fork
      host_rounds();
      begin
        table_fetch({name, " image"}, base, ImageBeats, 0, 0, starve_limit);
        table_fetch({name, " list"}, base + 40'(ImageBeats * 16), ListBeats, 1, 0, starve_limit);
        host_busy = 0;
      end
    join
    $display("[%0d] %s: %0d descriptor rounds beside the fetch", cycle, name, rounds);
  endtask

  // Report the port rules broken so far
  task automatic port_summary(string name);
    $display(
        "[%0d] %s, so far: RREADY low in %0d cycles, %0d table reads in a row past a waiting descriptor, %0d descriptor reads late",
        cycle, name, rready_low, table_twice, late_reads);
  endtask

  // ------------------------------------------------------------------
  // Phases
  // ------------------------------------------------------------------
  initial begin
    reg_req   = '0;
    fetch_req = '0;
    axi_rsp   = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    reset_release = cycle;
    $display("%s: %0d beams, %0d descriptors per round", UnitName, NumBeams, RoundDescriptors);
    ring_setup();

    // Prompt host: every descriptor read within its bound, and the writer never waits
    $display("[%0d] prompt host, read latency %0d", cycle, read_latency);
    check_deadlines = 1;
    commit_fetch("prompt", TableBase, 0);
    check_deadlines = 0;
    check(desc_reads_total >= 4 * RoundDescriptors, $sformatf(
          "only %0d descriptor reads beside the fetch", desc_reads_total));
    $display("[%0d] worst descriptor read margin %0d cycles, %0d descriptor reads", cycle,
             worst_desc_margin, desc_reads_total);
    port_summary("prompt");

    // Slower host, still prompt enough for the buffer
    read_latency = 12;
    if ($value$plusargs("latency=%d", read_latency)) begin
      $display("[%0d] read latency %0d from the command line", cycle, read_latency);
    end
    $display("[%0d] prompt host, read latency %0d", cycle, read_latency);
    worst_desc_margin = 1 << 30;
    check_deadlines   = 1;
    commit_fetch("slower", TableBase + 40'h10_0000, 0);
    check_deadlines = 0;
    $display("[%0d] worst descriptor read margin %0d cycles", cycle, worst_desc_margin);
    port_summary("slower");

    // Stalling host and writer, bursts cut at 4 KB, an error response
    read_latency = 20;
    ar_ready_percent = 60;
    r_gap_percent = 30;
    consumer_random = 1;
    ready_percent = 50;
    $display("[%0d] stalling host and writer", cycle);
    host_busy = 1;
    rounds = 0;
    fork
      host_rounds();
      begin
        table_fetch("stalled", TableBase + 40'hFD0, 300, 0, 0, -1);
        error_beat_addr = TableBase + 40'h2_0000 + 40'h50;
        table_fetch("error", TableBase + 40'h2_0000, 40, 1, 1, -1);
        error_beat_addr = '1;
        table_fetch("after error", TableBase + 40'h3_0FF0, 37, 1, 0, -1);
        host_busy = 0;
      end
    join
    $display("[%0d] stalled: %0d descriptor rounds beside the fetches", cycle, rounds);
    port_summary("stalled");

    repeat (50) @(posedge clk);
    check(dma_idle, "not idle at the end");
    check_verdict(checks_made);
  end

endmodule
