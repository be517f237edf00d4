// Root link FIFO and sample aligner

module szb_casc_align #(
    parameter int unsigned NumBeams = 4,
    localparam int unsigned BeamWords = szb_pkg::MaxBeams
) (
    input logic clk_i,
    input logic rst_ni,

    input logic flush_i,

    // Leaf frames with at least one valid beam
    input logic                                             entry_valid_i,
    // The type, first and last bits of the sample word are not kept
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [szb_pkg::CascWordWidth-1:0]                entry_sample_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [BeamWords-1:0][szb_pkg::CascWordWidth-1:0] entry_beams_i,

    // The sums of the key are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  szb_pkg::szb_casc_sum_t  key_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output szb_pkg::szb_casc_leaf_t leaf_o,
    output logic [BeamWords-1:0]    miss_o
);

  import szb_pkg::*;

  localparam int unsigned Depth = CascFifoFrames;
  localparam int unsigned IndexWidth = $clog2(Depth);
  localparam int unsigned CountWidth = IndexWidth + 1;
  localparam int unsigned FiringBits = 4;
  localparam int unsigned StaleFirings = 7;

  typedef struct packed {
    logic [FiringBits-1:0]                        firing;
    logic                                         bank;
    logic [NumBeams-1:0]                          valid;
    logic [DepthWidth-1:0]                        depth;
    logic [NumBeams-1:0][CascSumWidth-1:0]        sum;
    logic [NumBeams-1:0][7:0]                     flags;
  } entry_t;

  entry_t entry_q[Depth];
  logic [IndexWidth-1:0] head_q;
  logic [IndexWidth-1:0] tail_q;
  logic [CountWidth-1:0] count_q;

  // Key compare, then pick and pop
  logic look_q;
  logic [NumBeams-1:0] key_valid_q;
  logic [Depth-1:0] stale_q;
  logic [Depth-1:0] hit_q;
  logic [Depth-1:0] stale;
  logic [Depth-1:0] hit;

  logic [CountWidth-1:0] skip;
  logic [IndexWidth-1:0] pick;
  logic picked;
  logic [CountWidth-1:0] pops;
  logic write;

  szb_casc_leaf_t leaf_q;
  logic [BeamWords-1:0] miss_q;

  // Unpack an arriving frame
  entry_t entry_new;

  always_comb begin
    entry_new.firing = entry_sample_i[27:24];
    entry_new.bank = entry_sample_i[23];
    entry_new.valid = entry_sample_i[16+:NumBeams];
    entry_new.depth = entry_sample_i[15:0];
    for (int b = 0; b < NumBeams; b++) begin
      entry_new.sum[b] = entry_beams_i[b][CascSumWidth-1:0];
      entry_new.flags[b] = entry_beams_i[b][31:24];
    end
  end

  // Compare every held entry with the key at once. The firing bits wrap, so an entry 1 to 7
  // firings behind the key is stale, and one of a later firing waits for its own keys.
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      logic [IndexWidth-1:0] age;
      logic held;
      logic [FiringBits-1:0] behind;
      logic same_firing;
      age = IndexWidth'(i) - head_q;
      held = (CountWidth'(age) < count_q);
      behind = key_i.firing[FiringBits-1:0] - entry_q[i].firing;
      same_firing = (behind == '0) && (entry_q[i].bank == key_i.bank);
      if (behind == '0) begin
        stale[i] = held && (!same_firing || entry_q[i].depth < key_i.depth);
      end else begin
        stale[i] = held && (behind <= FiringBits'(StaleFirings));
      end
      hit[i] = held && same_firing && entry_q[i].depth == key_i.depth;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_q <= 1'b0;
      key_valid_q <= '0;
      stale_q <= '0;
      hit_q <= '0;
    end else begin
      look_q <= key_i.valid && !flush_i;
      if (key_i.valid) begin
        key_valid_q <= key_i.beam_valid[NumBeams-1:0];
        stale_q <= stale;
        hit_q <= hit;
      end
    end
  end

  // Skip the stale run from the head, then take a hit behind it
  always_comb begin
    skip = CountWidth'(Depth);
    for (int j = Depth - 1; j >= 0; j--) begin
      if (!stale_q[IndexWidth'(j)+head_q]) skip = CountWidth'(j);
    end
    pick = head_q + IndexWidth'(skip);
    picked = look_q && (skip != CountWidth'(Depth)) && hit_q[pick];
    pops = look_q ? skip + CountWidth'(picked) : '0;
  end

  assign write = entry_valid_i && (count_q != CountWidth'(Depth));

  // Keep the FIFO
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '{default: '0};
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
    end else begin
      if (write) begin
        entry_q[tail_q] <= entry_new;
        tail_q <= tail_q + 1'b1;
      end
      head_q <= head_q + IndexWidth'(pops);
      count_q <= count_q + CountWidth'(write) - pops;
    end
  end

  // Return the picked sums
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaf_q <= '0;
      miss_q <= '0;
    end else begin
      leaf_q <= '0;
      miss_q <= '0;
      if (look_q) begin
        for (int b = 0; b < NumBeams; b++) begin
          logic match;
          match = picked && key_valid_q[b] && entry_q[pick].valid[b];
          leaf_q.match[b] <= match;
          leaf_q.sum[b] <= match ? entry_q[pick].sum[b] : '0;
          leaf_q.flags[b] <= match ? entry_q[pick].flags[b] : '0;
          miss_q[b] <= key_valid_q[b] && !match;
        end
      end
    end
  end

  assign leaf_o = leaf_q;
  assign miss_o = miss_q;

`ifndef SYNTHESIS
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */

  // The FIFO never pops more than it holds, and a full FIFO turns a frame away
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(Depth));
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) pops <= count_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_valid_i && count_q == CountWidth'(Depth) |-> !write);

  // Keys come at most once per frame
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_i.valid |-> !look_q);

  // A match has the firing bits, bank and depth of the key and a valid beam
  szb_casc_sum_t key_q;
  /* verilator lint_off UNUSEDSIGNAL */
  szb_casc_sum_t key_qq;
  entry_t picked_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_q <= '0;
      key_qq <= '0;
      picked_q <= '0;
    end else begin
      key_q <= key_i;
      key_qq <= key_q;
      picked_q <= entry_q[pick];
    end
  end

  for (genvar b = 0; b < NumBeams; b++) begin : g_match_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        leaf_o.match[b] |->
            picked_q.firing == key_qq.firing[3:0] && picked_q.bank == key_qq.bank
                && picked_q.depth == key_qq.depth && picked_q.valid[b] && key_qq.beam_valid[b]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(leaf_o.match[b] && miss_o[b]));
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
