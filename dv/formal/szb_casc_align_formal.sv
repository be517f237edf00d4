// Cascade alignment proof harness, root link unit and summation

module szb_casc_align_formal
  import szb_pkg::*;
#(
    localparam int unsigned NumBeams  = 2,
    localparam int unsigned NumSlices = 2
) (
    input logic                                                        clk_i,
    input logic                                                        rst_ni,
    input szb_time_t                                                   time_i,
    input szb_firing_t                                                 firing_i,
    input szb_load_t                                                   load_i,
    input logic                                                        load_done_i,
    input logic                                                        part_valid_i,
    input szb_line_t                                                   part_line_i,
    input logic signed [NumSlices-1:0][NumBeams-1:0][PartialWidth-1:0] part_sum_i,
    input logic        [ NumBeams-1:0]                                 part_delay_range_i,
    input logic                                                        part_rx_error_i,
    input logic        [          1:0]                                 tx_flags_i,
    input logic                                                        synced_i,
    input logic                                                        running_i,
    input szb_casc_req_t                                               casc_in_req_i,
    input szb_casc_rsp_t                                               casc_out_rsp_i,
    input szb_casc_leaf_status_t                                       leaf_status_i,
    input szb_casc_root_status_t                                       root_status_i,
    input szb_casc_announce_t                                          announce_i,
    input szb_casc_sum_t                                               leaf_sum_i
);

