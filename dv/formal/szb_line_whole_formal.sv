// Line accounting proof harness

module szb_line_whole_formal
  import szb_dma_pkg::*;
#(
    parameter int unsigned SampleGap = 1,
    parameter int unsigned NumBeams = 1,
    parameter int unsigned OutBufBeats = 2,
    parameter int unsigned RingProd = 2
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input szb_pkg::szb_beam_t    [NumBeams-1:0] beam_i,
    input szb_pkg::szb_axi_rsp_t                axi_rsp_i,
    input logic                  [NumBeams-1:0] cmp_drop_i,
    input logic                                 pick_i
);

  localparam szb_pkg::szb_cfg_t Cfg = '{
      NumChannels: 16,
      NumLanes: 2,
      NumBeams: NumBeams,
      RingDepth: 1024,
      NumTxProfiles: 16,
      NumRxProfiles: 16,
      ImageWords: 4096,
      ListDepth: 4096,
      AxiAddrWidth: 40,
      AxiDataWidth: 128,
      AxiIdWidth: 4,
      OutBufBeats: OutBufBeats,
      ApbAddrWidth: 18,
      AccDepth: 16
  };
  localparam int unsigned BeamWidth = (NumBeams > 1) ? $clog2(NumBeams) : 1;
  localparam int unsigned CountWidth = 8;

  szb_pkg::szb_axi_req_t axi_req;
  szb_pkg::szb_reg_req_t reg_req;
  szb_pkg::szb_reg_rsp_t reg_rsp;
  logic idle;
  logic halted;
  logic line_done;
  logic line_drop;
  logic halt;
  logic fetch_ack;
  logic fetch_beat_valid;
  logic [127:0] fetch_beat_data;
  logic fetch_done;
  logic fetch_error;

  szb_dma #(
      .Cfg(Cfg)
  ) u_dma (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .beam_i            (beam_i),
      .cmp_drop_i        (cmp_drop_i),
      .axi_req_o         (axi_req),
      .axi_rsp_i         (axi_rsp_i),
      .reg_req_i         (reg_req),
      .reg_rsp_o         (reg_rsp),
      .fetch_req_i       ('0),
      .fetch_ack_o       (fetch_ack),
      .fetch_beat_valid_o(fetch_beat_valid),
      .fetch_beat_data_o (fetch_beat_data),
      .fetch_beat_ready_i(1'b1),
      .fetch_done_o      (fetch_done),
      .fetch_error_o     (fetch_error),
      .idle_o            (idle),
      .halted_o          (halted),
      .line_done_o       (line_done),
      .line_drop_o       (line_drop),
      .halt_o            (halt)
  );

  // Start in reset, for the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // Frame each beam's lines
  // A line of a beam starts after the previous one ended (DMA design notes, Limitations).
  // The default SampleGap of one leaves the rate free, which includes the one sample in
  // ten cycles that the specification allows.
  logic [NumBeams-1:0] open_q;

  szb_formal_line_frame #(
      .NumBeams (NumBeams),
      .SampleGap(SampleGap)
  ) u_frame (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .beam_i(beam_i),
      .open_o(open_q)
  );

  // Enable the writer and give two descriptors
  localparam logic [11:0] AddrCtrl = 12'h100;
  localparam logic [11:0] AddrProd = 12'h114;
  logic [1:0] setup_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q <= '0;
    end else if (reg_rsp.ready && setup_q != 2'd2) begin
      setup_q <= setup_q + 1'b1;
    end
  end

  always_comb begin
    reg_req = '0;
    reg_req.valid = (setup_q != 2'd2);
    reg_req.write = 1'b1;
    reg_req.addr = (setup_q == 2'd0) ? AddrCtrl : AddrProd;
    reg_req.wdata = (setup_q == 2'd0) ? 32'd1 : 32'(RingProd);
  end

  // Answer as an AXI4 subordinate
  // A response follows its request, a valid response holds until taken, and every ID is 0
  // because every request uses ID 0.
  logic [3:0] aw_open_q;
  logic [3:0] w_open_q;
  logic [3:0] ar_open_q;
  logic r_second_q;
  logic b_hold_q;
  logic r_hold_q;
  szb_pkg::szb_axi_rsp_t rsp_q;
  logic aw_fire;
  logic w_last_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = axi_req.aw_valid && axi_rsp_i.aw_ready;
  assign w_last_fire = axi_req.w_valid && axi_rsp_i.w_ready && axi_req.w.last;
  assign b_fire = axi_rsp_i.b_valid && axi_req.b_ready;
  assign ar_fire = axi_req.ar_valid && axi_rsp_i.ar_ready;
  assign r_fire = axi_rsp_i.r_valid && axi_req.r_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q <= '0;
      w_open_q <= '0;
      ar_open_q <= '0;
      r_second_q <= 1'b0;
      b_hold_q <= 1'b0;
      r_hold_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + 4'(aw_fire) - 4'(b_fire);
      w_open_q  <= w_open_q + 4'(w_last_fire) - 4'(b_fire);
      ar_open_q <= ar_open_q + 4'(ar_fire) - 4'(r_fire && axi_rsp_i.r.last);
      if (r_fire) r_second_q <= !r_second_q;
      b_hold_q <= axi_rsp_i.b_valid && !axi_req.b_ready;
      r_hold_q <= axi_rsp_i.r_valid && !axi_req.r_ready;
      rsp_q <= axi_rsp_i;
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (axi_rsp_i.b_valid) begin
        assume (aw_open_q != '0 && w_open_q != '0);
        assume (axi_rsp_i.b.id == '0);
      end
      if (axi_rsp_i.r_valid) begin
        assume (ar_open_q != '0);
        assume (axi_rsp_i.r.id == '0);
        // Descriptor reads are the only reads, two beats each
        assume (axi_rsp_i.r.last == r_second_q);
      end
      if (b_hold_q) assume (axi_rsp_i.b_valid && axi_rsp_i.b == rsp_q.b);
      if (r_hold_q) assume (axi_rsp_i.r_valid && axi_rsp_i.r == rsp_q.r);
    end
  end

  // Check that reads are two beats long, as the R assumption takes them
  a_read_two_beats :
  assert property (@(posedge clk_i) !rst_ni || !axi_req.ar_valid || axi_req.ar.len == 8'd1);

  // Line events at the counter inputs
  logic [NumBeams-1:0] start_ev;
  logic [NumBeams-1:0][1:0] resolve_ev;

  always_comb begin
    for (int beam = 0; beam < NumBeams; beam++) begin
      start_ev[beam] = beam_i[beam].valid && beam_i[beam].first;
      resolve_ev[beam] = 2'(u_dma.line_drop && (u_dma.line_drop_beam == BeamWidth'(beam))) +
          2'(u_dma.wb_drop && (u_dma.wb_drop_beam == BeamWidth'(beam))) +
          2'((u_dma.published || u_dma.wb_error) && (u_dma.event_beam == BeamWidth'(beam)));
    end
  end

  // Lines started and resolved per beam
  logic [NumBeams-1:0][CountWidth-1:0] lines_started_q;
  logic [NumBeams-1:0][CountWidth-1:0] lines_resolved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lines_started_q  <= '0;
      lines_resolved_q <= '0;
    end else begin
      for (int beam = 0; beam < NumBeams; beam++) begin
        lines_started_q[beam]  <= lines_started_q[beam] + CountWidth'(start_ev[beam]);
        lines_resolved_q[beam] <= lines_resolved_q[beam] + CountWidth'(resolve_ev[beam]);
      end
    end
  end

  // Counter totals expected from the events, cleared by a host write
  localparam logic [11:0] AddrDropBase = 12'h120;
  localparam logic [11:0] AddrPublished = 12'h134;
  localparam logic [11:0] AddrDropCompound = 12'h138;
  logic reg_access;
  logic [31:0] drop_expect_q[NumCauses];
  logic [31:0] published_expect_q;
  logic [31:0] compound_expect_q;
  logic [2:0] compound_step;
  logic compound_seen_q;

  always_comb begin
    compound_step = '0;
    for (int beam = 0; beam < NumBeams; beam++) begin
      compound_step = compound_step + 3'(cmp_drop_i[beam]);
    end
  end

  assign reg_access = reg_req.valid && reg_req.write && !reg_rsp.ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int cause = 0; cause < NumCauses; cause++) drop_expect_q[cause] <= '0;
      published_expect_q <= '0;
      compound_expect_q  <= '0;
      compound_seen_q    <= 1'b0;
    end else begin
      compound_seen_q <= (cmp_drop_i != '0);
      for (int cause = 0; cause < NumCauses; cause++) begin
        if (reg_access && reg_req.addr == AddrDropBase + 12'(4 * cause)) begin
          drop_expect_q[cause] <= '0;
        end else if (cause == CauseHalted) begin
          drop_expect_q[cause] <= drop_expect_q[cause] +
              32'(u_dma.line_drop && u_dma.line_cause[cause]) + 32'(u_dma.wb_drop) +
              32'(u_dma.wb_error);
        end else begin
          drop_expect_q[cause] <= drop_expect_q[cause] +
              32'(u_dma.line_drop && u_dma.line_cause[cause]);
        end
      end
      if (reg_access && reg_req.addr == AddrPublished) begin
        published_expect_q <= '0;
      end else begin
        published_expect_q <= published_expect_q + 32'(u_dma.published);
      end
      if (reg_access && reg_req.addr == AddrDropCompound) begin
        compound_expect_q <= '0;
      end else begin
        compound_expect_q <= compound_expect_q + 32'(compound_step);
      end
    end
  end

  // Follow one freely chosen line
  typedef enum logic [2:0] {
    TrNone,
    TrStaged,
    TrHeld,
    TrQueued,
    TrWriteBack,
    TrPublished,
    TrDropped
  } track_e;

  // Hold the chosen beam from its free initial value
  logic [BeamWidth-1:0] beam_sel;
  always_ff @(posedge clk_i) beam_sel <= beam_sel;
  always_comb assume (32'(beam_sel) < NumBeams);

  track_e tr_q;
  logic [RecWidth-1:0] tr_rec_q;
  logic tr_iq_q;
  logic tr_bank_q;
  logic [szb_pkg::GroupSizeWidth-1:0] tr_group_q;
  logic [15:0] tr_count_q;
  logic [15:0] tr_samples_q;
  logic tr_open_q;
  logic [3:0] tr_out_q;
  logic [LineBeatWidth-1:0] tr_beats_q;
  logic tr_error_q;
  logic [2:0] tr_events_q;

  szb_pkg::szb_beam_t sel_beam;
  logic sel_start;
  logic sel_sample;
  logic serve;
  logic head_is_tr;
  logic aw_data_tr;
  logic aw_desc_tr;
  logic b_data_tr;
  logic b_desc_tr;
  logic desc_emit_tr;
  logic comp_drop_tr;
  logic comp_publish_tr;
  logic wb_drop_tr;
  logic start_drop_tr;
  logic [LineBeatWidth-1:0] tr_expect_beats;
  logic [15:0] tr_written;

  assign sel_beam = beam_i[beam_sel];
  assign sel_start = sel_beam.valid && sel_beam.first && pick_i && (tr_q == TrNone);
  assign sel_sample = sel_beam.valid && (sel_start || (tr_open_q && !sel_beam.first));
  assign serve = u_dma.u_linebuf.consume[beam_sel] && u_dma.u_linebuf.stage_q[beam_sel].first;
  assign head_is_tr = (u_dma.u_linebuf.head_q[beam_sel][RecWidth-1:0] == tr_rec_q) &&
      (u_dma.u_linebuf.head_q[beam_sel] != u_dma.u_linebuf.tail_q[beam_sel]);
  assign start_drop_tr = (tr_q == TrStaged) && serve && u_dma.line_drop;
  assign aw_data_tr = aw_fire && !u_dma.u_writer.aw_desc_q &&
      (u_dma.u_writer.aw_beam_q == beam_sel) && (u_dma.u_writer.aw_rec_q == tr_rec_q);
  assign aw_desc_tr = aw_fire && u_dma.u_writer.aw_desc_q &&
      (u_dma.u_writer.aw_beam_q == beam_sel) && (tr_q == TrQueued);
  assign b_data_tr = b_fire && !u_dma.u_writer.track_desc &&
      (u_dma.u_writer.track_beam == beam_sel) && (u_dma.u_writer.track_rec == tr_rec_q);
  assign b_desc_tr = b_fire && u_dma.u_writer.track_desc &&
      (u_dma.u_writer.track_beam == beam_sel) && (tr_q == TrWriteBack);
  assign desc_emit_tr = u_dma.u_writer.desc_emit_o && (u_dma.u_writer.desc_beam_o == beam_sel) &&
      (tr_q == TrQueued) && head_is_tr;
  assign comp_drop_tr = u_dma.u_linebuf.comp_drop && (u_dma.u_linebuf.comp_beam == beam_sel) &&
      (u_dma.u_linebuf.comp_rec == tr_rec_q) && (tr_q == TrHeld);
  assign comp_publish_tr = u_dma.u_linebuf.comp_publish &&
      (u_dma.u_linebuf.comp_beam == beam_sel) && (u_dma.u_linebuf.comp_rec == tr_rec_q) &&
      (tr_q == TrHeld);
  assign wb_drop_tr = u_dma.wb_drop && (u_dma.wb_drop_beam == beam_sel) && (tr_q == TrQueued);

  // Count the beats of the samples that reached the port within the count
  assign tr_written = (tr_samples_q < tr_count_q) ? tr_samples_q : tr_count_q;
  assign tr_expect_beats = tr_iq_q ? LineBeatWidth'((17'(tr_written) + 17'd3) >> 2) :
      LineBeatWidth'((17'(tr_written) + 17'd7) >> 3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tr_q <= TrNone;
      tr_rec_q <= '0;
      tr_iq_q <= 1'b0;
      tr_bank_q <= 1'b0;
      tr_group_q <= '0;
      tr_count_q <= '0;
      tr_samples_q <= '0;
      tr_open_q <= 1'b0;
      tr_out_q <= '0;
      tr_beats_q <= '0;
      tr_error_q <= 1'b0;
      tr_events_q <= '0;
    end else begin
      // Samples at the port
      if (sel_start) begin
        tr_q <= TrStaged;
        tr_iq_q <= (sel_beam.tag.format == szb_pkg::FmtIq);
        tr_bank_q <= sel_beam.tag.bank;
        tr_group_q <= sel_beam.tag.group_size;
        tr_count_q <= sel_beam.tag.count;
      end
      if (sel_sample) begin
        tr_samples_q <= tr_samples_q + 1'b1;
        tr_open_q <= !sel_beam.last;
      end

      // Record taken or line refused
      if ((tr_q == TrStaged) && serve) begin
        tr_q <= u_dma.line_drop ? TrDropped : TrHeld;
        tr_rec_q <= u_dma.u_linebuf.tail_q[beam_sel][RecWidth-1:0];
      end

      // Data bursts of the line
      if (tr_q inside {TrHeld, TrQueued, TrWriteBack}) begin
        tr_out_q <= tr_out_q + 4'(aw_data_tr) - 4'(b_data_tr);
        if (aw_data_tr) begin
          tr_beats_q <= tr_beats_q + LineBeatWidth'(axi_req.aw.len) + 1'b1;
        end
        if (b_data_tr && axi_rsp_i.b.resp != szb_pkg::AxiRespOkay) begin
          tr_error_q <= 1'b1;
        end
      end

      // Decision, write-back and its response
      if (comp_drop_tr || wb_drop_tr) tr_q <= TrDropped;
      if (comp_publish_tr) tr_q <= TrQueued;
      if (desc_emit_tr) tr_q <= TrWriteBack;
      if (b_desc_tr) begin
        tr_q <= (axi_rsp_i.b.resp == szb_pkg::AxiRespOkay) ? TrPublished : TrDropped;
      end
      tr_events_q <= tr_events_q + 3'(start_drop_tr) + 3'(comp_drop_tr) + 3'(wb_drop_tr) +
          3'(b_desc_tr);
    end
  end

  // Follow the buffer of the chosen line when the line is refused for its size
  logic handback_q;
  logic handback_wb_q;
  logic handback_start;
  logic handback_emit;
  logic handback_gone;
  logic handback_b;

  assign handback_start = start_drop_tr && u_dma.line_cause[CauseSize];
  assign handback_emit = handback_q && u_dma.u_writer.desc_emit_o &&
      (u_dma.u_writer.desc_beam_o == beam_sel) && head_is_tr;
  assign handback_gone = handback_q && u_dma.u_linebuf.comp_discard &&
      (u_dma.u_linebuf.comp_beam == beam_sel) && (u_dma.u_linebuf.comp_rec == tr_rec_q);
  assign handback_b = handback_wb_q && b_fire && u_dma.u_writer.track_desc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handback_q <= 1'b0;
      handback_wb_q <= 1'b0;
    end else begin
      if (handback_start) handback_q <= 1'b1;
      if (handback_emit || handback_gone) handback_q <= 1'b0;
      if (handback_emit) handback_wb_q <= 1'b1;
      if (handback_b) handback_wb_q <= 1'b0;
    end
  end

  logic [3:0] cause_count;
  assign cause_count = 4'(u_dma.line_cause[0]) + 4'(u_dma.line_cause[1]) +
      4'(u_dma.line_cause[2]) + 4'(u_dma.line_cause[3]) + 4'(u_dma.line_cause[4]);

`ifndef LINE_BANK
  // Property 6: every line is written whole or counted as dropped. No line is resolved
  // twice, and an idle unit has resolved every line.
  for (genvar beam = 0; beam < NumBeams; beam++) begin : g_beam
    a_never_twice :
    assert property (@(posedge clk_i) !rst_ni || lines_resolved_q[beam] <= lines_started_q[beam]);

    a_all_resolved :
    assert property (@(posedge clk_i) !rst_ni || !idle ||
        lines_resolved_q[beam] == lines_started_q[beam]);
  end

  // A drop names one cause, and every counter holds exactly its events
  a_one_cause :
  assert property (@(posedge clk_i) !rst_ni || !u_dma.line_drop || cause_count == 4'd1);

  for (genvar cause = 0; cause < NumCauses; cause++) begin : g_cause
    a_drop_counted :
    assert property (@(posedge clk_i) !rst_ni ||
        u_dma.u_regs.drop_count_q[cause] == drop_expect_q[cause]);
  end

  a_published_counted :
  assert property (@(posedge clk_i) !rst_ni || u_dma.u_regs.published_q == published_expect_q);

  // Every compound drop of every beam is counted in DROP_COMPOUND and raises LINE_DROP in the
  // next cycle
  a_compound_counted :
  assert property (@(posedge clk_i) !rst_ni || u_dma.u_regs.drop_compound_q == compound_expect_q);

  a_compound_raised :
  assert property (@(posedge clk_i) !rst_ni || !compound_seen_q || line_drop);

  // The chosen line is resolved once, by exactly one event, before the unit is idle
  a_one_event :
  assert property (@(posedge clk_i) !rst_ni || tr_events_q <= 3'd1);

  a_one_step :
  assert property (@(posedge clk_i) !rst_ni || (32'(start_drop_tr) + 32'(comp_drop_tr) +
      32'(comp_publish_tr) + 32'(wb_drop_tr) + 32'(desc_emit_tr) + 32'(b_desc_tr)) <= 1);

  a_resolved_when_idle :
  assert property (@(posedge clk_i) !rst_ni || !idle ||
      tr_q inside {TrNone, TrPublished, TrDropped});

  // Queued for write-back only whole: ended, every beat issued, every burst answered OKAY
  a_queue_whole :
  assert property (@(posedge clk_i) !rst_ni || !comp_publish_tr || (!tr_open_q &&
      tr_out_q == '0 && !tr_error_q && tr_beats_q == tr_expect_beats));

  // Every response arrives before a drop or the descriptor write, and no burst follows
  a_drop_answered :
  assert property (@(posedge clk_i) !rst_ni || !(comp_drop_tr || wb_drop_tr) || tr_out_q == '0);

  a_desc_answered :
  assert property (@(posedge clk_i) !rst_ni || !aw_desc_tr || (tr_out_q == '0 && !tr_error_q));

  a_no_late_burst :
  assert property (@(posedge clk_i) !rst_ni || !(tr_q inside {TrQueued, TrWriteBack}) ||
      !(aw_data_tr || b_data_tr));

  // The descriptor gives the bytes written, the group size, the samples written and DONE
  a_desc_fields :
  assert property (@(posedge clk_i) !rst_ni || !desc_emit_tr ||
      (u_dma.desc[64+:32] == {13'b0, tr_beats_q, 4'b0000} &&
      u_dma.desc[96+:32] == {27'b0, tr_group_q} &&
      u_dma.desc[224+:16] == tr_written && u_dma.desc[255]));

  // A buffer too small goes back with no bytes and no group size, but with the line's count
  // and DONE, and its write-back publishes no line and loses none
  a_handback_fields :
  assert property (@(posedge clk_i) !rst_ni || !handback_emit ||
      (u_dma.desc[64+:32] == '0 && u_dma.desc[96+:32] == '0 &&
      u_dma.desc[224+:16] == tr_written && u_dma.desc[255]));

  a_handback_not_published :
  assert property (@(posedge clk_i) !rst_ni || !handback_b || (!u_dma.published &&
      !u_dma.wb_error));

  c_handback :
  cover property (@(posedge clk_i) rst_ni && handback_b && axi_rsp_i.b.resp ==
      szb_pkg::AxiRespOkay);

  // Reach a published line, a drop at the first sample, a drop for an error response
  // and a failed write-back
  c_published :
  cover property (@(posedge clk_i) rst_ni && b_desc_tr && axi_rsp_i.b.resp == szb_pkg::AxiRespOkay);

  c_drop_at_start :
  cover property (@(posedge clk_i) rst_ni && start_drop_tr);

  c_drop_bresp :
  cover property (@(posedge clk_i) rst_ni && comp_drop_tr && u_dma.line_cause[CauseBresp]);

  c_write_back_error :
  cover property (@(posedge clk_i) rst_ni && b_desc_tr && axi_rsp_i.b.resp != szb_pkg::AxiRespOkay);

  // Reach a drop of each cause, a compound drop and a published IQ line
  for (genvar cause = 0; cause < NumCauses; cause++) begin : g_cause_cover
    c_cause :
    cover property (@(posedge clk_i) rst_ni && u_dma.line_drop && u_dma.line_cause[cause]);
  end

  c_drop_compound :
  cover property (@(posedge clk_i) rst_ni && cmp_drop_i != '0 && line_drop);

  c_published_compound :
  cover property (@(posedge clk_i) rst_ni && b_desc_tr && axi_rsp_i.b.resp ==
      szb_pkg::AxiRespOkay && tr_group_q == 5'd16);

  c_published_iq :
  cover property (@(posedge clk_i) rst_ni && b_desc_tr && axi_rsp_i.b.resp ==
      szb_pkg::AxiRespOkay && tr_iq_q);
`else
  // Property 2, DMA side. Interface invariant from the demodulator: every sample of a line
  // carries the bank of the line's first sample.
  logic [NumBeams-1:0] port_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_bank_q <= '0;
    end else begin
      for (int beam = 0; beam < NumBeams; beam++) begin
        if (beam_i[beam].valid && beam_i[beam].first) port_bank_q[beam] <= beam_i[beam].tag.bank;
      end
    end
  end

  always_comb begin
    for (int beam = 0; beam < NumBeams; beam++) begin
      if (rst_ni && beam_i[beam].valid && !beam_i[beam].first) begin
        assume (beam_i[beam].tag.bank == port_bank_q[beam]);
      end
    end
  end

  // The descriptor written for the chosen line carries the bank of its first sample
  a_desc_bank :
  assert property (@(posedge clk_i) !rst_ni || !desc_emit_tr || u_dma.desc[192+18] == tr_bank_q);

  c_desc_bank :
  cover property (@(posedge clk_i) rst_ni && desc_emit_tr && tr_bank_q);

  c_desc_bank_iq :
  cover property (@(posedge clk_i) rst_ni && desc_emit_tr && tr_bank_q && tr_iq_q);
`endif

endmodule
