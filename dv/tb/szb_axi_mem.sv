// AXI4 host memory model

module szb_axi_mem
  import szb_tb_pkg::*;
#(
    parameter type axi_req_t = szb_pkg::szb_axi_req_t,
    parameter type axi_rsp_t = szb_pkg::szb_axi_rsp_t,
    // Managers sharing the memory, each with its own reset
    parameter int unsigned NumPorts = 1
) (
    input  logic                    clk_i,
    input  logic     [NumPorts-1:0] rst_ni,
    input  axi_req_t [NumPorts-1:0] axi_req_i,
    output axi_rsp_t [NumPorts-1:0] axi_rsp_o
);

  localparam int unsigned BeatBytes = 16;

  typedef struct {
    logic [39:0] addr;
    int unsigned beats;
    int unsigned done;
    logic [3:0] id;
    logic [1:0] resp;
    bit descriptor;
    bit held;
  } burst_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0] strb;
    logic last;
  } beat_t;

  typedef struct {
    logic [3:0] id;
    logic [1:0] resp;
    longint unsigned due;
    bit descriptor;
    bit held;
  } bresp_t;

  typedef struct {
    burst_t burst;
    longint unsigned due;
  } read_t;

  // Sparse memory of 16-byte lines
  bit [127:0] mem[bit [35:0]];

  // Settings from plusargs
  int unsigned aw_ready_pct;
  int unsigned w_ready_pct;
  int unsigned ar_ready_pct;
  int unsigned b_valid_pct;
  int unsigned r_valid_pct;
  int unsigned b_latency_min;
  int unsigned b_latency_max;
  int unsigned r_latency_min;
  int unsigned r_latency_max;
  longint unsigned stall_start;
  longint unsigned stall_length;
  logic [39:0] error_low;
  logic [39:0] error_high;
  int unsigned error_descriptor;
  int unsigned error_descriptor_fetch;
  int unsigned error_data_write;
  int unsigned hold_descriptor;
  longint unsigned hold_cycles;

  // Table fetch answered with errors, set by the host
  logic [39:0] fetch_error_low;
  logic [39:0] fetch_error_high;

  // Ring region, set by the host
  logic [39:0] ring_low;
  logic [39:0] ring_high;

  // Held descriptor write-back
  bit hold_active;
  bit hold_landed;
  bit hold_retired;
  logic [39:0] hold_addr;
  longint unsigned hold_start;
  longint unsigned hold_landed_cycle;
  int unsigned hold_beats_early;

  // Buffers given before a DMA restart, set by the host once the restart has taken effect
  logic [39:0] stale_low;
  logic [39:0] stale_high;
  int unsigned stale_writes;

  // Line-end watch, set by the host
  bit watch_enable;
  bit [39:0] watch_addr[$];
  bit watch_hit;
  longint unsigned watch_cycle;

  // Traffic state
  longint unsigned cycle;
  int unsigned write_items[NumPorts];
  int unsigned read_items[NumPorts];
  int unsigned descriptor_writes;
  int unsigned descriptor_reads;
  int unsigned data_writes;
  int unsigned write_bursts;
  int unsigned read_bursts;
  int unsigned error_responses;
  int unsigned descriptor_open[NumPorts];

  // Memory access for the host
  function automatic logic [31:0] read32(logic [39:0] addr);
    logic [127:0] line;
    line = mem.exists(addr[39:4]) ? mem[addr[39:4]] : '0;
    return line[addr[3:2]*32+:32];
  endfunction

  function automatic void write32(logic [39:0] addr, logic [31:0] data);
    logic [127:0] line;
    line = mem.exists(addr[39:4]) ? mem[addr[39:4]] : '0;
    line[addr[3:2]*32+:32] = data;
    mem[addr[39:4]] = line;
  endfunction

  function automatic void fill(logic [39:0] addr, int unsigned bytes, logic [31:0] pattern);
    for (int unsigned i = 0; i < bytes; i += 4) write32(addr + i, pattern);
  endfunction

  // Load a hex file of 32-bit words, or of 64-bit entries as two words
  function automatic int unsigned load_hex(string path, logic [39:0] addr, int unsigned word_bits);
    int fd;
    int unsigned count;
    logic [63:0] value;
    count = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return 0;
    end
    while ($fscanf(fd, "%h", value) == 1) begin
      if (word_bits == 64) begin
        write32(addr + 8 * count, value[31:0]);
        write32(addr + 8 * count + 4, value[63:32]);
      end else begin
        write32(addr + 4 * count, value[31:0]);
      end
      count++;
    end
    $fclose(fd);
    return count;
  endfunction

  function automatic void set_ring(logic [39:0] base, int unsigned bytes);
    ring_low = base;
    ring_high = base + bytes;
  endfunction

  function automatic void start_stall(longint unsigned length);
    stall_start = cycle + 1;
    stall_length = length;
    tb_info($sformatf("host memory: write stall of %0d cycles", length));
  endfunction

  function automatic bit stalled();
    return cycle >= stall_start && cycle < stall_start + stall_length;
  endfunction

  function automatic bit holding();
    return hold_active && !hold_landed && cycle < hold_start + hold_cycles;
  endfunction

  // Flag every data write into the buffers of an earlier ring
  function automatic void set_stale(logic [39:0] low, logic [39:0] high);
    stale_low = low;
    stale_high = high;
    tb_info($sformatf("host memory: a data write from %h to %h now fails the run", low, high));
  endfunction

  // Descriptor fetches and write-backs not yet finished with every port
  function automatic int unsigned descriptor_outstanding();
    int unsigned total;
    total = 0;
    foreach (descriptor_open[port]) total += descriptor_open[port];
    return total;
  endfunction

  // Items outstanding with every port
  function automatic int unsigned write_outstanding();
    int unsigned total;
    total = 0;
    foreach (write_items[port]) total += write_items[port];
    return total;
  endfunction

  function automatic int unsigned read_outstanding();
    int unsigned total;
    total = 0;
    foreach (read_items[port]) total += read_items[port];
    return total;
  endfunction

  function automatic bit in_error_range(logic [39:0] addr, int unsigned beats);
    return addr < error_high && addr + beats * BeatBytes > error_low;
  endfunction

  // Answer every read of one table with SLVERR, until cleared with an empty range
  function automatic void set_fetch_error(logic [39:0] low, logic [39:0] high);
    fetch_error_low = low;
    fetch_error_high = high;
    tb_info($sformatf("host memory: error responses on reads from %h to %h", low, high));
  endfunction

  function automatic bit in_fetch_error_range(logic [39:0] addr, int unsigned beats);
    return addr < fetch_error_high && addr + beats * BeatBytes > fetch_error_low;
  endfunction

  initial begin
    aw_ready_pct = arg_int("aw_ready_pct", 100);
    w_ready_pct = arg_int("w_ready_pct", 100);
    ar_ready_pct = arg_int("ar_ready_pct", 100);
    b_valid_pct = arg_int("b_valid_pct", 100);
    r_valid_pct = arg_int("r_valid_pct", 100);
    b_latency_min = arg_int("b_latency_min", 1);
    b_latency_max = arg_int("b_latency_max", b_latency_min);
    r_latency_min = arg_int("r_latency_min", 1);
    r_latency_max = arg_int("r_latency_max", r_latency_min);
    stall_start = arg_hex("stall_start", '1);
    stall_length = arg_int("stall_length", 0);
    error_low = 40'(arg_hex("error_low", 0));
    error_high = 40'(arg_hex("error_high", 0));
    error_descriptor = arg_int("error_descriptor", 0);
    error_descriptor_fetch = arg_int("error_descriptor_fetch", 0);
    error_data_write = arg_int("error_data_write", 0);
    hold_descriptor = arg_int("hold_descriptor", 0);
    hold_cycles = arg_int("hold_cycles", 100);
    hold_active = 0;
    hold_landed = 0;
    hold_retired = 0;
    hold_beats_early = 0;
    stale_low = '0;
    stale_high = '0;
    stale_writes = 0;
    fetch_error_low = '0;
    fetch_error_high = '0;
    ring_low = '0;
    ring_high = '0;
    watch_enable = 0;
    watch_hit = 0;
    cycle = 0;
    descriptor_writes = 0;
    descriptor_reads = 0;
    data_writes = 0;
    write_bursts = 0;
    read_bursts = 0;
    error_responses = 0;
    write_items = '{default: 0};
    read_items = '{default: 0};
    descriptor_open = '{default: 0};
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  // One engine per port, each with its own queues and random draws
  for (genvar port = 0; port < NumPorts; port++) begin : gen_port
    szb_tb_rand rng;
    burst_t aw_queue[$];
    beat_t w_queue[$];
    bresp_t b_queue[$];
    read_t ar_queue[$];

    initial rng = new(arg_int("seed", 1), 7 + port);

    always @(posedge clk_i or negedge rst_ni[port]) begin
      if (!rst_ni[port]) begin
        // Drop everything outstanding with the block
        if (write_items[port] + read_items[port] != 0) begin
          tb_info($sformatf("host memory: reset of port %0d drops %0d write and %0d read items", port,
                            write_items[port], read_items[port]));
        end
        aw_queue.delete();
        w_queue.delete();
        b_queue.delete();
        ar_queue.delete();
        write_items[port] = 0;
        read_items[port] = 0;
        descriptor_open[port] = 0;
        axi_rsp_o[port] <= '0;
      end else begin
        axi_rsp_t rsp;
        rsp = axi_rsp_o[port];

        // Accept write addresses
        if (axi_req_i[port].aw_valid && axi_rsp_o[port].aw_ready) begin
          burst_t burst;
          burst.addr = axi_req_i[port].aw.addr;
          burst.beats = int'(axi_req_i[port].aw.len) + 1;
          burst.done = 0;
          burst.id = axi_req_i[port].aw.id;
          burst.resp = RespOkay;
          burst.descriptor = burst.addr >= ring_low && burst.addr < ring_high;
          burst.held = 0;
          if (in_error_range(burst.addr, burst.beats)) burst.resp = RespSlverr;
          if (burst.descriptor) begin
            descriptor_writes++;
            if (descriptor_writes == error_descriptor) begin
              burst.resp = RespSlverr;
              tb_info($sformatf("host memory: error response on descriptor write %0d",
                                descriptor_writes));
            end

            // Hold the W beats of the chosen write-back, counting those already taken
            if (descriptor_writes == hold_descriptor && !hold_active) begin
              burst.held = 1;
              hold_active = 1;
              hold_addr = burst.addr;
              hold_start = cycle;
              tb_info($sformatf("host memory: descriptor write %0d to %h accepted, WREADY held for %0d cycles",
                                descriptor_writes, burst.addr, hold_cycles));
            end
          end else begin
            data_writes++;
            if (data_writes == error_data_write) begin
              burst.resp = RespSlverr;
              tb_info($sformatf("host memory: error response on data write burst %0d", data_writes));
            end
            if (burst.addr < stale_high && burst.addr + burst.beats * BeatBytes > stale_low) begin
              stale_writes++;
              tb_error($sformatf("host memory: data write to %h, a buffer given before the DMA restart",
                                 burst.addr));
            end
          end
          aw_queue.push_back(burst);
          write_bursts++;
        end

        // Accept write data
        if (axi_req_i[port].w_valid && axi_rsp_o[port].w_ready) begin
          beat_t beat;
          beat.data = axi_req_i[port].w.data;
          beat.strb = axi_req_i[port].w.strb;
          beat.last = axi_req_i[port].w.last;
          w_queue.push_back(beat);
        end

        // Pair data with addresses and write memory
        while (aw_queue.size() != 0 && w_queue.size() != 0) begin
          beat_t beat;
          logic [39:0] addr;
          logic [127:0] line;
          beat = w_queue.pop_front();
          addr = aw_queue[0].addr + BeatBytes * aw_queue[0].done;
          if (aw_queue[0].resp == RespOkay) begin
            line = mem.exists(addr[39:4]) ? mem[addr[39:4]] : '0;
            for (int b = 0; b < 16; b++) if (beat.strb[b]) line[8*b+:8] = beat.data[8*b+:8];
            mem[addr[39:4]] = line;
            if (watch_enable && !watch_hit) begin
              foreach (watch_addr[i]) begin
                if (watch_addr[i] == addr) begin
                  watch_hit = 1;
                  watch_cycle = cycle;
                end
              end
            end
          end
          if (aw_queue[0].held && cycle == hold_start) hold_beats_early++;
          aw_queue[0].done++;
          if (aw_queue[0].done == aw_queue[0].beats) begin
            bresp_t response;
            if (aw_queue[0].held) begin
              hold_landed = 1;
              hold_landed_cycle = cycle;
              tb_info($sformatf("host memory: held descriptor write to %h written, %0d cycles after its AW, %0d beats taken with the AW",
                                aw_queue[0].addr, cycle - hold_start, hold_beats_early));
            end
            response.id = aw_queue[0].id;
            response.resp = aw_queue[0].resp;
            response.descriptor = aw_queue[0].descriptor;
            response.held = aw_queue[0].held;
            response.due = cycle + rng.range(b_latency_min, b_latency_max);
            if (response.resp != RespOkay) error_responses++;
            b_queue.push_back(response);
            void'(aw_queue.pop_front());
          end
        end

        // Retire write responses
        if (axi_rsp_o[port].b_valid && axi_req_i[port].b_ready) begin
          if (b_queue[0].held) hold_retired = 1;
          void'(b_queue.pop_front());
          rsp.b_valid = 1'b0;
        end
        if (!rsp.b_valid && b_queue.size() != 0 && b_queue[0].due <= cycle &&
            rng.chance(b_valid_pct)) begin
          rsp.b_valid = 1'b1;
          rsp.b.id = b_queue[0].id;
          rsp.b.resp = b_queue[0].resp;
        end

        // Accept read addresses
        if (axi_req_i[port].ar_valid && axi_rsp_o[port].ar_ready) begin
          read_t read;
          read.burst.addr = axi_req_i[port].ar.addr;
          read.burst.beats = int'(axi_req_i[port].ar.len) + 1;
          read.burst.done = 0;
          read.burst.id = axi_req_i[port].ar.id;
          read.burst.resp = in_error_range(read.burst.addr, read.burst.beats) ||
                            in_fetch_error_range(read.burst.addr, read.burst.beats) ? RespSlverr : RespOkay;
          read.burst.descriptor = read.burst.addr >= ring_low && read.burst.addr < ring_high;
          if (read.burst.descriptor) begin
            descriptor_reads++;
            if (descriptor_reads == error_descriptor_fetch) begin
              read.burst.resp = RespSlverr;
              tb_info($sformatf("host memory: error response on descriptor fetch %0d", descriptor_reads));
            end
          end
          if (read.burst.resp != RespOkay) error_responses++;
          read.due = cycle + rng.range(r_latency_min, r_latency_max);
          ar_queue.push_back(read);
          read_bursts++;
        end

        // Return read data in order
        if (axi_rsp_o[port].r_valid && axi_req_i[port].r_ready) begin
          rsp.r_valid = 1'b0;
          ar_queue[0].burst.done++;
          if (ar_queue[0].burst.done == ar_queue[0].burst.beats) void'(ar_queue.pop_front());
        end
        if (!rsp.r_valid && ar_queue.size() != 0 && ar_queue[0].due <= cycle &&
            rng.chance(r_valid_pct)) begin
          logic [39:0] addr;
          addr = ar_queue[0].burst.addr + BeatBytes * ar_queue[0].burst.done;
          rsp.r_valid = 1'b1;
          rsp.r.id = ar_queue[0].burst.id;
          rsp.r.resp = ar_queue[0].burst.resp;
          rsp.r.data = (ar_queue[0].burst.resp == RespOkay && mem.exists(addr[39:4])) ?
              mem[addr[39:4]] : '0;
          rsp.r.last = (ar_queue[0].burst.done + 1 == ar_queue[0].burst.beats);
        end

        // Draw the ready signals of the next cycle
        rsp.aw_ready = !stalled() && rng.chance(aw_ready_pct);
        rsp.w_ready = !stalled() && !holding() && rng.chance(w_ready_pct);
        rsp.ar_ready = rng.chance(ar_ready_pct);
        axi_rsp_o[port] <= rsp;
        write_items[port] = aw_queue.size() + w_queue.size() + b_queue.size();
        read_items[port] = ar_queue.size();
        descriptor_open[port] = 0;
        foreach (aw_queue[i]) descriptor_open[port] += aw_queue[i].descriptor;
        foreach (b_queue[i]) descriptor_open[port] += b_queue[i].descriptor;
        foreach (ar_queue[i]) descriptor_open[port] += ar_queue[i].burst.descriptor;
      end
    end
  end

endmodule
