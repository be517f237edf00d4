// DMA unit testbench

`timescale 1ns / 1ps

module tb_szb_dma;
  import szb_pkg::*;

`ifdef SZB_REDUCED
  localparam szb_cfg_t Cfg = SzbCfgReduced;
`else
  localparam szb_cfg_t Cfg = SzbCfgFull;
`endif
  localparam int NumBeams = Cfg.NumBeams;
  localparam longint WatchdogCycles = 3_000_000;
  localparam logic [39:0] RingBase = 40'h00_4000_0000;
  localparam logic [39:0] BufferBase = 40'h10_0000_0000;
  localparam logic [39:0] TableBase = 40'h02_0000_0000;
  localparam logic [31:0] BufferCapacity = 32'h0000_8000;
  localparam logic [1:0] RespSlverr = 2'b10;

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
  localparam logic [11:0] RegDropOverflow = 12'h124;
  localparam logic [11:0] RegDropBresp = 12'h128;
  localparam logic [11:0] RegDropHalted = 12'h12C;
  localparam logic [11:0] RegDropSize = 12'h130;
  localparam logic [11:0] RegPublished = 12'h134;
  localparam logic [11:0] RegDropCompound = 12'h138;

  // Clock, reset and watchdog
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  localparam string UnitName = "dma";
  localparam int UnitErrorsShown = 40;
  `include "szb_unit_check.svh"

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) check_abort($sformatf("watchdog expired at cycle %0d", cycle));
  end

  // Count an error with its cycle, and stop once more errors came than are shown
  function automatic void fail(string message);
    check_fail($sformatf("[%0d] %s", cycle, message));
    if (errors > UnitErrorsShown) check_abort("too many errors");
  endfunction

  // Seeded generators
  int unsigned gen_state = 32'h1234_5678;
  int unsigned model_state = 32'h0bad_cafe;

  // Step one xorshift generator
  function automatic int unsigned xorshift(inout int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  // Keep the two generators apart, so the traffic does not depend on the model
  function automatic int unsigned gen_next();
    return xorshift(gen_state);
  endfunction

  function automatic int unsigned model_next();
    return xorshift(model_state);
  endfunction

  function automatic int gen_range(int lo, int hi);
    return lo + int'(gen_next() % (hi - lo + 1));
  endfunction

  function automatic bit model_chance(int percent);
    return (model_next() % 100) < percent;
  endfunction

  function automatic int model_range(int lo, int hi);
    return lo + int'(model_next() % (hi - lo + 1));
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
  // Host memory model
  // ------------------------------------------------------------------
  logic [127:0] mem[bit [35:0]];

  int aw_percent = 100;
  int w_percent = 100;
  int ar_percent = 100;
  int r_percent = 100;
  int b_latency_min = 1;
  int b_latency_max = 1;
  int r_latency_min = 1;
  int r_latency_max = 1;
  longint stall_until = 0;
  logic [39:0] werr_lo = '1;
  logic [39:0] werr_hi = '0;
  bit werr_oneshot = 0;
  logic [39:0] rerr_lo = '1;
  logic [39:0] rerr_hi = '0;
  int werr_hits = 0;
  logic [39:0] w_hold_addr = '1;
  bit w_hold_armed = 0;
  bit w_hold = 0;
  int rerr_hits = 0;
  int cover_boundary_cut = 0;

  typedef struct {
    logic [39:0] addr;
    int len;
    int got;
    bit err;
  } wburst_t;
  typedef struct {
    longint due;
    logic [1:0] resp;
  } bresp_t;
  typedef struct {
    logic [39:0] addr;
    int len;
    longint due;
    bit err;
  } rburst_t;

  wburst_t wq[$];
  bresp_t bq[$];
  rburst_t rq[$];
  int r_beat;
  int w_out;
  int r_out;
  int max_w_out;
  int max_r_out;
  szb_axi_req_t prev_req;
  szb_axi_rsp_t prev_rsp;
  bit prev_check;

  function automatic logic [127:0] mem_read(logic [35:0] index);
    if (mem.exists(index)) return mem[index];
    return '0;
  endfunction

  function automatic bit hits(logic [39:0] addr, int len, logic [39:0] lo, logic [39:0] hi);
    logic [39:0] last;
    last = addr + 40'((len + 1) * 16) - 1;
    return (addr <= hi) && (last >= lo);
  endfunction

  function automatic void check_ax(string name, szb_axi_ax_t ax);
    if (ax.len > 15) fail($sformatf("%s len %0d over 15", name, ax.len));
    if (ax.size != 3'd4) fail($sformatf("%s size %0d", name, ax.size));
    if (ax.burst != AxiBurstIncr) fail($sformatf("%s not INCR", name));
    if (ax.id != '0) fail($sformatf("%s id %0d", name, ax.id));
    if (ax.addr[3:0] != 0) fail($sformatf("%s unaligned %h", name, ax.addr));
    if ((int'(ax.addr[11:4]) + int'(ax.len)) > 255) begin
      fail($sformatf("%s at %h len %0d crosses 4 KB", name, ax.addr, ax.len));
    end
  endfunction

  task automatic model_step();
    szb_axi_rsp_t next;
    next = axi_rsp;

    // Check that valid holds and payload stays while not ready
    if (prev_check) begin
      if (prev_req.aw_valid && !prev_rsp.aw_ready &&
          (!axi_req.aw_valid || (axi_req.aw != prev_req.aw))) begin
        fail("AW dropped or changed before ready");
      end
      if (prev_req.w_valid && !prev_rsp.w_ready &&
          (!axi_req.w_valid || (axi_req.w != prev_req.w))) begin
        fail("W dropped or changed before ready");
      end
      if (prev_req.ar_valid && !prev_rsp.ar_ready &&
          (!axi_req.ar_valid || (axi_req.ar != prev_req.ar))) begin
        fail("AR dropped or changed before ready");
      end
    end
    prev_req   = axi_req;
    prev_rsp   = axi_rsp;
    prev_check = 1;

    // Accept a write address
    if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      bit err;
      check_ax("AW", axi_req.aw);
      if ((axi_req.aw.len < 15) && ((int'(axi_req.aw.addr[11:4]) + int'(axi_req.aw.len)) == 255))
      begin
        cover_boundary_cut++;
      end
      err = hits(axi_req.aw.addr, int'(axi_req.aw.len), werr_lo, werr_hi);
      if (err) begin
        werr_hits++;
        if (werr_oneshot) begin
          werr_lo = '1;
          werr_hi = '0;
        end
      end
      if (w_hold_armed && (axi_req.aw.addr == w_hold_addr) && (axi_req.aw.len == 8'd1)) begin
        w_hold_armed = 0;
        w_hold = 1;
        $display("[%0d] write-back to %h accepted, W held", cycle, w_hold_addr);
      end
      wq.push_back('{addr: axi_req.aw.addr, len: int'(axi_req.aw.len), got: 0, err: err});
      w_out++;
      if (w_out > max_w_out) max_w_out = w_out;
      if (w_out > 8) fail("more than 8 writes outstanding");
    end

    // Accept a write beat
    if (axi_req.w_valid && axi_rsp.w_ready) begin
      if (wq.size() == 0) begin
        fail("W beat before its AW");
      end else begin
        if (axi_req.w.strb != '1) fail("W strobe not full");
        if (axi_req.w.last != (wq[0].got == wq[0].len)) begin
          fail($sformatf("WLAST wrong at beat %0d of %0d", wq[0].got, wq[0].len + 1));
        end
        if (!wq[0].err) begin
          mem[36'(wq[0].addr>>4)+36'(wq[0].got)] = axi_req.w.data;
        end
        wq[0].got++;
        if (wq[0].got > wq[0].len) begin
          bq.push_back('{due: cycle + model_range(b_latency_min, b_latency_max),
                       resp: wq[0].err ? RespSlverr : AxiRespOkay});
          void'(wq.pop_front());
        end
      end
    end

    // Return write responses in order
    if (axi_rsp.b_valid && axi_req.b_ready) begin
      void'(bq.pop_front());
      w_out--;
      next.b_valid = 1'b0;
    end
    if (!next.b_valid && (bq.size() > 0) && (bq[0].due <= cycle)) begin
      next.b_valid = 1'b1;
      next.b.id = '0;
      next.b.resp = bq[0].resp;
    end

    // Accept a read address
    if (axi_req.ar_valid && axi_rsp.ar_ready) begin
      bit err;
      check_ax("AR", axi_req.ar);
      err = hits(axi_req.ar.addr, int'(axi_req.ar.len), rerr_lo, rerr_hi);
      if (err) rerr_hits++;
      rq.push_back('{addr: axi_req.ar.addr, len: int'(axi_req.ar.len),
                   due: cycle + model_range(r_latency_min, r_latency_max), err: err});
      r_out++;
      if (r_out > max_r_out) max_r_out = r_out;
      if (r_out > 8) fail("more than 8 reads outstanding");
    end

    // Return read beats in order
    if (axi_rsp.r_valid && axi_req.r_ready) begin
      next.r_valid = 1'b0;
      r_beat++;
      if (r_beat > rq[0].len) begin
        void'(rq.pop_front());
        r_beat = 0;
        r_out--;
      end
    end
    if (!next.r_valid && (rq.size() > 0) && (rq[0].due <= cycle) && model_chance(r_percent)) begin
      next.r_valid = 1'b1;
      next.r.id = '0;
      next.r.data = mem_read(36'(rq[0].addr >> 4) + 36'(r_beat));
      next.r.resp = rq[0].err ? RespSlverr : AxiRespOkay;
      next.r.last = (r_beat == rq[0].len);
    end

    // Draw the ready signals of the next cycle
    next.aw_ready = (cycle >= stall_until) && model_chance(aw_percent);
    next.w_ready  = (cycle >= stall_until) && !w_hold && model_chance(w_percent);
    next.ar_ready = model_chance(ar_percent);
    axi_rsp <= next;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_rsp <= '0;
      wq.delete();
      bq.delete();
      rq.delete();
      r_beat = 0;
      w_out = 0;
      r_out = 0;
      prev_check = 0;
    end else begin
      model_step();
    end
  end

  function automatic bit model_quiet();
    return (wq.size() == 0) && (bq.size() == 0) && (rq.size() == 0) && !axi_rsp.b_valid &&
        !axi_rsp.r_valid && (w_out == 0) && (r_out == 0);
  endfunction

  task automatic model_profile(int aw, int w, int ar, int r, int bmin, int bmax, int rmin,
                               int rmax);
    aw_percent = aw;
    w_percent = w;
    ar_percent = ar;
    r_percent = r;
    b_latency_min = bmin;
    b_latency_max = bmax;
    r_latency_min = rmin;
    r_latency_max = rmax;
  endtask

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

  task automatic reg_write(logic [11:0] addr, logic [31:0] wdata, bit expect_error = 0);
    logic [31:0] rdata;
    bit error;
    reg_access(1, addr, wdata, rdata, error);
    if (error != expect_error) begin
      fail($sformatf("write %h: error %0d, expected %0d", addr, error, expect_error));
    end
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] rdata);
    bit error;
    reg_access(0, addr, '0, rdata, error);
    if (error) fail($sformatf("read %h refused", addr));
  endtask

  // ------------------------------------------------------------------
  // Lines and scoreboard
  // ------------------------------------------------------------------
  typedef struct packed {
    szb_tag_t   tag;
    szb_flags_t flags;
    logic       published;
    logic       handed;
    logic       live;
    int         seq;
  } line_t;

  line_t lines[longint];
  logic [31:0] firing_number = 32'd100;
  int line_seq = 0;
  int lines_sent = 0;
  int lines_checked = 0;
  int handbacks_checked = 0;
  int last_seq[NumBeams];
  int cover_rf = 0;
  int cover_iq = 0;
  int cover_bank[2] = '{0, 0};
  int cover_full_beat = 0;
  int cover_single = 0;
  bit gen_abort = 0;
  int format_mode = 0;
  int count_min = 1;
  int count_max = 200;
  bit stagger = 0;

  function automatic longint line_key(logic [31:0] firing, int beam);
    return {30'b0, firing, 2'(beam)};
  endfunction

  function automatic int line_beats(int count, bit iq);
    return iq ? (count + 3) / 4 : (count + 7) / 8;
  endfunction

  // Build one beat of a line from its samples
  function automatic logic [127:0] expected_beat(line_t line, int beam, int index);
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
        value = sample_value(line.tag.firing, beam, sample);
        if (iq) data[32*lane+:32] = value;
        else data[16*lane+:16] = value[15:0];
      end
    end
    return data;
  endfunction

  // Play firings, all beams together at one sample per frame each
  task automatic play_firings(int count, int gap_frames);
    for (int firing = 0; firing < count && !gen_abort; firing++) begin
      int counts[NumBeams];
      szb_tag_t tags[NumBeams];
      szb_flags_t flags[NumBeams];
      int longest;
      bit iq;
      logic bank;
      firing_number++;
      iq = (format_mode == 2) ? bit'(gen_range(0, 1)) : bit'(format_mode);
      bank = bit'(gen_range(0, 1));
      longest = 0;
      for (int b = 0; b < NumBeams; b++) begin
        line_t line;
        counts[b] = gen_range(count_min, count_max);
        if (counts[b] > longest) longest = counts[b];
        tags[b] = '{
            firing: firing_number,
            frame: 32'(cycle / 10),
            line: 16'(gen_range(0, 65535)),
            beam: 2'(b),
            bank: bank,
            rx_profile: 8'(gen_range(0, 63)),
            format: iq ? FmtIq : FmtRf,
            decim: 2'(gen_range(0, 3)),
            count: 16'(counts[b]),
            cpos: PosSingle,
            shift: 3'(gen_range(0, 4)),
            group_size: 5'(gen_range(1, 16))
        };
        flags[b] = szb_flags_t'(8'(gen_range(0, 31)));
        line.tag = tags[b];
        line.flags = flags[b];
        line.published = 0;
        line.handed = 0;
        line.live = 1;
        line.seq = line_seq++;
        lines[line_key(firing_number, b)] = line;
        lines_sent++;
      end
      for (int m = 0; m < longest && !gen_abort; m++) begin
        for (int slot = 0; slot < SlotsPerFrame; slot++) begin
          @(posedge clk);
          for (int b = 0; b < NumBeams; b++) begin
            szb_beam_t sample;
            sample.valid = (m < counts[b]) && (slot == (stagger ? 2 * b : 0));
            sample.first = (m == 0);
            sample.last  = (m == counts[b] - 1);
            sample.data  = sample_value(firing_number, b, m);
            // Junk header and flags where they are not valid
            sample.tag   = (m == 0) ? tags[b] : szb_tag_t'($bits(szb_tag_t)'({4{gen_next()}}));
            sample.flags = (m == counts[b] - 1) ? flags[b] : szb_flags_t'(8'hA5);
            beam[b] <= sample.valid ? sample : '0;
          end
        end
      end
      @(posedge clk);
      beam <= '0;
      repeat (gap_frames * 10) @(posedge clk);
    end
  endtask

  // ------------------------------------------------------------------
  // Host software: ring refill and descriptor checks
  // ------------------------------------------------------------------
  int ring_log2 = 4;
  int host_prod = 0;
  int host_done = 0;
  int next_buffer = 0;
  bit host_run = 0;
  bit host_busy = 0;
  bit host_give = 1;
  logic [31:0] host_capacity = BufferCapacity;
  logic [31:0] given[logic [39:0]];
  logic [31:0] retired[logic [39:0]];

  function automatic logic [39:0] slot_addr(int slot);
    return RingBase + 40'(slot * 32);
  endfunction

  function automatic logic [39:0] new_buffer();
    logic [39:0] addr;
    logic [11:0] offsets[4] = '{12'h000, 12'hF80, 12'hFF0, 12'h7A0};
    addr = BufferBase + 40'(next_buffer) * 40'h1_0000 + 40'(offsets[next_buffer%4]);
    next_buffer++;
    return addr;
  endfunction

  task automatic host_refill();
    int size;
    size = 1 << ring_log2;
    if (!host_give) return;
    if (host_prod - host_done >= size) return;
    while (host_prod - host_done < size) begin
      logic [39:0] addr;
      logic [35:0] index;
      addr = new_buffer();
      index = 36'(slot_addr(host_prod % size) >> 4);
      mem[index] = {32'h0, host_capacity, 24'h0, addr[39:32], addr[31:0]};
      mem[index+1] = '0;
      given[addr] = host_capacity;
      host_prod++;
    end
    reg_write(RegProd, 32'(host_prod & 16'hFFFF));
  endtask

  // Take the capacity given with a buffer, from the current ring or from one given up
  // at a restart, and forget the buffer
  function automatic bit take_given(logic [39:0] buffer, bit old_ring,
                                    output logic [31:0] capacity);
    if (old_ring && retired.exists(buffer)) begin
      capacity = retired[buffer];
      retired.delete(buffer);
      return 1;
    end
    if (!old_ring && given.exists(buffer)) begin
      capacity = given[buffer];
      given.delete(buffer);
      return 1;
    end
    capacity = '0;
    return 0;
  endfunction

  task automatic check_descriptor(int number, bit old_ring = 0);
    logic [127:0] beat0;
    logic [127:0] beat1;
    logic [31:0] word[8];
    logic [39:0] buffer;
    logic [31:0] capacity;
    longint key;
    line_t line;
    int beam_index;
    int beats;
    bit iq;
    bit handback;
    int slot;
    slot  = number % (1 << ring_log2);
    beat0 = mem_read(36'(slot_addr(slot) >> 4));
    beat1 = mem_read(36'(slot_addr(slot) >> 4) + 1);
    for (int i = 0; i < 4; i++) begin
      word[i]   = beat0[32*i+:32];
      word[i+4] = beat1[32*i+:32];
    end
    if (!word[7][31]) begin
      fail($sformatf("descriptor %0d published without DONE", number));
      return;
    end
    beam_index = int'(word[6][17:16]);
    key = line_key(word[4], beam_index);
    if (!lines.exists(key)) begin
      fail($sformatf("descriptor %0d names unknown line %0d beam %0d", number, word[4], beam_index
           ));
      return;
    end
    line = lines[key];
    handback = (word[2] == 0);
    if (line.published || line.handed) begin
      fail($sformatf("line %0d beam %0d written back twice", word[4], beam_index));
    end
    if (!line.live) fail($sformatf("line %0d beam %0d from before a reset", word[4], beam_index));
    line.published = !handback;
    line.handed = handback;
    lines[key] = line;
    iq = (line.tag.format == FmtIq);
    beats = line_beats(int'(line.tag.count), iq);
    buffer = {word[1][7:0], word[0]};
    if (!take_given(buffer, old_ring, capacity)) begin
      fail($sformatf(
           "line %0d beam %0d in buffer %h that was not given", word[4], beam_index, buffer));
    end else if (handback && (capacity >= 32'(beats * 16))) begin
      fail($sformatf("buffer %h of %0d bytes handed back for a line of %0d bytes", buffer,
                     capacity, beats * 16));
    end else if (!handback && (capacity < 32'(beats * 16))) begin
      fail("buffer capacity exceeded");
    end
    if (handback) begin
      handbacks_checked++;
    end else begin
      lines_checked++;
      if (iq) cover_iq++;
      else cover_rf++;
      cover_bank[line.tag.bank]++;
      if ((int'(line.tag.count) % (iq ? 4 : 8)) == 0) cover_full_beat++;
      if (line.tag.count == 1) cover_single++;
    end

    // Check every header field. A buffer handed back has no bytes and no group size.
    if (word[1][31:8] != 0) fail("descriptor word 1 upper bits set");
    if (!handback && (word[2] != 32'(beats * 16))) begin
      fail($sformatf("bytes written %0d, expected %0d", word[2], beats * 16));
    end
    if (handback && (word[3] != 0)) begin
      fail($sformatf("word 3 %h of a buffer handed back, expected 0", word[3]));
    end
    if (!handback && (word[3] != {27'b0, line.tag.group_size})) begin
      fail($sformatf("word 3 %h, expected group size %0d", word[3], line.tag.group_size));
    end
    if (word[5] != line.tag.frame) fail("frame mismatch");
    if (word[6] != {line.tag.decim, line.tag.format, line.tag.rx_profile, 1'b0, line.tag.bank,
                    line.tag.beam, line.tag.line}) begin
      fail($sformatf("word 6 %h mismatch for line %0d beam %0d", word[6], word[4], beam_index));
    end
    if (word[7] != {1'b1, 7'b0, line.flags, line.tag.count}) begin
      fail($sformatf("word 7 %h mismatch for line %0d beam %0d", word[7], word[4], beam_index));
    end

    // Check the buffer contents, padding included
    for (int i = 0; i < beats && !handback; i++) begin
      logic [127:0] got;
      logic [127:0] want;
      got  = mem_read(36'(buffer >> 4) + 36'(i));
      want = expected_beat(line, beam_index, i);
      if (got !== want) begin
        fail($sformatf(
             "line %0d beam %0d beat %0d: got %h want %h", word[4], beam_index, i, got, want));
        break;
      end
    end

    // Lines of one beam complete in order
    if (line.seq <= last_seq[beam_index]) begin
      fail($sformatf("line %0d beam %0d published out of order", word[4], beam_index));
    end
    last_seq[beam_index] = line.seq;
  endtask

  task automatic host_service();
    logic [31:0] done;
    host_busy = 1;
    reg_read(RegDone, done);
    while (16'(host_done) != done[15:0]) begin
      check_descriptor(host_done);
      host_done++;
    end
    host_refill();
    host_busy = 0;
  endtask

  initial begin
    forever begin
      repeat (48) @(posedge clk);
      if (host_run && rst_n) host_service();
    end
  end

  task automatic host_pause();
    host_run = 0;
    while (host_busy) @(posedge clk);
  endtask

  // ------------------------------------------------------------------
  // Event monitors
  // ------------------------------------------------------------------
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

  // Buffers in the pool, being fetched or held by lines never exceed the pool's room
  localparam int PoolDepth = 8 + 4 * NumBeams;
  int most_owned = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      int owned;
      owned = int'(dut.u_pool.count_q) + int'(dut.u_fetch.inflight_q);
      for (int b = 0; b < NumBeams; b++) begin
        owned += int'(3'(dut.u_linebuf.tail_q[b] - dut.u_linebuf.head_q[b]));
      end
      if (owned > most_owned) most_owned = owned;
      if (owned > PoolDepth) begin
        fail($sformatf("%0d buffers owned (pool %0d, reads %0d), pool room is %0d", owned,
                       dut.u_pool.count_q, dut.u_fetch.inflight_q, PoolDepth));
      end
    end
  end

  // ------------------------------------------------------------------
  // Table fetch
  // ------------------------------------------------------------------
  int fetch_ready_percent = 60;

  always @(posedge clk) begin
    fetch_beat_ready <= rst_n && model_chance(fetch_ready_percent);
  end

  task automatic table_fetch(logic [39:0] addr, int beats, bit expect_error, bit first_cycle = 0);
    int got;
    bit done_seen;
    bit error_seen;
    longint start;
    for (int i = 0; i < beats; i++) begin
      mem[36'(addr>>4)+36'(i)] = {4{sample_value(32'hFEED, 0, i + int'(addr[15:4]))}};
    end
    if (!first_cycle) @(posedge clk);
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
        logic [127:0] want;
        want = {4{sample_value(32'hFEED, 0, got + int'(addr[15:4]))}};
        if (got >= beats) fail("table fetch handed too many beats");
        else if (fetch_beat_data != want) fail($sformatf("table beat %0d data mismatch", got));
        got++;
      end
      if (fetch_done) begin
        done_seen  = 1;
        error_seen = fetch_error;
      end
      if (cycle - start > 200000) begin
        fail("table fetch never finished");
        break;
      end
    end
    if (got != beats) fail($sformatf("table fetch handed %0d of %0d beats", got, beats));
    if (error_seen != expect_error) begin
      fail($sformatf("table fetch error %0d, expected %0d", error_seen, expect_error));
    end
    $display("[%0d] table fetch of %0d beats at %h: %0d beats, error %0d", cycle, beats, addr, got,
             error_seen);
  endtask

  // ------------------------------------------------------------------
  // Phase helpers
  // ------------------------------------------------------------------
  int phase_sent = 0;
  int phase_checked = 0;
  int phase_handbacks = 0;
  bit handbacks_lost = 0;
  int phase_done_pulses = 0;
  int phase_drop_pulses = 0;

  task automatic wait_idle(string what, int limit = 400000);
    longint start;
    int quiet;
    start = cycle;
    quiet = 0;
    while (quiet < 64) begin
      @(posedge clk);
      quiet = (dma_idle && model_quiet()) ? quiet + 1 : 0;
      if (cycle - start > limit) begin
        fail($sformatf("%s: no IDLE after %0d cycles", what, limit));
        return;
      end
    end
    if (host_run) begin
      host_pause();
      host_service();
      host_run = 1;
    end
  endtask

  task automatic clear_counters();
    for (logic [11:0] addr = RegDropNobuf; addr <= RegDropCompound; addr += 4) begin
      reg_write(addr, '0);
    end
    phase_sent = lines_sent;
    phase_checked = lines_checked;
    phase_handbacks = handbacks_checked;
    phase_done_pulses = done_pulses;
    phase_drop_pulses = drop_pulses;
  endtask

  // Compare counters with the lines sent and checked in this phase
  task automatic check_counts(string phase, int nobuf, int overflow, int bresp, int halted,
                              int size);
    logic [31:0] count[6];
    int expected[5];
    int sent;
    int checked;
    int dropped;
    logic [31:0] value;
    expected = '{nobuf, overflow, bresp, halted, size};
    for (int i = 0; i < 6; i++) reg_read(RegDropNobuf + 12'(4 * i), count[i]);
    sent = lines_sent - phase_sent;
    checked = lines_checked - phase_checked;
    dropped = 0;
    for (int i = 0; i < 5; i++) begin
      dropped += int'(count[i]);
      if ((expected[i] >= 0) && (int'(count[i]) != expected[i])) begin
        fail($sformatf("%s: drop counter %0d is %0d, expected %0d", phase, i, count[i], expected[i]
             ));
      end
      if ((expected[i] == -2) && (count[i] == 0)) begin
        fail($sformatf("%s: drop counter %0d is zero, expected some", phase, i));
      end
    end
    reg_read(RegDropCompound, value);
    if (value != 0) fail($sformatf("%s: DROP_COMPOUND %0d without compound drops", phase, value));

    // Every buffer too small for its line comes back in a descriptor of its own
    if (!handbacks_lost && (int'(count[4]) != handbacks_checked - phase_handbacks)) begin
      fail($sformatf("%s: DROP_SIZE %0d, %0d buffers handed back", phase, count[4],
                     handbacks_checked - phase_handbacks));
    end
    if (int'(count[5]) != checked) begin
      fail($sformatf("%s: LINES_PUBLISHED %0d, host checked %0d", phase, count[5], checked));
    end
    if (done_pulses - phase_done_pulses != int'(count[5])) begin
      fail($sformatf(
           "%s: %0d line_done pulses for %0d lines published",
           phase,
           done_pulses - phase_done_pulses,
           count[5]
           ));
    end
    if ((drop_pulses - phase_drop_pulses > dropped) ||
        ((dropped > 0) && (drop_pulses == phase_drop_pulses))) begin
      fail($sformatf(
           "%s: %0d line_drop pulses for %0d lines dropped",
           phase,
           drop_pulses - phase_drop_pulses,
           dropped
           ));
    end
    if (dropped + int'(count[5]) != sent) begin
      fail($sformatf("%s: %0d sent, %0d published + %0d dropped", phase, sent, count[5], dropped));
    end
    $display("[%0d] %s: sent %0d, published %0d, dropped nobuf %0d overflow %0d bresp %0d %s",
             cycle, phase, sent, count[5], count[0], count[1], count[2],
             $sformatf("halted %0d size %0d, handed back %0d", count[3], count[4],
                       handbacks_checked - phase_handbacks));
  endtask

  // Wait until a restart has taken effect, which DMA_STATUS.RESTARTING shows
  task automatic wait_restarted(string what, int limit = 200000);
    logic [31:0] status;
    longint start;
    start = cycle;
    reg_read(RegStatus, status);
    while (status[4]) begin
      if (cycle - start > limit) begin
        fail($sformatf("%s: RESTARTING still set after %0d cycles", what, limit));
        return;
      end
      repeat (10) @(posedge clk);
      reg_read(RegStatus, status);
    end
  endtask

  // Give up the buffers of the old ring, write the ring from slot 0 and hand it over
  task automatic ring_fill(int log2, bit expect_fill = 1);
    ring_log2 = log2;
    host_prod = 0;
    host_done = 0;
    foreach (given[addr]) retired[addr] = given[addr];
    given.delete();
    for (int b = 0; b < NumBeams; b++) last_seq[b] = -1;
    host_refill();

    // Let the prefetch fill the pool before lines arrive
    for (int poll = 0; poll < 100 && host_give; poll++) begin
      logic [31:0] fetched;
      reg_read(RegFetch, fetched);
      if (fetched[15:0] == 16'(host_prod)) break;
      if ((poll == 99) && expect_fill) fail("RING_FETCH never reached RING_PROD");
      repeat (20) @(posedge clk);
    end
  endtask

  // Program the ring from slot 0 and start the writer
  task automatic ring_setup(int log2, bit expect_fill = 1);
    reg_write(RegCtrl, 32'h0);
    reg_write(RegCtrl, 32'h4);
    wait_restarted("ring setup");
    reg_write(RegBaseLo, RingBase[31:0]);
    reg_write(RegBaseHi, 32'(RingBase[39:32]));
    reg_write(RegSizeLog2, 32'(log2));
    reg_write(RegCtrl, 32'h1);
    ring_fill(log2, expect_fill);
  endtask

  task automatic check_status(string what, logic [5:0] want, logic [5:0] mask = '1);
    logic [31:0] status;
    reg_read(RegStatus, status);
    if ((status[5:0] & mask) != (want & mask)) begin
      fail($sformatf("%s: DMA_STATUS %b, expected %b", what, status[5:0], want));
    end
  endtask

  // Read old descriptors that completed while the host was paused, up to the first without DONE
  task automatic harvest_ring();
    while (host_done < host_prod) begin
      logic [127:0] beat1;
      beat1 = mem_read(36'(slot_addr(host_done % (1 << ring_log2)) >> 4) + 1);
      if (!beat1[127]) break;
      check_descriptor(host_done);
      host_done++;
    end
  endtask

  // Give a new ring while the host is paused, then let the host run
  task automatic restart_ring(int log2, bit expect_fill = 1);
    host_pause();
    ring_setup(log2, expect_fill);
    host_run = 1;
  endtask

  // Check the counters of a phase once the block is idle
  task automatic close_phase(string phase, int nobuf, int overflow, int bresp, int halted,
                             int size);
    wait_idle(phase);
    check_counts(phase, nobuf, overflow, bresp, halted, size);
  endtask

  // Play firings from cleared counters and check the counters at the end
  task automatic run_phase(string phase, int firings, int gap_frames, int nobuf, int overflow,
                           int bresp, int halted, int size);
    clear_counters();
    play_firings(firings, gap_frames);
    close_phase(phase, nobuf, overflow, bresp, halted, size);
  endtask

  // Play firings and stall every write for a while once delay cycles have passed
  task automatic play_stalled(int firings, int gap_frames, int delay, int length, string lines);
    fork
      play_firings(firings, gap_frames);
      begin
        repeat (delay) @(posedge clk);
        stall_until = cycle + length;
        $display("[%0d] writes stalled for %0d cycles during %s lines", cycle, length, lines);
      end
    join
  endtask

  // Pulse compound drops on random beams and check DROP_COMPOUND and LINE_DROP
  task automatic compound_drops();
    int sent_drops;
    int drop_cycles;
    int pulses_before;
    logic [31:0] value;
    clear_counters();
    sent_drops = 0;
    drop_cycles = 0;
    pulses_before = drop_pulses;
    for (int step = 0; step < 400; step++) begin
      logic [NumBeams-1:0] pattern;
      @(posedge clk);
      pattern = (step % 4 == 0) ? NumBeams'(gen_range(0, (1 << NumBeams) - 1)) : '0;
      if (step == 8) pattern = '1;
      cmp_drop <= pattern;
      sent_drops += $countones(pattern);
      if (pattern != '0) drop_cycles++;
    end
    @(posedge clk);
    cmp_drop <= '0;
    repeat (4) @(posedge clk);
    reg_read(RegDropCompound, value);
    if (value != 32'(sent_drops)) begin
      fail($sformatf("DROP_COMPOUND %0d, expected %0d", value, sent_drops));
    end
    if (drop_pulses - pulses_before != drop_cycles) begin
      fail($sformatf("%0d LINE_DROP pulses for %0d cycles with compound drops",
                     drop_pulses - pulses_before, drop_cycles));
    end

    // Clear by a write while drops keep coming, and count only those after the clear
    fork
      reg_write(RegDropCompound, 32'h0);
      begin
        repeat (2) @(posedge clk);
        cmp_drop <= '1;
        @(posedge clk);
        cmp_drop <= '0;
      end
    join
    repeat (4) @(posedge clk);
    reg_read(RegDropCompound, value);
    if (value != 32'(NumBeams)) begin
      fail($sformatf("DROP_COMPOUND %0d after a clear, expected %0d", value, NumBeams));
    end
    $display("[%0d] compound drops: %0d drops in %0d cycles counted, clear checked", cycle,
             sent_drops, drop_cycles);
    reg_write(RegDropCompound, 32'h0);
  endtask

  // Read DROP_COMPOUND as zero, as reset leaves every counter
  task automatic check_compound_reset(string what);
    logic [31:0] value;
    reg_read(RegDropCompound, value);
    if (value != 0) fail($sformatf("DROP_COMPOUND %0d %s, expected 0", value, what));
  endtask

  // Keep DROP_COMPOUND through refused accesses, which change nothing
  task automatic compound_count_kept();
    logic [31:0] value;
    bit error;
    @(posedge clk);
    cmp_drop <= '1;
    @(posedge clk);
    cmp_drop <= '0;
    repeat (4) @(posedge clk);
    reg_write(RegStatus, 32'h0, 1);
    reg_write(12'h1F0, 32'h0, 1);
    reg_access(0, 12'h1F0, '0, value, error);
    if (!error) fail("read of an unlisted address not refused");
    reg_write(RegDropCompound | 12'h2, 32'h0, 1);
    reg_read(RegDropCompound, value);
    if (value != 32'(NumBeams)) begin
      fail($sformatf("DROP_COMPOUND %0d after refused accesses, expected %0d", value, NumBeams));
    end
    $display("[%0d] compound drops: kept through refused accesses", cycle);
    reg_write(RegDropCompound, 32'h0);
  endtask

  // Count the lines from a sequence number on that were published
  function automatic int published_since(int seq);
    int count;
    count = 0;
    foreach (lines[key]) begin
      if (lines[key].published && (lines[key].seq >= seq)) count++;
    end
    return count;
  endfunction

  // Lines grow past the buffers that the ring holds. Each small buffer must come back as
  // a descriptor with no bytes, so the prefetch reaches the large buffers given after them.
  task automatic handback_phase();
    int late_seq;
    int late_published;
    int small_left;
    host_pause();
    host_capacity = 32'd64;
    ring_setup(5, 0);
    host_run = 1;
    clear_counters();
    format_mode = 0;
    count_min = 32;
    count_max = 32;
    play_firings(3, 20);
    host_capacity = 32'd4096;
    count_min = 200;
    count_max = 200;
    play_firings(18, 20);
    late_seq = line_seq;
    play_firings(4, 20);
    close_phase("handback", 0, 0, 0, 0, -2);
    late_published = published_since(late_seq);
    small_left = 0;
    foreach (given[addr]) begin
      if (given[addr] == 32'd64) small_left++;
    end
    $display("[%0d] handback: %0d of the last %0d lines published, %0d small buffers held",
             cycle, late_published, line_seq - late_seq, small_left);
    if (late_published != line_seq - late_seq) fail("handback: a line of the last firings lost");
    if (small_left != 0) fail($sformatf("handback: %0d small buffers never came back", small_left));
    host_capacity = BufferCapacity;
  endtask

  // The first hand-back of a firing of long lines in small buffers gets an error response.
  // It halts the writer, the others are lost to the halt, and each line counts only as
  // DROP_SIZE.
  task automatic handback_error_phase();
    int halts_before;
    host_pause();
    host_capacity = 32'd64;
    ring_setup(4);
    host_run = 1;
    clear_counters();
    halts_before = halt_pulses;
    werr_lo = RingBase;
    werr_hi = RingBase + 40'hF_FFFF;
    werr_oneshot = 1;
    handbacks_lost = 1;
    format_mode = 0;
    count_min = 100;
    count_max = 100;
    play_firings(1, 20);
    close_phase("handback error", 0, 0, 0, 0, NumBeams);
    if (werr_hits != 1) fail($sformatf("handback error: %0d write errors", werr_hits));
    if (halt_pulses != halts_before + 1) fail("handback error: halt event not seen once");
    check_status("handback error", 6'b001011);
    handbacks_lost = 0;
    werr_oneshot = 0;
    host_capacity = BufferCapacity;
    restart_ring(4);
    run_phase("after handback error", 1, 20, 0, 0, 0, 0, 0);
  endtask

  // A write-back is held in W across a restart. A host that waits for RESTARTING to clear
  // finds the write-back landed in the old ring before it rebuilds the ring. A host that
  // rebuilds at once finds it in the new ring, and the DMA must halt on its DONE bit rather
  // than take the old buffer.
  task automatic held_write_back_phase(bit host_waits);
    string phase;
    int halts_before;
    logic [31:0] value;
    phase = host_waits ? "held write-back" : "done fetched";
    host_pause();
    ring_setup(3);
    host_run = 1;
    clear_counters();
    halts_before = halt_pulses;
    format_mode = 0;
    count_min = 64;
    count_max = 64;
    w_hold_addr = slot_addr(4);
    w_hold_armed = 1;
    fork
      play_firings(6, 20);
      begin
        longint start;
        start = cycle;
        while (!w_hold && (cycle - start < 100000)) @(posedge clk);
        if (!w_hold) fail($sformatf("%s: no write-back to slot 4", phase));
        host_pause();
        reg_write(RegCtrl, 32'h5);
        fork
          begin
            repeat (150) @(posedge clk);
            w_hold = 0;
            $display("[%0d] %s: W released", cycle, phase);
          end
        join_none
        reg_read(RegStatus, value);
        if (!value[4]) fail($sformatf("%s: RESTARTING not set after the restart write", phase));

        // Later lines fit the buffer of the held write-back, so a reuse would show
        count_min = 32;
        count_max = 32;
        if (host_waits) begin
          wait_restarted(phase);
          harvest_ring();
          ring_fill(3, 0);
        end else begin
          longint halt_start;
          ring_fill(3, 0);
          halt_start = cycle;
          while (!dma_halted && (cycle - halt_start < 5000)) @(posedge clk);
          if (!dma_halted) fail($sformatf("%s: no halt on a fetched descriptor with DONE", phase));
          check_status(phase, 6'b100010, 6'b111110);
          reg_read(RegFetch, value);
          if (value != 32'd4) fail($sformatf("%s: RING_FETCH %0d, expected 4", phase, value));

          // The old write-back landed in slot 4 of the new ring
          check_descriptor(4, 1);
        end
        host_run = 1;
      end
    join
    close_phase(phase, -1, 0, 0, -1, 0);
    if (!host_waits) begin
      if (halt_pulses != halts_before + 1) fail($sformatf("%s: halt event not seen once", phase));
      check_status(phase, 6'b100011);
      restart_ring(3);
      check_status(phase, 6'b000001);
    end else if (halt_pulses != halts_before) begin
      fail($sformatf("%s: halted", phase));
    end
    run_phase({"after ", phase}, 2, 20, 0, 0, 0, 0, 0);
  endtask

  // ------------------------------------------------------------------
  // Test sequence
  // ------------------------------------------------------------------
  initial begin
    logic [31:0] value;
    int halts_before;
    int late_seq;
    int late_published;
    int unsigned seed = 0;

    gen_state   = 32'h1234_5678;
    model_state = 32'h0BAD_CAFE;
    if ($value$plusargs("seed=%d", seed)) begin
      gen_state   = gen_state ^ (seed * 32'h9E37_79B9);
      model_state = model_state ^ (seed * 32'h85EB_CA6B);
      if (gen_state == 0) gen_state = 1;
      if (model_state == 0) model_state = 1;
    end
    $display("tb_szb_dma: seed %0d", seed);
    beam = '0;
    cmp_drop = '0;
    reg_req = '0;
    fetch_req = '0;
    $display("tb_szb_dma: %0d beams, %0d output buffer beats", NumBeams, Cfg.OutBufBeats);

    // Reset, then a register read and a table fetch in the first cycle
    repeat (5) @(posedge clk);
    rst_n   <= 1'b1;
    reg_req <= '{valid: 1'b1, write: 1'b0, addr: RegStatus, wdata: '0};
    fork
      begin
        do @(posedge clk); while (!reg_rsp.ready);
        if (reg_rsp.error || (reg_rsp.rdata[3:0] != 4'b0001)) begin
          fail($sformatf("first-cycle status read %h error %0d", reg_rsp.rdata, reg_rsp.error));
        end
        reg_req <= '0;
      end
      table_fetch(TableBase + 40'hF80, 5, 0, 1);
    join
    $display("[%0d] phase reset: first-cycle register read and table fetch done", cycle);
    check_compound_reset("after reset");

    // Refused register writes
    reg_write(RegStatus, 32'h1, 1);
    reg_write(RegSizeLog2, 32'd13, 1);
    reg_write(RegSizeLog2, 32'd0, 1);
    reg_write(12'h1F0, 32'h0, 1);
    reg_write(RegCtrl, 32'h1);
    reg_write(RegBaseLo, 32'h0, 1);
    reg_write(RegCtrl, 32'h7);
    reg_read(RegCtrl, value);
    if (value != 32'h3) fail($sformatf("DMA_CTRL reads %h after writing 7", value));
    reg_write(RegCtrl, 32'h0);
    reg_write(RegSizeLog2, 32'd12);
    reg_read(RegSizeLog2, value);
    if (value != 32'd12) fail($sformatf("RING_SIZE_LOG2 reads %0d", value));

    // Basic traffic with random back-pressure and table fetches alongside
    model_profile(70, 80, 70, 80, 1, 40, 1, 30);
    restart_ring(4);
    clear_counters();
    format_mode = 2;
    count_min   = 1;
    count_max   = 300;
    fork
      play_firings(20, 20);
      begin
        table_fetch(TableBase + 40'h1F40, 37, 0);
        table_fetch(TableBase + 40'h3000, 1, 0);
        table_fetch(TableBase + 40'h8040, 300, 0);
        table_fetch(TableBase + 40'h4000, 0, 0);
      end
    join
    count_min = 1;
    count_max = 1;
    play_firings(1, 20);
    close_phase("basic", 0, 0, 0, 0, 0);
    check_status("basic", 4'b0001);

    // Full rate: four beams of IQ with the shortest firing gap
    model_profile(60, 70, 70, 80, 10, 120, 5, 60);
    format_mode = 1;
    count_min   = 1000;
    count_max   = 1500;
    run_phase("full rate", 10, 130, 0, 0, 0, 0, 0);
    $display("[%0d] full rate: at most %0d writes and %0d reads outstanding", cycle, max_w_out,
             max_r_out);

    // Write stalls that the queues and records absorb
    clear_counters();
    stagger = 1;
    play_stalled(3, 130, 3000, 8000, "long");
    count_min = 20;
    count_max = 100;
    play_stalled(8, 130, 1000, 4000, "short");
    close_phase("absorbed stall", 0, 0, 0, 0, 0);
    stagger = 0;

    // One data write answered with an error
    model_profile(70, 80, 70, 80, 1, 40, 1, 30);
    clear_counters();
    werr_lo = BufferBase;
    werr_hi = BufferBase + 40'h0F_FFFF_FFFF;
    werr_oneshot = 1;
    format_mode = 0;
    count_min = 100;
    count_max = 400;
    play_firings(4, 20);
    close_phase("bresp", 0, 0, 1, 0, 0);

    // Error on a one-burst line whose response comes after the line has ended
    clear_counters();
    model_profile(70, 80, 70, 80, 100, 300, 1, 30);
    werr_lo   = BufferBase;
    werr_hi   = BufferBase + 40'h0F_FFFF_FFFF;
    count_min = 1;
    count_max = 8;
    play_firings(3, 20);
    close_phase("late bresp", 0, 0, 1, 0, 0);
    werr_oneshot = 0;
    model_profile(70, 80, 70, 80, 1, 40, 1, 30);

    // Queue overflow while the host stalls every write
    clear_counters();
    format_mode = 1;
    count_min   = 2000;
    count_max   = 2000;
    stall_until = cycle + 30000;
    play_firings(1, 130);
    count_min = 50;
    count_max = 300;
    play_firings(2, 20);
    close_phase("overflow", 0, -2, 0, 0, 0);
    run_phase("overflow recovery", 2, 20, 0, 0, 0, 0, 0);

    // Writes slowed to 3% of cycles for many firings of long IQ lines. Lines that
    // cannot be written whole are dropped, and lines keep being published to the end.
    model_profile(30, 3, 70, 80, 4, 80, 1, 30);
    restart_ring(5, 0);
    clear_counters();
    format_mode = 1;
    count_min   = 1024;
    count_max   = 1024;
    play_firings(6, 130);
    late_seq = line_seq;
    play_firings(6, 130);
    close_phase("slow writes", 0, -2, 0, 0, 0);
    late_published = 0;
    foreach (lines[key]) begin
      if (lines[key].published && (lines[key].seq >= late_seq)) late_published++;
    end
    $display("[%0d] slow writes: %0d of the last %0d lines published, at most %0d buffers owned",
             cycle, late_published, line_seq - late_seq, most_owned);
    if (late_published == 0) fail("slow writes: no line of the last six firings published");
    model_profile(70, 80, 70, 80, 1, 40, 1, 30);

    // No free buffer
    host_pause();
    host_give = 0;
    ring_setup(4);
    clear_counters();
    format_mode = 0;
    play_firings(2, 20);
    close_phase("no buffer", 2 * NumBeams, 0, 0, 0, 0);
    host_give = 1;
    host_run  = 1;
    repeat (400) @(posedge clk);
    run_phase("no buffer refill", 2, 20, 0, 0, 0, 0, 0);

    // Buffers too small for the line
    host_pause();
    host_capacity = 32'd64;
    ring_setup(4);
    host_run = 1;
    clear_counters();
    format_mode = 0;
    count_min   = 33;
    count_max   = 100;
    play_firings(1, 20);
    count_min = 1;
    count_max = 32;
    play_firings(2, 20);
    close_phase("size", 0, 0, 0, 0, NumBeams);
    host_capacity = BufferCapacity;

    // Buffers too small after the lines grow are handed back
    model_profile(70, 80, 70, 80, 1, 40, 1, 30);
    handback_phase();
    werr_hits = 0;
    handback_error_phase();

    // Descriptor fetch error halts the writer, table fetch goes on
    host_pause();
    rerr_lo = slot_addr(3);
    rerr_hi = slot_addr(3) + 31;
    halts_before = halt_pulses;
    ring_setup(4, 0);
    host_run = 1;
    clear_counters();
    count_min = 20;
    count_max = 60;
    repeat (200) @(posedge clk);
    if (!dma_halted) fail("no halt after a descriptor fetch error");
    if (halt_pulses != halts_before + 1) fail("halt event not seen once");
    check_status("fetch error", 4'b0111);
    play_firings(2, 20);
    table_fetch(TableBase + 40'h5000, 20, 0);
    wait_idle("fetch error");
    check_status("fetch error", 4'b0111);
    check_counts("fetch error", 0, 0, 0, 2 * NumBeams, 0);
    rerr_lo = '1;
    rerr_hi = '0;
    restart_ring(4);
    repeat (300) @(posedge clk);
    check_status("restart", 4'b0001);
    run_phase("after restart", 2, 20, 0, 0, 0, 0, 0);

    // Descriptor write-back error with slow responses, so lines queue behind it
    model_profile(70, 80, 70, 80, 150, 300, 1, 30);
    clear_counters();
    halts_before = halt_pulses;
    werr_lo = RingBase;
    werr_hi = RingBase + 40'hF_FFFF;
    werr_oneshot = 1;
    play_firings(2, 20);
    wait_idle("write-back error");
    if (halt_pulses != halts_before + 1) fail("write-back error did not halt once");
    model_profile(70, 80, 70, 80, 1, 40, 1, 30);
    check_status("write-back error", 4'b1011);
    check_counts("write-back error", 0, 0, 0, -2, 0);
    table_fetch(TableBase + 40'h6000, 3, 0);
    rerr_lo = TableBase + 40'h7010;
    rerr_hi = TableBase + 40'h701F;
    table_fetch(TableBase + 40'h7000, 18, 1);
    rerr_lo = '1;
    rerr_hi = '0;
    werr_oneshot = 0;
    restart_ring(4);
    run_phase("after write-back restart", 1, 20, 0, 0, 0, 0, 0);

    // Two restarts while lines opened before the first are still held
    host_pause();
    clear_counters();
    format_mode = 0;
    count_min   = 100;
    count_max   = 100;
    stall_until = cycle + 20000;
    play_firings(1, 20);
    ring_setup(4, 0);
    ring_setup(4, 0);
    host_run = 1;
    close_phase("double restart", 0, 0, 0, NumBeams, 0);
    count_min = 1;
    count_max = 300;
    run_phase("after double restart", 2, 20, 0, 0, 0, 0, 0);

    // A write-back held across a restart, with a host that waits and one that does not
    held_write_back_phase(1);
    held_write_back_phase(0);
    count_min = 1;
    count_max = 300;

    // Drain while lines are in flight
    clear_counters();
    format_mode = 2;
    count_min   = 200;
    count_max   = 400;
    fork
      play_firings(4, 10);
      begin
        repeat (6000) @(posedge clk);
        reg_write(RegCtrl, 32'h3);
        $display("[%0d] drain set", cycle);
      end
    join
    wait_idle("drain");
    if (!dma_idle) fail("drain: idle_o low");
    check_status("drain", 4'b0001);
    check_counts("drain", 0, 0, 0, -2, 0);
    reg_write(RegCtrl, 32'h1);

    // Reset in the middle of traffic, memory model reset with the block
    model_profile(50, 60, 70, 80, 20, 200, 5, 60);
    format_mode = 1;
    count_min   = 800;
    count_max   = 1200;
    fork
      play_firings(3, 20);
      begin
        repeat (5000) @(posedge clk);
        while (!((wq.size() > 0) && (wq[0].got > 0) && (w_out > 1))) @(posedge clk);
        host_pause();
        gen_abort = 1;
        $display("[%0d] reset asserted with %0d writes outstanding, beat %0d of a burst", cycle,
                 w_out, wq[0].got);
        rst_n <= 1'b0;
      end
    join
    repeat (5) @(posedge clk);
    foreach (lines[key]) begin
      line_t line;
      line = lines[key];
      line.live = 0;
      lines[key] = line;
    end
    beam <= '0;
    gen_abort = 0;
    rst_n   <= 1'b1;
    reg_req <= '{valid: 1'b1, write: 1'b0, addr: RegDone, wdata: '0};
    do @(posedge clk); while (!reg_rsp.ready);
    if (reg_rsp.error || (reg_rsp.rdata != 0)) fail("first read after reset");
    reg_req <= '0;
    @(posedge clk);
    check_compound_reset("after a reset with lines in flight");
    model_profile(70, 80, 70, 80, 1, 40, 1, 30);
    restart_ring(4);
    format_mode = 2;
    count_min   = 1;
    count_max   = 300;
    run_phase("after reset", 4, 20, 0, 0, 0, 0, 0);

    // Compound drops of several beams in one cycle, alone and beside line traffic
    compound_drops();
    compound_count_kept();

    $display("[%0d] lines sent %0d, published and checked %0d, handed back %0d, halts %0d", cycle,
             lines_sent, lines_checked, handbacks_checked, halt_pulses);

    // Check that the traffic reached the cases it is meant to reach
    $display("[%0d] coverage: RF %0d, IQ %0d, bank 0 %0d, bank 1 %0d, %s", cycle, cover_rf,
             cover_iq, cover_bank[0], cover_bank[1],
             $sformatf("full last beat %0d, one sample %0d", cover_full_beat, cover_single));
    $display("[%0d] coverage: bursts cut at 4 KB %0d, most writes %0d, most reads %0d", cycle,
             cover_boundary_cut, max_w_out, max_r_out);
    if ((cover_rf == 0) || (cover_iq == 0) || (cover_bank[0] == 0) || (cover_bank[1] == 0) ||
        (cover_full_beat == 0) || (cover_single == 0) || (cover_boundary_cut == 0)) begin
      fail("a coverage point was not reached");
    end
    if ((max_w_out != 8) || (max_r_out != 8)) fail("the outstanding limit was not reached");

    check_verdict(lines_checked);
  end

endmodule
