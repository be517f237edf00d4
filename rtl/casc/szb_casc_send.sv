// Cascade link frame sender

module szb_casc_send #(
    parameter int unsigned NumBeams = 4,
    parameter type casc_req_t = szb_pkg::szb_casc_req_t,
    parameter type casc_rsp_t = szb_pkg::szb_casc_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input szb_pkg::szb_role_e role_i,
    input logic               flush_i,
    // Only the slot and the low frame bits are sent
    /* verilator lint_off UNUSEDSIGNAL */
    input szb_pkg::szb_time_t time_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input szb_pkg::szb_casc_leaf_status_t leaf_status_i,
    input szb_pkg::szb_casc_root_status_t root_status_i,
    input szb_pkg::szb_casc_announce_t    announce_i,
    // The firing number is sent in its low bits only
    /* verilator lint_off UNUSEDSIGNAL */
    input szb_pkg::szb_casc_sum_t         leaf_sum_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output casc_req_t casc_out_req_o,
    input  casc_rsp_t casc_out_rsp_i,
    output logic      drop_o
);

  import szb_pkg::*;

  localparam int unsigned MaxFrameWords = 1 + AnnounceWords;
  localparam int unsigned LeafFrameWords = 2 + NumBeams;
  localparam int unsigned BufferIndexWidth = $clog2(CascOutWords);
  localparam int unsigned CountWidth = BufferIndexWidth + 1;
  localparam int unsigned WordIndexWidth = $clog2(MaxFrameWords + 1);

  typedef struct packed {
    logic                     last;
    logic [CascWordWidth-1:0] data;
  } word_t;

  // Samples and announcements waiting for the next frame
  szb_casc_sum_t sum_q;
  szb_casc_announce_t announce_q;

  // Output buffer
  word_t buffer_q[CascOutWords];
  logic [BufferIndexWidth-1:0] read_q;
  logic [BufferIndexWidth-1:0] write_q;
  logic [CountWidth-1:0] count_q;
  logic drop_q;

  // Frame words
  logic compose;
  word_t [MaxFrameWords-1:0] words;
  logic [WordIndexWidth-1:0] frame_words;
  logic fits;
  logic pop;

  assign compose = (role_i != RoleSingle) && (time_i.slot == '0) && !flush_i;

  // Keep the newest sample and announcement until slot 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
      announce_q <= '0;
    end else if (flush_i) begin
      sum_q <= '0;
      announce_q <= '0;
    end else begin
      if (leaf_sum_i.valid) sum_q <= leaf_sum_i;
      else if (compose) sum_q.valid <= 1'b0;
      if (announce_i.valid) announce_q <= announce_i;
      else if (compose) announce_q.valid <= 1'b0;
    end
  end

  // Compose the words of the frame
  always_comb begin
    words = '0;
    if (role_i == RoleLeaf) begin
      words[0].data = {
        CascTypeLeafStatus,
        leaf_status_i.synced,
        leaf_status_i.fault,
        leaf_status_i.holdoff,
        leaf_status_i.casc_error,
        leaf_status_i.start_ready,
        leaf_status_i.pending_valid,
        leaf_status_i.active_valid,
        time_i.frame[CascFrameBits-1:0],
        leaf_status_i.pending_tag,
        leaf_status_i.active_tag
      };
      words[1].data[31:28] = CascTypeLeafSample;
      if (sum_q.valid) begin
        words[1].data[27:24] = sum_q.firing[3:0];
        words[1].data[23] = sum_q.bank;
        words[1].data[22] = sum_q.first;
        words[1].data[21] = sum_q.last;
        words[1].data[19:16] = sum_q.beam_valid;
        words[1].data[15:0] = sum_q.depth;
      end
      for (int b = 0; b < NumBeams; b++) begin
        if (sum_q.valid && sum_q.beam_valid[b]) begin
          words[2+b].data[CascSumWidth-1:0] = sum_q.sum[b];
          if (sum_q.last) words[2+b].data[31:24] = sum_q.flags[b];
        end
      end
      words[LeafFrameWords-1].last = 1'b1;
      frame_words = WordIndexWidth'(LeafFrameWords);
    end else begin
      words[0].data = {
        CascTypeRootStatus,
        root_status_i.synced,
        root_status_i.running,
        5'd0,
        time_i.frame[CascFrameBits-1:0],
        16'd0
      };
      words[1].data = {
        CascTypeAnnounce,
        3'd0,
        announce_q.bank,
        announce_q.tag,
        4'd0,
        announce_q.index
      };
      words[2].data = announce_q.firing;
      words[3].data = announce_q.start_frame;
      words[4].data = announce_q.entry[31:0];
      words[5].data = announce_q.entry[63:32];
      if (announce_q.valid) begin
        words[MaxFrameWords-1].last = 1'b1;
        frame_words = WordIndexWidth'(MaxFrameWords);
      end else begin
        words[0].last = 1'b1;
        frame_words = WordIndexWidth'(1);
      end
    end
  end

  assign fits = (CountWidth'(frame_words) <= CountWidth'(CascOutWords) - count_q);
  assign pop = casc_out_rsp_i.tready && (count_q != '0);

  // Write a whole frame, or drop it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_q <= '{default: '0};
      read_q <= '0;
      write_q <= '0;
      count_q <= '0;
      drop_q <= 1'b0;
    end else if (flush_i) begin
      read_q <= '0;
      write_q <= '0;
      count_q <= '0;
      drop_q <= 1'b0;
    end else begin
      drop_q <= compose && !fits;
      if (compose && fits) begin
        for (int i = 0; i < CascOutWords; i++) begin
          logic [BufferIndexWidth-1:0] offset;
          offset = BufferIndexWidth'(i) - write_q;
          if (CountWidth'(offset) < CountWidth'(frame_words)) begin
            buffer_q[i] <= words[offset];
          end
        end
        write_q <= write_q + BufferIndexWidth'(frame_words);
      end
      if (pop) read_q <= read_q + 1'b1;
      count_q <= count_q + ((compose && fits) ? CountWidth'(frame_words) : '0)
          - CountWidth'(pop);
    end
  end

  always_comb begin
    casc_out_req_o = '0;
    casc_out_req_o.tvalid = (count_q != '0);
    casc_out_req_o.tdata = buffer_q[read_q].data;
    casc_out_req_o.tlast = buffer_q[read_q].last;
  end

  assign drop_o = drop_q;

`ifndef SYNTHESIS
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */

  // The buffer never holds more than its size
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(CascOutWords));

  // Words and tlast stay put until the link takes them
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      casc_out_req_o.tvalid && !casc_out_rsp_i.tready |=>
          casc_out_req_o.tvalid && $stable(casc_out_req_o.tdata) && $stable(casc_out_req_o.tlast));

  // Nothing leaves the sender of a single chip once the buffer is flushed
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      role_i == RoleSingle && $past(role_i == RoleSingle) |-> !casc_out_req_o.tvalid);

  // Every frame opens with a status word, and an announcement follows it
  logic in_frame_q;
  logic [WordIndexWidth-1:0] sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      sent_q <= '0;
    end else if (flush_i) begin
      in_frame_q <= 1'b0;
      sent_q <= '0;
    end else if (casc_out_req_o.tvalid && casc_out_rsp_i.tready) begin
      in_frame_q <= !casc_out_req_o.tlast;
      sent_q <= casc_out_req_o.tlast ? '0 : sent_q + 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      casc_out_req_o.tvalid && !in_frame_q |->
          casc_out_req_o.tdata[31:28] == ((role_i == RoleLeaf) ?
              CascTypeLeafStatus : CascTypeRootStatus));
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      casc_out_req_o.tvalid && in_frame_q && sent_q == 1 |->
          casc_out_req_o.tdata[31:28] == ((role_i == RoleLeaf) ?
              CascTypeLeafSample : CascTypeAnnounce));
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      casc_out_req_o.tvalid && casc_out_req_o.tlast |->
          sent_q == WordIndexWidth'((role_i == RoleLeaf) ? LeafFrameWords - 1 :
              (in_frame_q ? MaxFrameWords - 1 : 0)));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