`include "szb_formal_sum_env.svh"

  localparam int unsigned FifoDepth = CascFifoFrames;
  localparam int unsigned FifoIndexWidth = $clog2(FifoDepth);
  localparam int unsigned PosWidth = 3;
  localparam int unsigned LastPos = 1 + NumBeams;
  localparam int unsigned AddDelay = CascMatchLatency;
  localparam int unsigned MarkWidth = 23;

  szb_casc_sum_t key;
  szb_casc_leaf_t leaf;
  szb_casc_rsp_t casc_in_rsp;
  szb_casc_req_t casc_out_req;
  szb_beam_t [NumBeams-1:0] sum_beam;
  logic sum_sat;

  // Root summation and link unit, connected as in szb_top
  szb_sum #(
      .Cfg(Cfg)
  ) u_sum (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .time_i            (time_i),
      .firing_i          (firing_i),
      .load_i            (load_i),
      .load_done_i       (load_done_i),
      .part_valid_i      (part_valid_i),
      .part_line_i       (part_line_i),
      .part_sum_i        (part_sum_i),
      .part_delay_range_i(part_delay_range_i),
      .part_rx_error_i   (part_rx_error_i),
      .tx_flags_i        (tx_flags_i),
      .role_i            (RoleRoot),
      .casc_flag_i       (1'b0),
      .casc_sum_o        (),
      .casc_key_o        (key),
      .casc_leaf_i       (leaf),
      .beam_o            (sum_beam),
      .sat_o             (sum_sat)
  );

  szb_casc #(
      .Cfg(Cfg)
  ) u_casc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .role_i        (RoleRoot),
      .time_i        (time_i),
      .synced_i      (synced_i),
      .running_i     (running_i),
      .restart_i     (1'b0),
      .casc_in_req_i (casc_in_req_i),
      .casc_in_rsp_o (casc_in_rsp),
      .casc_out_req_o(casc_out_req),
      .casc_out_rsp_i(casc_out_rsp_i),
      .leaf_status_i (leaf_status_i),
      .root_status_i (root_status_i),
      .announce_i    (announce_i),
      .leaf_sum_i    (leaf_sum_i),
      .key_i         (key),
      .leaf_o        (leaf),
      .announce_o    (),
      .peer_leaf_o   (),
      .peer_root_o   (),
      .link_up_o     (),
      .cause_o       (),
      .miss_o        (),
      .drop_o        ()
  );

  // Announce a firing only with no sample in the summation (Internal interfaces)
  always_comb begin
    if (rst_ni && firing_i.valid) assume (gap_q == '0 && u_sum.stage_q == '0);
  end

  // Mark every leaf sum with the sample that it belongs to
  // The sums are data that no decision of the link unit or the summation reads, so the
  // link may carry in bits 22:0 of each beam word the beam, firing bits, bank and depth
  // of the frame's sample word. The frame format below is that of a leaf frame (Link
  // frames): a status word, a sample word, one word per beam and tlast on the last. A
  // frame that breaks it is discarded up to its tlast.
  function automatic logic [MarkWidth-1:0] mark(int unsigned beam, logic [3:0] firing,
                                                logic bank, logic [DepthWidth-1:0] depth);
    return {2'(beam), firing, bank, depth};
  endfunction

  logic beat;
  logic [3:0] word_type;
  logic word_ok;
  logic [PosWidth-1:0] pos_q;
  logic skip_q;
  logic [CascWordWidth-1:0] sample_q;

  assign beat = casc_in_req_i.tvalid && casc_in_rsp.tready;
  assign word_type = casc_in_req_i.tdata[31:28];

  always_comb begin
    word_ok = (casc_in_req_i.tlast == (pos_q == PosWidth'(LastPos)));
    if (pos_q == '0) word_ok = word_ok && word_type == CascTypeLeafStatus;
    if (pos_q == PosWidth'(1)) word_ok = word_ok && word_type == CascTypeLeafSample;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q <= '0;
      skip_q <= 1'b0;
      sample_q <= '0;
    end else if (beat) begin
      if (skip_q) begin
        skip_q <= !casc_in_req_i.tlast;
      end else if (!word_ok) begin
        pos_q  <= '0;
        skip_q <= !casc_in_req_i.tlast;
      end else if (casc_in_req_i.tlast) begin
        pos_q <= '0;
      end else begin
        pos_q <= pos_q + 1'b1;
      end
      if (!skip_q && pos_q == PosWidth'(1)) sample_q <= casc_in_req_i.tdata;
    end
  end

  always_comb begin
    if (rst_ni && beat && !skip_q && pos_q >= PosWidth'(2)) begin
      assume (casc_in_req_i.tdata[MarkWidth-1:0] == mark(
          int'(pos_q) - 2, sample_q[27:24], sample_q[23], sample_q[15:0]));
    end
  end

  // Follow the root's own sample from its partial, and its key to the answer
  logic [31:0] firing_q;
  logic bank_q;
  logic [2:0] beam_count_q;
  logic [DepthWidth-1:0] depth_q;
  logic [AddDelay-1:0] add_pipe_q;
  logic add;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      firing_q <= '0;
      bank_q <= 1'b0;
      beam_count_q <= '0;
      depth_q <= '0;
      add_pipe_q <= '0;
    end else begin
      if (firing_i.valid) begin
        firing_q <= firing_i.firing;
        bank_q <= firing_i.bank;
        beam_count_q <= firing_i.beam_count;
      end
      if (part_valid_i) depth_q <= part_line_i.depth;
      add_pipe_q <= {add_pipe_q[AddDelay-2:0], key.valid};
    end
  end

  assign add = add_pipe_q[AddDelay-1];

  // Property 2 on the root: the summation keys its own sample, a leaf sum comes only as
  // the answer to that key, and only for a beam of the root's sample whose firing bits,
  // bank and depth index are those of the leaf's sample, in the leaf's beam word of that
  // beam
  logic [NumBeams-1:0] own_beams;

  always_comb begin
    for (int b = 0; b < NumBeams; b++) own_beams[b] = 3'(b) < beam_count_q;
  end

  a_key_own :
  assert property (@(posedge clk_i) !rst_ni || !key.valid || (key.firing == firing_q &&
      key.bank == bank_q && key.depth == depth_q && key.beam_valid[NumBeams-1:0] == own_beams));

  for (genvar b = 0; b < NumBeams; b++) begin : g_beam
    a_add_only :
    assert property (@(posedge clk_i) !rst_ni || !leaf.match[b] || add);

    a_same_sample :
    assert property (@(posedge clk_i) !rst_ni || !leaf.match[b] || (
        leaf.sum[b][MarkWidth-1:0] == mark(b, firing_q[3:0], bank_q, depth_q) &&
        3'(b) < beam_count_q));
  end

  // Auxiliary invariants for the induction
  // The receiver parses the link as the frame format gives it. The words of a frame so
  // far, the frame handed to the FIFO and every held entry carry the marks of their sample
  // word. A hit found in the compare cycle names an entry of the key of that cycle, and
  // the summation holds the firing of the last announcement.
  szb_casc_sum_t key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) key_q <= '0;
    else key_q <= key;
  end

  logic parse_ok;
  logic words_ok;
  logic fifo_ok;
  logic hits_ok;
  logic firing_ok;

  always_comb begin
    parse_ok = u_casc.u_recv.index_q == PosWidth'(pos_q) && u_casc.u_recv.skip_q == skip_q &&
        (!skip_q || pos_q == '0) && pos_q <= PosWidth'(LastPos) &&
        (pos_q < PosWidth'(2) || skip_q || u_casc.u_recv.words_q[0] == sample_q);

    words_ok = 1'b1;
    for (int word = 1; word <= NumBeams; word++) begin
      if (!skip_q && pos_q > PosWidth'(word + 1) &&
          u_casc.u_recv.words_q[word][MarkWidth-1:0] != mark(
          word - 1, sample_q[27:24], sample_q[23], sample_q[15:0])) begin
        words_ok = 1'b0;
      end
    end
    for (int beam = 0; beam < NumBeams; beam++) begin
      if (u_casc.u_recv.entry_valid_q &&
          u_casc.u_recv.entry_beams_o[beam][MarkWidth-1:0] != mark(
          beam,
          u_casc.u_recv.entry_sample_o[27:24],
          u_casc.u_recv.entry_sample_o[23],
          u_casc.u_recv.entry_sample_o[15:0]
      )) begin
        words_ok = 1'b0;
      end
    end

    fifo_ok = u_casc.u_align.count_q <= (FifoIndexWidth + 1)'(FifoDepth) &&
        u_casc.u_align.tail_q == u_casc.u_align.head_q + FifoIndexWidth'(u_casc.u_align.count_q);
    hits_ok = 1'b1;
    for (int i = 0; i < FifoDepth; i++) begin
      logic [FifoIndexWidth-1:0] age;
      age = FifoIndexWidth'(i) - u_casc.u_align.head_q;
      if ((FifoIndexWidth + 1)'(age) < u_casc.u_align.count_q) begin
        for (int beam = 0; beam < NumBeams; beam++) begin
          if (u_casc.u_align.entry_q[i].sum[beam][MarkWidth-1:0] != mark(
              beam,
              u_casc.u_align.entry_q[i].firing,
              u_casc.u_align.entry_q[i].bank,
              u_casc.u_align.entry_q[i].depth
          )) begin
            fifo_ok = 1'b0;
          end
        end
      end
      if (u_casc.u_align.look_q && u_casc.u_align.hit_q[i] &&
          (u_casc.u_align.entry_q[i].firing != key_q.firing[3:0] ||
           u_casc.u_align.entry_q[i].bank != key_q.bank ||
           u_casc.u_align.entry_q[i].depth != key_q.depth)) begin
        hits_ok = 1'b0;
      end
    end
    if (u_casc.u_align.look_q && !key_q.valid) hits_ok = 1'b0;

    firing_ok = u_sum.firing_number_q == firing_q && u_sum.bank_q == bank_q &&
        u_sum.beam_count_q == beam_count_q && u_sum.depth_q == depth_q;
  end

  a_parse :
  assert property (@(posedge clk_i) !rst_ni || parse_ok);

  a_words :
  assert property (@(posedge clk_i) !rst_ni || words_ok);

  a_fifo :
  assert property (@(posedge clk_i) !rst_ni || fifo_ok);

  a_hits :
  assert property (@(posedge clk_i) !rst_ni || hits_ok);

  a_firing :
  assert property (@(posedge clk_i) !rst_ni || firing_ok);

  // Reach a matched leaf sum added to the root's sample, on each beam, and a miss
  for (genvar b = 0; b < NumBeams; b++) begin : g_cover
    c_match :
    cover property (@(posedge clk_i) rst_ni && leaf.match[b]);
  end

  c_match_behind_stale :
  cover property (@(posedge clk_i) rst_ni && leaf.match[0] && $past(
      u_casc.u_align.look_q && u_casc.u_align.skip != '0
  ));

  c_miss :
  cover property (@(posedge clk_i) rst_ni && add && u_casc.miss_o[0]);

endmodule
