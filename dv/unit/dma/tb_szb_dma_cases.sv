// DMA directed cases

`timescale 1ns / 1ps

module tb_szb_dma_cases;
  import szb_pkg::*;

`ifdef SZB_REDUCED
  localparam szb_cfg_t Cfg = SzbCfgReduced;
`else
  localparam szb_cfg_t Cfg = SzbCfgFull;
`endif
  localparam int NumBeams = Cfg.NumBeams;
  localparam longint WatchdogCycles = 600_000;
  localparam logic [39:0] RingBase = 40'h00_4000_0000;
  localparam logic [39:0] RingLimit = RingBase + 40'h2_0000;
  localparam logic [39:0] BufferBase = 40'h10_0000_0000;
  localparam logic [39:0] BufferLimit = BufferBase + 40'h1000_0000;
  localparam logic [39:0] TableBase = 40'h02_0000_0000;
  localparam logic [31:0] LargeCapacity = 32'h0000_1000;
  localparam logic [31:0] SmallCapacity = 32'd64;
  localparam logic [1:0] RespSlverr = 2'b10;

  // Table buffer and handover of the read side
  localparam int TableBeatsHeld = 32 + 2;

  // Register offsets
  localparam logic [11:0] RegCtrl = 12'h100;
  localparam logic [11:0] RegStatus = 12'h104;
  localparam logic [11:0] RegBaseLo = 12'h108;
  localparam logic [11:0] RegBaseHi = 12'h10C;
  localparam logic [11:0] RegSizeLog2 = 12'h110;
  localparam logic [11:0] RegProd = 12'h114;
  localparam logic [11:0] RegFetch = 12'h118;
  localparam logic [11:0] RegDone = 12'h11C;
  localparam logic [11:0] RegDropNobuf = 12'h120;
  localparam logic [11:0] RegPublished = 12'h134;
  localparam logic [11:0] RegDropCompound = 12'h138;
  localparam logic [31:0] CtrlEnable = 32'h1;
  localparam logic [31:0] CtrlRestart = 32'h4;

  // DMA_STATUS bits
  localparam int StatusIdle = 0;
  localparam int StatusHalted = 1;
  localparam int StatusFetchError = 2;
  localparam int StatusWbError = 3;
  localparam int StatusRestarting = 4;
  localparam int StatusDoneFetched = 5;

  // Drop counter order
  localparam int DropNobuf = 0;
  localparam int DropOverflow = 1;
  localparam int DropBresp = 2;
  localparam int DropHalted = 3;
  localparam int DropSize = 4;

  // Clock, reset and watchdog
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  localparam string UnitName = "dma_cases";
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
  int unsigned gen_state = 32'h1357_9bdf;

  function automatic int unsigned gen_next();
    gen_state ^= gen_state << 13;
    gen_state ^= gen_state >> 17;
    gen_state ^= gen_state << 5;
    return gen_state;
  endfunction

  function automatic int gen_range(int lo, int hi);
    return lo + int'(gen_next() % (hi - lo + 1));
  endfunction

  // Sample value of a line, recomputed by the checker
  function automatic logic [31:0] sample_value(logic [31:0] firing, int beam, int index);
    logic [31:0] h;
    h = firing * 32'h9E37_79B1 ^ (32'(beam) << 28) ^ (32'(index) * 32'h85EB_CA6B);
    h ^= h >> 15;
    h *= 32'hC2B2_AE35;
    h ^= h >> 13;
    return h;
  endfunction

  // Device under test
  szb_beam_t [NumBeams-1:0] beam;
  szb_beam_t beam_drive[NumBeams];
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

  always_comb begin
    for (int b = 0; b < NumBeams; b++) beam[b] = beam_drive[b];
  end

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
  // Host memory
  // ------------------------------------------------------------------
  logic [127:0] mem[bit [35:0]];

  bit aw_open = 1;
  int b_latency_min = 1;
  int b_latency_max = 1;
  int r_latency = 4;
  logic [39:0] werr_lo = '1;
  logic [39:0] werr_hi = '0;
  logic [39:0] rerr_lo = '1;
  logic [39:0] rerr_hi = '0;
  logic [39:0] w_hold_addr = '1;
  bit w_hold_armed = 0;
  bit w_hold = 0;
  logic [39:0] b_hold_addr = '1;
  bit b_hold_armed = 0;
  bit b_hold = 0;
  int werr_hits = 0;
  longint b_hold_fire = -1;

  typedef struct {
    logic [39:0] addr;
    int len;
    int got;
    bit err;
  } wburst_t;
  typedef struct {
    longint due;
    logic [1:0] resp;
    logic [39:0] addr;
  } bresp_t;
  typedef struct {
    logic [39:0] addr;
    int len;
    longint due;
    bit table_read;
  } rburst_t;

  wburst_t wq[$];
  bresp_t bq[$];
  rburst_t rq[$];
  int r_beat;

  // Ring writes seen at the port, and the errors of a case's monitors
  typedef struct {
    longint at;
    logic [39:0] addr;
  } wb_seen_t;
  wb_seen_t wb_seen[$];
  longint table_beats_asked = 0;
  longint table_beats_taken = 0;
  int most_table_beats = 0;

  function automatic logic [127:0] mem_read(logic [35:0] index);
    if (mem.exists(index)) return mem[index];
    return '0;
  endfunction

  function automatic bit in_range(logic [39:0] addr, logic [39:0] lo, logic [39:0] hi);
    return (addr >= lo) && (addr <= hi);
  endfunction

  task automatic model_step();
    szb_axi_rsp_t next;
    next = axi_rsp;

    // Accept a write address and check its target
    if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      bit err;
      err = in_range(axi_req.aw.addr, werr_lo, werr_hi);
      if (err) werr_hits++;
      if (in_range(axi_req.aw.addr, RingBase, RingLimit - 1)) begin
        check_ring_write(axi_req.aw.addr, int'(axi_req.aw.len));
        wb_seen.push_back('{at: cycle, addr: axi_req.aw.addr});
      end else if (in_range(axi_req.aw.addr, BufferBase, BufferLimit - 1)) begin
        check_data_write(axi_req.aw.addr, int'(axi_req.aw.len));
      end else begin
        fail($sformatf("write to %h, outside the ring and the buffers", axi_req.aw.addr));
      end
      if (w_hold_armed && (axi_req.aw.addr == w_hold_addr)) begin
        w_hold_armed = 0;
        w_hold = 1;
        $display("[%0d] write-back to %h accepted, W held", cycle, w_hold_addr);
      end
      wq.push_back('{addr: axi_req.aw.addr, len: int'(axi_req.aw.len), got: 0, err: err});
    end

    // Accept a write beat
    if (axi_req.w_valid && axi_rsp.w_ready) begin
      if (wq.size() == 0) begin
        fail("W beat before its AW");
      end else begin
        if (!wq[0].err) mem[36'(wq[0].addr>>4)+36'(wq[0].got)] = axi_req.w.data;
        wq[0].got++;
        if (wq[0].got > wq[0].len) begin
          bq.push_back('{due: cycle + gen_range(b_latency_min, b_latency_max),
                       resp: wq[0].err ? RespSlverr : AxiRespOkay, addr: wq[0].addr});
          void'(wq.pop_front());
        end
      end
    end

    // Return write responses in order, holding one if asked
    if (axi_rsp.b_valid && axi_req.b_ready) begin
      void'(bq.pop_front());
      next.b_valid = 1'b0;
    end
    if (!next.b_valid && (bq.size() > 0) && (bq[0].due <= cycle)) begin
      if (b_hold_armed && (bq[0].addr == b_hold_addr)) begin
        b_hold_armed = 0;
        b_hold = 1;
        $display("[%0d] response of the write to %h held", cycle, b_hold_addr);
      end
      if (!b_hold) begin
        next.b_valid = 1'b1;
        next.b.id = '0;
        next.b.resp = bq[0].resp;
        if (bq[0].addr == b_hold_addr) b_hold_fire = cycle + 1;
      end
    end

    // Accept a read address
    if (axi_req.ar_valid && axi_rsp.ar_ready) begin
      bit table_read;
      table_read = !in_range(axi_req.ar.addr, RingBase, RingLimit - 1);
      if (table_read) table_beats_asked += longint'(axi_req.ar.len) + 1;
      rq.push_back('{addr: axi_req.ar.addr, len: int'(axi_req.ar.len), due: cycle + r_latency,
                   table_read: table_read});
    end

    // Return read beats in order, one per cycle
    if (axi_rsp.r_valid) begin
      if (!axi_req.r_ready) fail("R beat offered and not taken");
      next.r_valid = 1'b0;
      r_beat++;
      if (r_beat > rq[0].len) begin
        void'(rq.pop_front());
        r_beat = 0;
      end
    end
    if ((rq.size() > 0) && (rq[0].due <= cycle)) begin
      logic [39:0] beat_addr;
      beat_addr = rq[0].addr + 40'(16 * r_beat);
      next.r_valid = 1'b1;
      next.r.id = '0;
      next.r.data = mem_read(36'(beat_addr >> 4));
      next.r.resp = in_range(beat_addr, rerr_lo, rerr_hi) ? RespSlverr : AxiRespOkay;
      next.r.last = (r_beat == rq[0].len);
    end

    next.aw_ready = aw_open;
    next.w_ready  = !w_hold;
    next.ar_ready = 1'b1;
    axi_rsp <= next;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_rsp <= '0;
      wq.delete();
      bq.delete();
      rq.delete();
      r_beat = 0;
    end else begin
      model_step();
    end
  end

  function automatic bit model_quiet();
    return (wq.size() == 0) && (bq.size() == 0) && (rq.size() == 0) && !axi_rsp.b_valid &&
        !axi_rsp.r_valid;
  endfunction

  // RREADY is high from the second cycle after reset
  int cycles_out_of_reset = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycles_out_of_reset <= 0;
    end else begin
      cycles_out_of_reset <= cycles_out_of_reset + 1;
      if ((cycles_out_of_reset >= 1) && !axi_req.r_ready) fail("RREADY low out of reset");
    end
  end

  // Table beats asked for on AR and not yet handed over stay within the buffer
  always @(posedge clk) begin
    if (rst_n) begin
      if (fetch_beat_valid && fetch_beat_ready) table_beats_taken++;
      if (int'(table_beats_asked - table_beats_taken) > most_table_beats) begin
        most_table_beats = int'(table_beats_asked - table_beats_taken);
      end
      if (table_beats_asked - table_beats_taken > TableBeatsHeld) begin
        fail($sformatf(
             "%0d table beats asked for and not handed over", table_beats_asked - table_beats_taken
             ));
      end
    end
  end

  // Events
  int halt_pulses = 0;
  int done_pulses = 0;
  int drop_pulses = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (halt) halt_pulses++;
      if (line_done) done_pulses++;
      if (line_drop) drop_pulses++;
    end
  end

  // ------------------------------------------------------------------
  // Register bus
  // ------------------------------------------------------------------
  bit reg_lock = 0;

  task automatic reg_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    while (reg_lock) @(posedge clk);
    reg_lock = 1;
    reg_req <= '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    do @(posedge clk); while (!reg_rsp.ready);
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
    reg_req <= '0;
    @(posedge clk);
    reg_lock = 0;
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] wdata);
    logic [31:0] rdata;
    bit error;
    reg_access(1, addr, wdata, rdata, error);
    if (error) fail($sformatf("write %h refused", addr));
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] rdata);
    bit error;
    reg_access(0, addr, '0, rdata, error);
    if (error) fail($sformatf("read %h refused", addr));
  endtask

  // ------------------------------------------------------------------
  // Lines
  // ------------------------------------------------------------------
  typedef struct {
    szb_tag_t   tag;
    szb_flags_t flags;
    bit         written_back;
  } line_t;

  line_t lines[longint];
  logic [31:0] firing_number = 32'd500;

  function automatic longint line_key(logic [31:0] firing, int beam_index);
    return {30'b0, firing, 2'(beam_index)};
  endfunction

  function automatic int line_bytes(int count, bit iq);
    return iq ? 16 * ((count + 3) / 4) : 16 * ((count + 7) / 8);
  endfunction

  // Play one line on a beam at one sample per frame
  task automatic send_line(int b, int count, bit iq);
    szb_tag_t tag;
    szb_flags_t flags;
    logic [31:0] firing;
    firing_number++;
    firing = firing_number;
    tag = '{
        firing: firing,
        frame: 32'(cycle / 10),
        line: 16'(gen_range(0, 65535)),
        beam: 2'(b),
        bank: 1'(gen_range(0, 1)),
        rx_profile: 8'(gen_range(0, 63)),
        format: iq ? FmtIq : FmtRf,
        decim: 2'(gen_range(0, 3)),
        count: 16'(count),
        cpos: PosSingle,
        shift: 3'(gen_range(0, 4)),
        group_size: 5'(gen_range(1, 16))
    };
    flags = szb_flags_t'(8'(gen_range(0, 255)));
    lines[line_key(firing, b)] = '{tag: tag, flags: flags, written_back: 0};
    for (int m = 0; m < count; m++) begin
      szb_beam_t sample;
      @(posedge clk);
      sample.valid = 1'b1;
      sample.first = (m == 0);
      sample.last  = (m == count - 1);
      sample.data  = sample_value(firing, b, m);
      sample.tag   = (m == 0) ? tag : szb_tag_t'($bits(szb_tag_t)'({4{gen_next()}}));
      sample.flags = (m == count - 1) ? flags : szb_flags_t'(8'h5A);
      beam_drive[b] <= sample;
      @(posedge clk);
      beam_drive[b] <= '0;
      repeat (SlotsPerFrame - 2) @(posedge clk);
    end
  endtask

  // Expected beat of a line's buffer
  function automatic logic [127:0] expected_beat(line_t line, int b, int index);
    logic [127:0] data;
    bit iq;
    int per_beat;
    iq = (line.tag.format == FmtIq);
    per_beat = iq ? 4 : 8;
    data = '0;
    for (int lane = 0; lane < per_beat; lane++) begin
      int sample;
      logic [31:0] value;
      sample = index * per_beat + lane;
      if (sample < int'(line.tag.count)) begin
        value = sample_value(line.tag.firing, b, sample);
        if (iq) data[32*lane+:32] = value;
        else data[16*lane+:16] = value[15:0];
      end
    end
    return data;
  endfunction

  // ------------------------------------------------------------------
  // Host ring, buffers and descriptor checks
  // ------------------------------------------------------------------
  int ring_log2 = 3;
  int host_prod = 0;
  int host_done = 0;
  int next_buffer = 0;
  bit slot_given[int];
  logic [31:0] owned[logic [39:0]];
  logic [31:0] retired[logic [39:0]];
  bit written[logic [39:0]];
  int published_seen = 0;
  int handbacks_seen = 0;

  function automatic logic [39:0] slot_addr(int slot);
    return RingBase + 40'(slot * 32);
  endfunction

  function automatic logic [39:0] buffer_of(logic [39:0] addr);
    return {addr[39:16], 16'h0000};
  endfunction

  // A write-back goes only to a slot that the host has given
  function automatic void check_ring_write(logic [39:0] addr, int len);
    int slot;
    slot = int'((addr - RingBase) >> 5);
    if ((addr[4:0] != 0) || (len != 1)) begin
      fail($sformatf("ring write at %h of %0d beats", addr, len + 1));
    end
    if (!slot_given.exists(slot) || !slot_given[slot]) begin
      fail($sformatf("write-back to slot %0d, which the host has not given", slot));
    end
  endfunction

  // A line is written only into a buffer that was given, within its capacity
  function automatic void check_data_write(logic [39:0] addr, int len);
    logic [39:0] buffer;
    logic [31:0] capacity;
    buffer = buffer_of(addr);
    if (owned.exists(buffer)) begin
      capacity = owned[buffer];
    end else if (retired.exists(buffer)) begin
      capacity = retired[buffer];
    end else begin
      fail($sformatf("data write at %h into buffer %h, which is not given", addr, buffer));
      return;
    end
    if (addr + 40'(16 * (len + 1)) > buffer + 40'(capacity)) begin
      fail($sformatf(
           "data write at %h of %0d beats beyond the %0d bytes of buffer %h",
           addr,
           len + 1,
           capacity,
           buffer
           ));
    end
    written[buffer] = 1;
  endfunction

  // Give one buffer in the next slot, with DONE clear or, to model a stale slot, set
  task automatic give(logic [31:0] capacity, bit done_set = 0, logic [39:0] reuse = '1);
    logic [39:0] addr;
    logic [35:0] index;
    int slot;
    if (reuse != '1) begin
      addr = reuse;
    end else begin
      addr = BufferBase + 40'(next_buffer) * 40'h1_0000;
      next_buffer++;
    end
    slot = host_prod % (1 << ring_log2);
    index = 36'(slot_addr(slot) >> 4);
    mem[index] = {32'h0, capacity, 24'h0, addr[39:32], addr[31:0]};
    mem[index+1] = {done_set, 127'h0};
    if (!done_set) begin
      slot_given[slot] = 1;
      owned[addr] = capacity;
      written[addr] = 0;
    end
    host_prod++;
  endtask

  task automatic hand_over();
    reg_write(RegProd, 32'(host_prod & 16'hFFFF));
  endtask

  // Check a written-back descriptor, a line published or a buffer handed back
  task automatic check_descriptor(int number);
    logic [127:0] beat0;
    logic [127:0] beat1;
    logic [31:0] word[8];
    logic [39:0] buffer;
    logic [31:0] capacity;
    longint key;
    line_t line;
    int b;
    int bytes;
    bit iq;
    bit handback;
    int slot;
    checks_made++;
    slot  = number % (1 << ring_log2);
    beat0 = mem_read(36'(slot_addr(slot) >> 4));
    beat1 = mem_read(36'(slot_addr(slot) >> 4) + 1);
    for (int i = 0; i < 4; i++) begin
      word[i]   = beat0[32*i+:32];
      word[i+4] = beat1[32*i+:32];
    end
    if (!word[7][31]) begin
      fail($sformatf("descriptor %0d written back without DONE", number));
      return;
    end
    b   = int'(word[6][17:16]);
    key = line_key(word[4], b);
    if (!lines.exists(key)) begin
      fail($sformatf("descriptor %0d names unknown line %0d beam %0d", number, word[4], b));
      return;
    end
    line = lines[key];
    if (line.written_back) fail($sformatf("line %0d beam %0d written back twice", word[4], b));
    line.written_back = 1;
    lines[key] = line;
    iq = (line.tag.format == FmtIq);
    bytes = line_bytes(int'(line.tag.count), iq);
    handback = (word[2] == 0);
    buffer = {word[1][7:0], word[0]};
    if (!owned.exists(buffer)) begin
      fail($sformatf("descriptor %0d names buffer %h, which is not given", number, buffer));
      return;
    end
    capacity = owned[buffer];
    owned.delete(buffer);
    slot_given[slot] = 0;
    if (handback) begin
      handbacks_seen++;
      if (capacity >= 32'(bytes)) begin
        fail($sformatf(
             "buffer %h of %0d bytes handed back for a line of %0d bytes", buffer, capacity, bytes
             ));
      end
      if (written.exists(buffer) && written[buffer]) begin
        fail($sformatf("buffer %h handed back after a data write into it", buffer));
      end
      if (word[3] != 0) fail($sformatf("word 3 %h of a buffer handed back", word[3]));
    end else begin
      published_seen++;
      if (capacity < 32'(bytes)) fail($sformatf("line of %0d bytes in %0d", bytes, capacity));
      if (word[2] != 32'(bytes)) fail($sformatf("bytes written %0d, expected %0d", word[2], bytes));
      if (word[3] != {27'b0, line.tag.group_size}) fail($sformatf("word 3 %h", word[3]));
      for (int i = 0; i < bytes / 16; i++) begin
        logic [127:0] got;
        got = mem_read(36'(buffer >> 4) + 36'(i));
        if (got !== expected_beat(line, b, i)) begin
          fail($sformatf("line %0d beam %0d beat %0d differs", word[4], b, i));
          break;
        end
      end
    end
    if (word[1][31:8] != 0) fail("descriptor word 1 upper bits set");
    if (word[5] != line.tag.frame) fail("descriptor frame differs");
    if (word[6] != {line.tag.decim, line.tag.format, line.tag.rx_profile, 1'b0, line.tag.bank,
                    line.tag.beam, line.tag.line}) begin
      fail($sformatf("descriptor word 6 %h differs", word[6]));
    end
    if (word[7] != {1'b1, 7'b0, line.flags, line.tag.count}) begin
      fail($sformatf("descriptor word 7 %h differs", word[7]));
    end
  endtask

  // Read the descriptors that RING_DONE shows written back
  task automatic collect();
    logic [31:0] done;
    reg_read(RegDone, done);
    while (16'(host_done) != done[15:0]) begin
      check_descriptor(host_done);
      host_done++;
    end
  endtask

  // Give up the old ring and its buffers and start a new one from slot 0
  task automatic forget_ring(int log2);
    ring_log2 = log2;
    host_prod = 0;
    host_done = 0;
    slot_given.delete();
    foreach (owned[addr]) retired[addr] = owned[addr];
    owned.delete();
    for (int slot = 0; slot < (1 << log2); slot++) begin
      mem[36'(slot_addr(slot)>>4)]   = '0;
      mem[36'(slot_addr(slot)>>4)+1] = '0;
    end
  endtask

  // Wait until DMA_STATUS.RESTARTING reads 0
  task automatic wait_restarted(string what, int limit = 20000);
    logic [31:0] status;
    longint start;
    start = cycle;
    reg_read(RegStatus, status);
    while (status[StatusRestarting]) begin
      if (cycle - start > limit) begin
        fail($sformatf("%s: RESTARTING still set after %0d cycles", what, limit));
        return;
      end
      repeat (4) @(posedge clk);
      reg_read(RegStatus, status);
    end
  endtask

  // Restart, program an empty ring and enable the writer
  task automatic ring_start(int log2);
    reg_write(RegCtrl, 32'h0);
    reg_write(RegCtrl, CtrlRestart);
    wait_restarted("ring start");
    reg_write(RegBaseLo, RingBase[31:0]);
    reg_write(RegBaseHi, 32'(RingBase[39:32]));
    reg_write(RegSizeLog2, 32'(log2));
    reg_write(RegCtrl, CtrlEnable);
    forget_ring(log2);
  endtask

  task automatic wait_fetched(int count, string what);
    logic [31:0] fetched;
    for (int poll = 0; poll < 100; poll++) begin
      reg_read(RegFetch, fetched);
      if (fetched == 32'(count)) return;
      repeat (10) @(posedge clk);
    end
    fail($sformatf("%s: RING_FETCH %0d, expected %0d", what, fetched, count));
  endtask

  task automatic wait_idle(string what, int limit = 100000);
    longint start;
    int quiet;
    start = cycle;
    quiet = 0;
    while (quiet < 32) begin
      @(posedge clk);
      quiet = (dma_idle && model_quiet()) ? quiet + 1 : 0;
      if (cycle - start > limit) begin
        fail($sformatf("%s: no IDLE after %0d cycles", what, limit));
        return;
      end
    end
  endtask

  // Counters and event pulses of a case
  int done_before;
  int drop_before;
  int halt_before;

  task automatic clear_counters();
    for (logic [11:0] addr = RegDropNobuf; addr <= RegDropCompound; addr += 4) begin
      reg_write(addr, '0);
    end
    done_before = done_pulses;
    drop_before = drop_pulses;
    halt_before = halt_pulses;
  endtask

  // Compare drop counters, LINES_PUBLISHED, RING_DONE and the event pulses, -1 skips one
  task automatic check_counts(string what, int nobuf, int overflow, int bresp, int halted, int size,
                              int published, int ring_done, int line_drops, int halts);
    logic [31:0] value;
    int expected[5];
    expected = '{nobuf, overflow, bresp, halted, size};
    checks_made++;
    for (int i = 0; i < 5; i++) begin
      reg_read(RegDropNobuf + 12'(4 * i), value);
      if ((expected[i] >= 0) && (value != 32'(expected[i]))) begin
        fail($sformatf("%s: drop counter %0d is %0d, expected %0d", what, i, value, expected[i]));
      end
    end
    reg_read(RegPublished, value);
    if (value != 32'(published)) begin
      fail($sformatf("%s: LINES_PUBLISHED %0d, expected %0d", what, value, published));
    end
    if (done_pulses - done_before != published) begin
      fail($sformatf(
           "%s: %0d LINE_DONE pulses, expected %0d", what, done_pulses - done_before, published));
    end
    if ((line_drops >= 0) && (drop_pulses - drop_before != line_drops)) begin
      fail($sformatf(
           "%s: %0d LINE_DROP pulses, expected %0d", what, drop_pulses - drop_before, line_drops));
    end
    if (halt_pulses - halt_before != halts) begin
      fail($sformatf("%s: %0d DMA_HALT pulses, expected %0d", what, halt_pulses - halt_before, halts
           ));
    end
    if (ring_done >= 0) begin
      reg_read(RegDone, value);
      if (value != 32'(ring_done)) begin
        fail($sformatf("%s: RING_DONE %0d, expected %0d", what, value, ring_done));
      end
    end
    $display("[%0d] %s: counters checked", cycle, what);
  endtask

  task automatic check_status(string what, logic [5:0] want, logic [5:0] mask = '1);
    logic [31:0] status;
    checks_made++;
    reg_read(RegStatus, status);
    if ((status[5:0] & mask) != (want & mask)) begin
      fail($sformatf("%s: DMA_STATUS %b, expected %b", what, status[5:0], want));
    end
  endtask

  // Write-backs accepted at the port from a cycle on
  function automatic int ring_writes_since(longint from);
    int count;
    count = 0;
    foreach (wb_seen[i]) if (wb_seen[i].at >= from) count++;
    return count;
  endfunction

  // ------------------------------------------------------------------
  // Table fetch
  // ------------------------------------------------------------------
  bit fetch_stall = 0;

  always @(posedge clk) begin
    fetch_beat_ready <= rst_n && !fetch_stall && (gen_next() % 4 != 0);
  end

  task automatic table_fetch(logic [39:0] addr, int beats, bit expect_error);
    int got;
    bit done_seen;
    bit error_seen;
    longint start;
    for (int i = 0; i < beats; i++) begin
      mem[36'(addr>>4)+36'(i)] = {4{sample_value(32'hFEED, 1, i)}};
    end
    @(posedge clk);
    fetch_req <= '{valid: 1'b1, addr: addr, beats: 16'(beats), to_list: 1'b0};
    do @(posedge clk); while (!fetch_ack);
    fetch_req <= '0;
    got = 0;
    done_seen = 0;
    error_seen = 0;
    start = cycle;
    while (!done_seen) begin
      @(posedge clk);
      if (fetch_beat_valid && fetch_beat_ready) begin
        checks_made++;
        if (got >= beats) fail("table fetch handed too many beats");
        else if (fetch_beat_data != {4{sample_value(32'hFEED, 1, got)}}) begin
          fail($sformatf("table beat %0d differs", got));
        end
        got++;
      end
      if (fetch_done) begin
        done_seen  = 1;
        error_seen = fetch_error;
      end
      if (cycle - start > 100000) begin
        fail("table fetch never finished");
        break;
      end
    end
    if (got != beats) fail($sformatf("table fetch handed %0d of %0d beats", got, beats));
    if (error_seen != expect_error) begin
      fail($sformatf("table fetch error %0d, expected %0d", error_seen, expect_error));
    end
    $display("[%0d] table fetch of %0d beats: %0d handed over, error %0d", cycle, beats, got,
             error_seen);
  endtask

  // ------------------------------------------------------------------
  // Cases
  // ------------------------------------------------------------------

  // Lines of every beam start together in buffers that are too small or large enough,
  // so hand-backs and publications of the same and of other beams are decided side by
  // side. Every buffer comes back, and the counters follow the descriptors.
  int meet_cycles = 0;
  int meet_handback_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      int ready;
      bit with_handback;
      ready = 0;
      with_handback = 0;
      for (int b = 0; b < NumBeams; b++) begin
        if (dut.u_linebuf.comp_ready[b]) begin
          ready++;
          if (dut.u_linebuf.rec_handback_q[b][dut.u_linebuf.rec_index(
                  dut.u_linebuf.head_q[b]
              )]) begin
            with_handback = 1;
          end
        end
      end
      if (ready >= 2) meet_cycles++;
      if ((ready >= 2) && with_handback) meet_handback_cycles++;
    end
  end

  task automatic case_handback_beside_publish();
    int sent;
    ring_start(4);
    clear_counters();
    sent = 0;
    for (int round = 0; round < 48; round++) begin
      int counts  [NumBeams][2];
      int common;
      int skew;
      int pattern;
      bit iq;
      iq = bit'(round % 2);
      common = iq ? gen_range(17, 30) : gen_range(33, 60);
      pattern = round / 16;
      skew = round % 16;

      // Beam 0 starts first, the others a few cycles later, in buffers too small on beam 0,
      // on the other beams or on all of them. Each beam's second line gets the other size.
      for (int line_index = 0; line_index < 2; line_index++) begin
        for (int b = 0; b < NumBeams; b++) begin
          bit too_small;
          too_small = (pattern == 2) || ((pattern == 0) == (b == 0));
          if (line_index == 1) too_small = !too_small;
          give(too_small ? SmallCapacity : LargeCapacity);
          counts[b][line_index] = common;
        end
      end
      hand_over();
      wait_fetched(host_prod, "hand-back beside publish");
      for (int b = 0; b < NumBeams; b++) begin
        automatic int beam_index = b;
        automatic int first_count = counts[b][0];
        automatic int second_count = counts[b][1];
        automatic int delay = (b == 0) ? 0 : skew;
        fork
          begin
            repeat (delay) @(posedge clk);
            send_line(beam_index, first_count, iq);
            send_line(beam_index, second_count, iq);
          end
        join_none
        sent += 2;
      end
      wait fork;
      wait_idle("hand-back beside publish");
      collect();

      // Every buffer given comes back in a written-back descriptor
      if (owned.size() != 0) begin
        fail($sformatf(
             "hand-back beside publish: %0d buffers not back after round %0d", owned.size(), round
             ));
      end
    end
    if (published_seen + handbacks_seen != sent) begin
      fail($sformatf(
           "%0d lines sent, %0d published and %0d handed back", sent, published_seen, handbacks_seen
           ));
    end
    check_counts("hand-back beside publish", 0, 0, 0, 0, handbacks_seen, published_seen, sent,
                 handbacks_seen, 0);
    $display("[%0d] %0d lines, %0d hand-backs, %0d cycles with two heads decided, %0d of them %s",
             cycle, sent, handbacks_seen, meet_cycles, meet_handback_cycles, "with a hand-back");
    if (handbacks_seen == 0) fail("no buffer was handed back");
    if (meet_handback_cycles == 0) fail("no hand-back was decided beside another line");
  endtask

  // A hand-back waits behind a write-back held in W when the restart is written. The held
  // write-back lands in the old ring and its line counts, and the hand-back is lost without
  // a count.
  task automatic case_handback_at_restart();
    logic [31:0] status;
    longint restart_at;
    bit queued;
    ring_start(3);
    clear_counters();
    give(LargeCapacity);
    give(SmallCapacity);
    give(LargeCapacity);
    give(LargeCapacity);
    hand_over();
    wait_fetched(4, "hand-back at restart");
    w_hold_addr  = slot_addr(0);
    w_hold_armed = 1;
    send_line(0, 16, 0);
    while (!w_hold) @(posedge clk);
    send_line(1, 20, 1);
    repeat (40) @(posedge clk);
    queued = !dut.u_writer.wbq_empty;
    if (!queued) fail("hand-back at restart: the hand-back is not queued at the restart");
    restart_at = cycle;
    reg_write(RegCtrl, CtrlEnable | CtrlRestart);
    reg_read(RegStatus, status);
    if (!status[StatusRestarting]) fail("hand-back at restart: RESTARTING not set");
    repeat (100) @(posedge clk);
    w_hold = 0;
    wait_restarted("hand-back at restart");
    wait_idle("hand-back at restart");

    // Only the write-back in flight at the restart write reaches the ring
    check_descriptor(0);
    if (written[BufferBase+40'(next_buffer-3)*40'h1_0000]) begin
      fail("hand-back at restart: data written into the buffer too small");
    end
    if (ring_writes_since(restart_at) != 0) begin
      fail($sformatf(
           "hand-back at restart: %0d write-backs issued after the restart write",
           ring_writes_since(
               restart_at
           )
           ));
    end
    check_counts("hand-back at restart", 0, 0, 0, 0, 1, 1, 0, 1, 0);
    check_status("hand-back at restart", 6'b000001);

    // A new ring works
    forget_ring(3);
    clear_counters();
    for (int b = 0; b < NumBeams; b++) give(LargeCapacity);
    hand_over();
    wait_fetched(NumBeams, "after hand-back at restart");
    for (int b = 0; b < NumBeams; b++) begin
      automatic int beam_index = b;
      fork
        send_line(beam_index, 24, 0);
      join_none
    end
    wait fork;
    wait_idle("after hand-back at restart");
    collect();
    check_counts("after hand-back at restart", 0, 0, 0, 0, 0, NumBeams, NumBeams, 0, 0);
  endtask

  // A write-back fails while a hand-back waits behind it and another line is in flight.
  // The hand-back is never written and not counted, and both lines count as halted.
  task automatic case_handback_at_halt();
    bit queued_at_error;
    ring_start(3);
    clear_counters();
    give(LargeCapacity);
    give(SmallCapacity);
    give(LargeCapacity);
    give(LargeCapacity);
    hand_over();
    wait_fetched(4, "hand-back at halt");
    b_latency_min = 300;
    b_latency_max = 300;
    werr_lo = slot_addr(0);
    werr_hi = slot_addr(0) + 31;
    queued_at_error = 0;
    send_line(0, 16, 0);
    while (ring_writes_since(0) == 0) @(posedge clk);
    fork
      send_line(1, 20, 1);
      begin
        repeat (30) @(posedge clk);
        send_line(0, 8, 0);
      end
      begin
        while (!(axi_rsp.b_valid && (axi_rsp.b.resp != AxiRespOkay))) @(posedge clk);
        queued_at_error = !dut.u_writer.wbq_empty;
      end
    join
    wait_idle("hand-back at halt");
    if (!queued_at_error) fail("hand-back at halt: nothing queued at the write-back error");
    if (wb_seen.size() != 1) fail($sformatf("hand-back at halt: %0d write-backs", wb_seen.size()));
    check_counts("hand-back at halt", 0, 0, 0, 2, 1, 0, 0, 3, 1);
    check_status("hand-back at halt", 6'b001011);
    werr_lo = '1;
    werr_hi = '0;
    b_latency_min = 1;
    b_latency_max = 1;

    // A restart clears the halt and a new ring works
    ring_start(3);
    clear_counters();
    for (int b = 0; b < NumBeams; b++) give(LargeCapacity);
    hand_over();
    wait_fetched(NumBeams, "after hand-back at halt");
    for (int b = 0; b < NumBeams; b++) begin
      automatic int beam_index = b;
      fork
        send_line(beam_index, 24, 1);
      join_none
    end
    wait fork;
    wait_idle("after hand-back at halt");
    collect();
    check_counts("after hand-back at halt", 0, 0, 0, 0, 0, NumBeams, NumBeams, 0, 0);
  endtask

  // A second restart is written around the cycle in which the first takes effect, which
  // waits for the response of a held write-back. A line opened before the first restart
  // stays open throughout.
  int restart_meets = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_regs.restart_o && dut.u_regs.access && dut.u_regs.write &&
        (dut.u_regs.offset == 8'h00) && reg_req.wdata[2]) begin
      restart_meets++;
    end
  end

  task automatic case_restart_meets_restart();
    for (int delay = 0; delay <= 6; delay++) begin
      logic [31:0] value;
      string what;
      what = $sformatf("restart meets restart, delay %0d", delay);
      ring_start(3);
      clear_counters();
      for (int i = 0; i < 4; i++) give(LargeCapacity);
      hand_over();
      wait_fetched(4, what);
      b_hold_addr  = slot_addr(0);
      b_hold_armed = 1;
      b_hold_fire  = -1;
      fork
        send_line(0, 8, 0);
        begin
          repeat (4) @(posedge clk);
          send_line(NumBeams - 1, 150, 0);
        end
        begin
          while (!b_hold) @(posedge clk);
          reg_write(RegCtrl, CtrlEnable | CtrlRestart);
          reg_read(RegStatus, value);
          if (!value[StatusRestarting]) fail($sformatf("%s: RESTARTING not set", what));
          repeat (20) @(posedge clk);

          // Release the response and write the second restart close to its effect
          fork
            b_hold = 0;
            begin
              repeat (delay) @(posedge clk);
              reg_write(RegCtrl, CtrlEnable | CtrlRestart);
            end
          join
          wait_restarted(what);
          reg_read(RegDone, value);
          if (value != 0) fail($sformatf("%s: RING_DONE %0d after the restart", what, value));
          reg_read(RegFetch, value);
          if (value != 0) fail($sformatf("%s: RING_FETCH %0d after the restart", what, value));
          check_status(what, 6'b000000, 6'b111110);

          // Rebuild the ring and play lines on the beams that are free
          check_descriptor(0);
          forget_ring(3);
          for (int b = 0; b < NumBeams; b++) give(LargeCapacity);
          hand_over();
          wait_fetched(NumBeams, what);
          for (int b = 0; b < NumBeams - 1; b++) begin
            automatic int beam_index = b;
            fork
              send_line(beam_index, 12, 1);
            join_none
          end
          wait fork;
        end
      join
      wait_idle(what);
      collect();
      check_counts(what, 0, 0, 0, 1, 0, NumBeams, NumBeams - 1, -1, 0);
      if (b_hold_fire < 0) fail($sformatf("%s: the held response never came", what));
    end
    $display("[%0d] restart written in the cycle the previous one took effect: %0d times", cycle,
             restart_meets);
    if (restart_meets == 0)
      fail("no restart was written in the cycle the previous one took effect");
  endtask

  // The first descriptors fetched after a restart hold a slot with DONE set, first in slot 0
  // and then in slot 2. The writer halts with DONE_FETCHED, takes no buffer after it and
  // writes nothing, until a restart clears it.
  task automatic case_done_after_restart();
    for (int stale = 0; stale <= 2; stale += 2) begin
      string what;
      what = $sformatf("DONE in slot %0d after a restart", stale);
      ring_start(3);
      clear_counters();
      for (int i = 0; i < 4; i++) give(LargeCapacity, i == stale);
      hand_over();
      repeat (200) @(posedge clk);
      check_status(what, 6'b100011);
      wait_fetched(stale, what);
      check_counts(what, 0, 0, 0, 0, 0, 0, 0, 0, 1);

      // Lines find the writer halted, whatever buffers reached the pool
      for (int b = 0; b < NumBeams; b++) begin
        automatic int beam_index = b;
        fork
          send_line(beam_index, 20, 0);
        join_none
      end
      wait fork;
      wait_idle(what);
      foreach (written[addr]) begin
        if (written[addr]) fail($sformatf("%s: data written to %h", what, addr));
      end
      if (wb_seen.size() != 0) fail($sformatf("%s: %0d write-backs", what, wb_seen.size()));
      check_counts(what, 0, 0, 0, NumBeams, 0, 0, 0, NumBeams, 1);
      check_status(what, 6'b100011);

      // The restart clears DONE_FETCHED and HALTED
      reg_write(RegCtrl, CtrlEnable | CtrlRestart);
      wait_restarted(what);
      check_status(what, 6'b000001);
    end
  endtask

  // A table fetch with an error beat runs while descriptor reads are owed. The table error
  // reaches only the fetch, never the writer, and every descriptor reaches the pool.
  task automatic case_table_error_desc_owed();
    r_latency = 30;
    ring_start(5);
    clear_counters();
    rerr_lo = TableBase + 40'(16 * 20);
    rerr_hi = TableBase + 40'(16 * 20) + 15;
    fork
      table_fetch(TableBase, 96, 1);
      begin
        repeat (60) @(posedge clk);
        for (int i = 0; i < 8; i++) give(LargeCapacity);
        hand_over();
      end
    join
    rerr_lo = '1;
    rerr_hi = '0;
    wait_fetched(8, "table error");
    check_status("table error", 6'b000000, 6'b111110);
    check_counts("table error", 0, 0, 0, 0, 0, 0, 0, 0, 0);
    for (int b = 0; b < NumBeams; b++) begin
      automatic int beam_index = b;
      fork
        send_line(beam_index, 16, 0);
      join_none
    end
    wait fork;
    wait_idle("table error");
    collect();
    check_counts("table error", 0, 0, 0, 0, 0, NumBeams, NumBeams, 0, 0);
    table_fetch(TableBase + 40'h4000, 9, 0);
    r_latency = 4;
  endtask

  // The configuration unit stalls while a long table fetch runs, so the table buffer fills.
  // Descriptors given then are still fetched, and RREADY stays high.
  task automatic case_table_full_stall();
    longint prod_at;
    r_latency = 12;
    ring_start(5);
    clear_counters();
    fetch_stall = 1;
    fork
      table_fetch(TableBase + 40'h8000, 300, 0);
      begin
        repeat (400) @(posedge clk);
        for (int i = 0; i < 8; i++) give(LargeCapacity);
        hand_over();
        prod_at = cycle;
        wait_fetched(8, "table full");
        $display("[%0d] table full: 8 descriptors fetched %0d cycles after RING_PROD, %s %0d",
                 cycle, cycle - prod_at, "table beats held", most_table_beats);
        if (most_table_beats < 32) fail("table full: the table buffer never filled");
        if (!fetch_stall) fail("table full: the writer stall ended before the descriptors came");
        repeat (400) @(posedge clk);
        fetch_stall = 0;
      end
    join
    for (int b = 0; b < NumBeams; b++) begin
      automatic int beam_index = b;
      fork
        send_line(beam_index, 16, 1);
      join_none
    end
    wait fork;
    wait_idle("table full");
    collect();
    check_counts("table full", 0, 0, 0, 0, 0, NumBeams, NumBeams, 0, 0);
    r_latency = 4;
  endtask

  // Four lines of one beam in buffers too small wait for write-backs that AW holds back,
  // so the beam holds four hand-backs and the fifth line overflows. Once AW opens, the four
  // buffers come back in order and a later line is published.
  task automatic case_four_handbacks();
    logic [31:0] value;
    ring_start(4);
    clear_counters();
    for (int i = 0; i < 4; i++) give(SmallCapacity);
    give(LargeCapacity);
    give(LargeCapacity);
    hand_over();
    wait_fetched(6, "four hand-backs");
    aw_open = 0;
    for (int i = 0; i < 5; i++) begin
      send_line(0, 20, 1);
      repeat (20) @(posedge clk);
    end
    check_counts("four hand-backs held", 0, 1, 0, 0, 4, 0, 0, 5, 0);
    aw_open = 1;
    wait_idle("four hand-backs");
    send_line(0, 8, 0);
    wait_idle("four hand-backs");
    collect();
    if (handbacks_seen != 4) fail($sformatf("four hand-backs: %0d handed back", handbacks_seen));
    check_counts("four hand-backs", 0, 1, 0, 0, 4, 1, 5, 5, 0);
    reg_read(RegFetch, value);
    if (value != 6) fail($sformatf("four hand-backs: RING_FETCH %0d, expected 6", value));
  endtask

  // A line opened before a restart keeps running after RESTARTING reads 0. The host
  // rebuilds the ring with the same buffers, and a new line is published in the buffer
  // that the old line had. The published line must stay as written back.
  task automatic case_old_line_after_restart();
    logic [39:0] first;
    longint key;
    line_t line;
    logic [127:0] beat1;
    logic [31:0] firing;
    ring_start(3);
    clear_counters();
    first = BufferBase + 40'(next_buffer) * 40'h1_0000;
    for (int i = 0; i < 4; i++) give(LargeCapacity);
    hand_over();
    wait_fetched(4, "old line after restart");
    fork
      send_line(0, 400, 1);
      begin
        repeat (300) @(posedge clk);
        reg_write(RegCtrl, CtrlEnable | CtrlRestart);
        wait_restarted("old line after restart");

        // Give the same buffers again, the old line's first
        forget_ring(3);
        for (int i = 0; i < 4; i++) give(LargeCapacity, 0, first + 40'(i) * 40'h1_0000);
        retired.delete(first);
        hand_over();
        wait_fetched(4, "old line after restart");
        send_line(NumBeams - 1, 20, 1);
        repeat (200) @(posedge clk);
        collect();
        if (host_done != 1) fail("old line after restart: the new line was not published");
      end
    join
    wait_idle("old line after restart");

    // Read the published line again
    beat1 = mem_read(36'(slot_addr(0) >> 4) + 1);
    firing = beat1[31:0];
    key = line_key(firing, NumBeams - 1);
    line = lines[key];
    for (int i = 0; i < 5; i++) begin
      if (mem_read(36'(first >> 4) + 36'(i)) !== expected_beat(line, NumBeams - 1, i)) begin
        fail($sformatf(
             "%s beat %0d of the published line in %h after it was written back",
             "old line after restart: data written into",
             i,
             first
             ));
        break;
      end
    end
    check_counts("old line after restart", 0, 0, 0, 1, 0, 1, 1, 1, 0);
  endtask

  // As above, but a stale slot halts the writer while the line arrives, and the host
  // restarts after the halt. No data burst of the line starts after the halt, and the
  // rebuilt ring is safe from it as after a plain restart.
  task automatic case_old_line_after_halt();
    string what;
    logic [39:0] first;
    logic [31:0] status;
    longint halted_at;
    int late_bursts;
    bit watching;
    longint key;
    line_t line;
    logic [127:0] beat1;
    logic [31:0] firing;
    what = "old line after halt";
    ring_start(3);
    clear_counters();
    first = BufferBase + 40'(next_buffer) * 40'h1_0000;
    for (int i = 0; i < 4; i++) give(LargeCapacity);
    hand_over();
    wait_fetched(4, what);
    halted_at = -1;
    late_bursts = 0;
    watching = 1;
    fork
      send_line(0, 400, 1);
      begin
        repeat (300) @(posedge clk);
        give(LargeCapacity, 1);
        hand_over();
        do begin
          repeat (4) @(posedge clk);
          reg_read(RegStatus, status);
        end while (!status[StatusHalted]);
        repeat (1000) @(posedge clk);
        reg_write(RegCtrl, CtrlEnable | CtrlRestart);
        wait_restarted(what);

        // Give the same buffers again, the old line's first
        forget_ring(3);
        for (int i = 0; i < 4; i++) give(LargeCapacity, 0, first + 40'(i) * 40'h1_0000);
        retired.delete(first);
        hand_over();
        wait_fetched(4, what);
        send_line(NumBeams - 1, 20, 1);
        repeat (200) @(posedge clk);
        collect();
        if (host_done != 1) fail($sformatf("%s: the new line was not published", what));
      end

      // Note the halt and every data burst that starts two cycles or more after it
      begin
        bit pending;
        pending = 0;
        while (watching) begin
          @(posedge clk);
          if ((halted_at < 0) && halt) halted_at = cycle;
          if (axi_req.aw_valid && !pending && (halted_at >= 0) && (cycle > halted_at + 1) &&
              in_range(
                  axi_req.aw.addr, BufferBase, BufferLimit - 1
              )) begin
            late_bursts++;
          end
          pending = axi_req.aw_valid && !axi_rsp.aw_ready;
        end
      end
      begin
        wait (host_done == 1);
        watching = 0;
      end
    join
    wait_idle(what);
    if (halted_at < 0) fail($sformatf("%s: no DMA_HALT", what));
    if (late_bursts != 1) begin
      fail(
          $sformatf(
          "%s: %0d data bursts started after the halt, expected 1 (the new line)", what, late_bursts
          ));
    end

    // Read the published line again
    beat1 = mem_read(36'(slot_addr(0) >> 4) + 1);
    firing = beat1[31:0];
    key = line_key(firing, NumBeams - 1);
    line = lines[key];
    for (int i = 0; i < 5; i++) begin
      if (mem_read(36'(first >> 4) + 36'(i)) !== expected_beat(line, NumBeams - 1, i)) begin
        fail($sformatf("%s: data written into beat %0d of the published line in %h", what, i, first
             ));
        break;
      end
    end
    check_counts(what, 0, 0, 0, 1, 0, 1, 1, 1, 1);
  endtask

  // A hand-back is in W, held, when the restart is written, and its response is OKAY or
  // an error. It lands in the old ring without counting as a published line, and an error
  // halts once without a DROP_HALTED count until the restart takes effect.
  task automatic case_handback_in_flight_at_restart();
    for (int error = 0; error <= 1; error++) begin
      string what;
      logic [31:0] status;
      what = error ? "failed hand-back at restart" : "hand-back in flight at restart";
      ring_start(3);
      clear_counters();
      give(SmallCapacity);
      for (int i = 0; i < 3; i++) give(LargeCapacity);
      hand_over();
      wait_fetched(4, what);
      w_hold_addr  = slot_addr(0);
      w_hold_armed = 1;
      if (error) begin
        werr_lo = slot_addr(0);
        werr_hi = slot_addr(0) + 31;
      end
      send_line(0, 20, 1);
      while (!w_hold) @(posedge clk);
      reg_write(RegCtrl, CtrlEnable | CtrlRestart);
      reg_read(RegStatus, status);
      if (!status[StatusRestarting]) fail($sformatf("%s: RESTARTING not set", what));
      repeat (60) @(posedge clk);
      w_hold = 0;
      wait_restarted(what);
      wait_idle(what);
      check_status(what, 6'b000001);
      check_counts(what, 0, 0, 0, 0, 1, 0, 0, 1, error);
      if (!error) check_descriptor(0);
      werr_lo = '1;
      werr_hi = '0;
    end
  endtask

  // Drain is set while one hand-back waits behind a held write-back and another line in a
  // buffer too small is still arriving. Both were started before the drain, so both
  // buffers come back, and a line started after the drain counts as halted.
  task automatic case_handback_at_drain();
    ring_start(3);
    clear_counters();
    give(LargeCapacity);
    give(SmallCapacity);
    give(SmallCapacity);
    give(LargeCapacity);
    hand_over();
    wait_fetched(4, "hand-back at drain");
    w_hold_addr  = slot_addr(0);
    w_hold_armed = 1;
    send_line(0, 16, 0);
    while (!w_hold) @(posedge clk);
    send_line(1, 20, 1);
    repeat (40) @(posedge clk);
    if (dut.u_writer.wbq_empty) fail("hand-back at drain: the hand-back is not queued");
    fork
      send_line(0, 20, 1);
      begin
        repeat (50) @(posedge clk);
        reg_write(RegCtrl, 32'h3);
      end
    join
    repeat (60) @(posedge clk);
    w_hold = 0;
    send_line(0, 8, 0);
    wait_idle("hand-back at drain");
    collect();
    if (handbacks_seen != 2) fail($sformatf("hand-back at drain: %0d handed back", handbacks_seen));
    check_counts("hand-back at drain", 0, 0, 0, 1, 2, 1, 3, 3, 0);
    check_status("hand-back at drain", 6'b000001);
  endtask

  // Reset comes while a hand-back waits behind a held write-back. Nothing from before the
  // reset is written back afterwards, every counter reads 0, and a new ring works.
  task automatic case_handback_at_reset();
    longint reset_at;
    logic [31:0] value;
    ring_start(3);
    clear_counters();
    give(LargeCapacity);
    give(SmallCapacity);
    give(LargeCapacity);
    give(LargeCapacity);
    hand_over();
    wait_fetched(4, "hand-back at reset");
    w_hold_addr  = slot_addr(0);
    w_hold_armed = 1;
    send_line(0, 16, 0);
    while (!w_hold) @(posedge clk);
    send_line(1, 20, 1);
    repeat (40) @(posedge clk);
    if (dut.u_writer.wbq_empty) fail("hand-back at reset: the hand-back is not queued");

    // Reset the block and the memory port together
    rst_n <= 1'b0;
    w_hold = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    reset_at = cycle;
    repeat (200) @(posedge clk);
    if (ring_writes_since(reset_at) != 0) fail("hand-back at reset: write-back after the reset");
    for (logic [11:0] addr = RegDone; addr <= RegDropCompound; addr += 4) begin
      reg_read(addr, value);
      if (value != 0) fail($sformatf("hand-back at reset: register %h reads %0d", addr, value));
    end
    check_status("hand-back at reset", 6'b000001);
    if (mem_read(36'(slot_addr(1) >> 4) + 1) != '0) fail("hand-back at reset: slot 1 written");

    // A new ring works
    ring_start(3);
    clear_counters();
    for (int b = 0; b < NumBeams; b++) give(LargeCapacity);
    hand_over();
    wait_fetched(NumBeams, "after hand-back at reset");
    for (int b = 0; b < NumBeams; b++) begin
      automatic int beam_index = b;
      fork
        send_line(beam_index, 24, 0);
      join_none
    end
    wait fork;
    wait_idle("after hand-back at reset");
    collect();
    check_counts("after hand-back at reset", 0, 0, 0, 0, 0, NumBeams, NumBeams, 0, 0);
  endtask

  // The host clears ENABLE while a line waits for its write-back, tries to move the ring
  // and restarts. The move is refused while DMA_STATUS.IDLE is clear, and the write-back
  // must not land in the moved ring, which holds no slot given. Once the writer is idle,
  // the move is accepted.
  localparam logic [39:0] MovedRingBase = RingBase + 40'h1_0000;

  task automatic case_ring_moved_while_disabled();
    logic [31:0] value;
    longint moved_at;
    bit error;
    ring_start(3);
    clear_counters();
    for (int i = 0; i < 4; i++) give(LargeCapacity);
    hand_over();
    wait_fetched(4, "ring moved");
    send_line(0, 16, 0);
    repeat (40) @(posedge clk);
    collect();
    w_hold_addr  = slot_addr(1);
    w_hold_armed = 1;
    fork
      send_line(0, 16, 0);
      begin
        while (!w_hold) @(posedge clk);
        send_line(1, 16, 0);
      end
    join
    reg_write(RegCtrl, 32'h0);
    moved_at = cycle;

    // Try to move the ring and its size while the write-back waits
    reg_access(1, RegBaseLo, MovedRingBase[31:0], value, error);
    if (!error) fail("ring moved: RING_BASE_LO written while IDLE is clear");
    reg_access(1, RegBaseHi, 32'h0000_0011, value, error);
    if (!error) fail("ring moved: RING_BASE_HI written while IDLE is clear");
    reg_access(1, RegSizeLog2, 32'd5, value, error);
    if (!error) fail("ring moved: RING_SIZE_LOG2 written while IDLE is clear");
    reg_read(RegBaseLo, value);
    if (value != RingBase[31:0]) fail($sformatf("ring moved: RING_BASE_LO reads %h", value));
    reg_read(RegSizeLog2, value);
    if (value != 32'd3) fail($sformatf("ring moved: RING_SIZE_LOG2 reads %0d", value));
    w_hold = 0;
    repeat (100) @(posedge clk);
    reg_write(RegCtrl, CtrlEnable | CtrlRestart);
    wait_restarted("ring moved");
    wait_idle("ring moved");

    // Disabled and idle, the ring can move
    reg_write(RegCtrl, 32'h0);
    reg_write(RegBaseLo, MovedRingBase[31:0]);
    reg_read(RegBaseLo, value);
    if (value != MovedRingBase[31:0]) fail($sformatf("ring moved: RING_BASE_LO reads %h", value));
    foreach (wb_seen[i]) begin
      if ((wb_seen[i].at >= moved_at) && (wb_seen[i].addr >= MovedRingBase)) begin
        fail($sformatf(
             "ring moved: write-back to %h in the moved ring, which holds no slot given",
             wb_seen[i].addr
             ));
      end
    end
  endtask

  // Lines of random length and format arrive on every beam in buffers of random size while
  // the host restarts the ring at random moments, sometimes after a write-back error. Every
  // descriptor must be valid, every line counted once, and no slot or buffer used that the
  // host has not given.
  bit storm_run = 0;
  int storm_sent = 0;

  task automatic storm_lines(int b);
    while (storm_run) begin
      send_line(b, gen_range(1, 80), bit'(gen_range(0, 1)));
      storm_sent++;
      repeat (gen_range(0, 30)) @(posedge clk);
    end
  endtask

  // Read back the descriptors of the old ring that carry DONE, then give up the ring
  task automatic storm_restart();
    reg_write(RegCtrl, CtrlEnable | CtrlRestart);
    wait_restarted("restart storm");
    while (host_done < host_prod) begin
      logic [127:0] beat1;
      beat1 = mem_read(36'(slot_addr(host_done % (1 << ring_log2)) >> 4) + 1);
      if (!beat1[127]) break;
      check_descriptor(host_done);
      host_done++;
    end
    forget_ring(ring_log2);
  endtask

  task automatic storm_refill();
    int room;
    room = (1 << ring_log2) - (host_prod - host_done);
    if (room < 2) return;
    for (int i = 0; i < room; i++) give(gen_range(0, 3) == 0 ? SmallCapacity : LargeCapacity);
    hand_over();
  endtask

  task automatic case_restart_storm();
    int restarts;
    int errors_planted;
    logic [31:0] value;
    int dropped;
    ring_start(3);
    clear_counters();
    b_latency_min = 1;
    b_latency_max = 60;
    restarts = 0;
    errors_planted = 0;
    storm_run = 1;
    for (int b = 0; b < NumBeams; b++) begin
      automatic int beam_index = b;
      fork
        storm_lines(beam_index);
      join_none
    end
    for (int step = 0; step < 400; step++) begin
      repeat (gen_range(20, 120)) @(posedge clk);
      collect();
      if (gen_range(0, 15) == 0) begin
        storm_restart();
        restarts++;
        werr_lo = '1;
        werr_hi = '0;
        if (gen_range(0, 3) == 0) begin
          int slot;
          slot = gen_range(0, 7);
          werr_lo = slot_addr(slot);
          werr_hi = slot_addr(slot) + 31;
          errors_planted++;
        end
      end
      if (dma_halted) begin
        storm_restart();
        restarts++;
        werr_lo = '1;
        werr_hi = '0;
      end
      storm_refill();
    end
    storm_run = 0;
    wait fork;
    werr_lo = '1;
    werr_hi = '0;
    wait_idle("restart storm");
    collect();

    // Every line sent is published or counted as dropped exactly once
    dropped = 0;
    for (int i = 0; i < 5; i++) begin
      reg_read(RegDropNobuf + 12'(4 * i), value);
      dropped += int'(value);
      if (i == DropSize) begin
        if (int'(value) < handbacks_seen) begin
          fail($sformatf("restart storm: DROP_SIZE %0d below %0d hand-backs", value, handbacks_seen
               ));
        end
      end
    end
    reg_read(RegPublished, value);
    checks_made++;
    if (int'(value) != published_seen) begin
      fail($sformatf(
           "restart storm: LINES_PUBLISHED %0d, %0d descriptors of published lines",
           value,
           published_seen
           ));
    end
    if (done_pulses - done_before != int'(value)) fail("restart storm: LINE_DONE pulses differ");
    if (int'(value) + dropped != storm_sent) begin
      fail(
          $sformatf(
          "restart storm: %0d lines sent, %0d published and %0d dropped", storm_sent, value, dropped
          ));
    end
    if (halt_pulses - halt_before > errors_planted) fail("restart storm: more halts than errors");
    $display("[%0d] restart storm: %0d lines, %0d published, %0d handed back, %0d dropped, %s",
             cycle, storm_sent, value, handbacks_seen, dropped,
             $sformatf("%0d restarts, %0d halts", restarts, halt_pulses - halt_before));
  endtask

  // ------------------------------------------------------------------
  // Sequence
  // ------------------------------------------------------------------
  initial begin
    string name;
    int unsigned seed;
    for (int b = 0; b < NumBeams; b++) beam_drive[b] = '0;
    cmp_drop = '0;
    reg_req = '0;
    fetch_req = '0;
    seed = 0;
    if (!$value$plusargs("case=%s", name)) name = "";
    if ($value$plusargs("seed=%d", seed)) begin
      gen_state = gen_state ^ (seed * 32'h9E37_79B9);
      if (gen_state == 0) gen_state = 1;
    end
    $display("tb_szb_dma_cases: %0d beams, case %s, seed %0d", NumBeams, name, seed);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    case (name)
      "handback_beside_publish": case_handback_beside_publish();
      "handback_at_restart": case_handback_at_restart();
      "handback_at_halt": case_handback_at_halt();
      "restart_meets_restart": case_restart_meets_restart();
      "done_after_restart": case_done_after_restart();
      "table_error_desc_owed": case_table_error_desc_owed();
      "table_full_stall": case_table_full_stall();
      "four_handbacks": case_four_handbacks();
      "old_line_after_restart": case_old_line_after_restart();
      "handback_in_flight_at_restart": case_handback_in_flight_at_restart();
      "handback_at_drain": case_handback_at_drain();
      "handback_at_reset": case_handback_at_reset();
      "restart_storm": case_restart_storm();
      "ring_moved_while_disabled": case_ring_moved_while_disabled();
      "old_line_after_halt": case_old_line_after_halt();
      default: check_abort($sformatf("unknown case '%s'", name));
    endcase

    repeat (20) @(posedge clk);
    $display("[%0d] %s: %0d lines published, %0d buffers handed back", cycle, name, published_seen,
             handbacks_seen);
    check_verdict(checks_made);
  end

endmodule
