// DMA write channels

module szb_dma_writer
  import szb_dma_pkg::*;
#(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull,
    localparam int unsigned NumBeams = Cfg.NumBeams,
    localparam int unsigned BeamWidth = (NumBeams > 1) ? $clog2(NumBeams) : 1,
    localparam int unsigned QueueBeats = Cfg.OutBufBeats / NumBeams,
    localparam int unsigned QueueWidth = $clog2(QueueBeats),
    localparam int unsigned PtrWidth = QueueWidth + 1,
    localparam int unsigned RamAddrWidth = $clog2(Cfg.OutBufBeats)
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                 [    NumBeams-1:0]                burst_valid_i,
    input  logic                 [    NumBeams-1:0][AddrWidth-1:0] burst_addr_i,
    input  logic                 [    NumBeams-1:0][          3:0] burst_len_i,
    input  logic                 [    NumBeams-1:0][ RecWidth-1:0] burst_rec_i,
    output logic                 [    NumBeams-1:0]                burst_take_o,
    input  logic                                                   publish_i,
    input  logic                 [   BeamWidth-1:0]                publish_beam_i,
    input  logic                                                   publish_epoch_i,
    input  logic                                                   handback_i,
    output logic                 [    NumBeams-1:0]                release_o,
    output logic                 [   BeamWidth-1:0]                desc_beam_o,
    output logic                                                   desc_emit_o,
    input  logic                 [ 2*BeatWidth-1:0]                desc_i,
    output logic                                                   ram_re_o,
    output logic                 [RamAddrWidth-1:0]                ram_raddr_o,
    input  logic                 [   BeatWidth-1:0]                ram_rdata_i,
    output logic                 [    NumBeams-1:0][ PtrWidth-1:0] read_ptr_o,
    output logic                                                   resp_valid_o,
    output logic                 [   BeamWidth-1:0]                resp_beam_o,
    output logic                 [    RecWidth-1:0]                resp_rec_o,
    output logic                                                   resp_error_o,
    input  logic                 [   AddrWidth-1:0]                ring_base_i,
    input  logic                 [            11:0]                ring_mask_i,
    input  logic                                                   epoch_i,
    input  logic                                                   halted_i,
    input  logic                                                   hold_i,
    input  logic                                                   restart_i,
    output logic                 [            15:0]                done_count_o,
    output logic                                                   published_o,
    output logic                                                   wb_error_o,
    output logic                                                   wb_fail_o,
    output logic                                                   wb_drop_o,
    output logic                 [   BeamWidth-1:0]                event_beam_o,
    output logic                 [   BeamWidth-1:0]                drop_beam_o,
    output logic                                                   desc_idle_o,
    output logic                                                   write_quiet_o,
    output logic                                                   idle_o,
    output logic                                                   aw_valid_o,
    output szb_pkg::szb_axi_ax_t                                   aw_o,
    input  logic                                                   aw_ready_i,
    output logic                                                   w_valid_o,
    output szb_pkg::szb_axi_w_t                                    w_o,
    input  logic                                                   w_ready_i,
    input  logic                                                   b_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Every write uses ID 0, so the returned ID is not checked.
    input  szb_pkg::szb_axi_b_t                                    b_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                   b_ready_o
);

  localparam int unsigned QueueDepth = szb_pkg::MaxBeams;
  localparam int unsigned TrackWidth = 1 + BeamWidth + RecWidth;
  localparam int unsigned CommandWidth = 1 + BeamWidth + 4;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCount = $clog2(OutDepth + 1);

  // Write-back queue
  logic wbq_empty;
  logic wbq_full;
  logic wbq_pop;
  logic [BeamWidth-1:0] wbq_beam;
  logic wbq_epoch;
  logic wbq_handback;

  // Address channel
  logic aw_valid_q;
  szb_pkg::szb_axi_ax_t aw_q;
  logic aw_desc_q;
  logic [BeamWidth-1:0] aw_beam_q;
  logic [RecWidth-1:0] aw_rec_q;
  logic aw_fire;
  logic load_ok;
  logic wb_drop;
  logic wb_issue;
  logic data_issue;
  logic [BeamWidth-1:0] data_beam;
  logic [BeamWidth-1:0] rr_q;
  logic [AddrWidth-1:0] wb_addr_q;
  logic wb_fresh_q;
  logic [15:0] issue_count_q;
  logic [15:0] done_count_q;
  logic [OutCountWidth-1:0] desc_out_q;
  logic wb_handback_q;
  logic wb_okay;

  // Response tracking
  logic track_empty;
  logic track_full;
  logic [OutCountWidth-1:0] track_count;
  logic track_desc;
  logic [BeamWidth-1:0] track_beam;
  logic [RecWidth-1:0] track_rec;
  logic b_fire;

  // Data channel
  logic cmd_empty;
  logic cmd_full;
  logic cmd_desc;
  logic [BeamWidth-1:0] cmd_beam;
  logic [3:0] cmd_len;
  logic cmd_pop;
  logic [3:0] beat_q;
  logic emit;
  logic emit_last;
  logic pipe_valid_q;
  logic pipe_desc_q;
  logic pipe_last_q;
  logic [BeatWidth-1:0] pipe_data_q;
  logic out_empty;
  logic out_full;
  logic [OutCount-1:0] out_count;
  logic [BeatWidth:0] out_head;
  logic [NumBeams-1:0][PtrWidth-1:0] read_ptr_q;

  // Queue lines for write-back in completion order
  szb_fifo #(
      .Depth(QueueDepth),
      .Width(BeamWidth + 2)
  ) u_wbq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (publish_i),
      .wdata_i({publish_beam_i, publish_epoch_i, handback_i}),
      .full_o (wbq_full),
      .pop_i  (wbq_pop),
      .rdata_o({wbq_beam, wbq_epoch, wbq_handback}),
      .empty_o(wbq_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // Only full and empty are needed.
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Choose the next write burst
  assign load_ok = !aw_valid_q && (track_count < OutCountWidth'(MaxOutstanding));
  assign wb_drop = !wbq_empty && (halted_i || (wbq_epoch != epoch_i));
  // Keep one write-back in flight, so that a failed one never leaves a later slot DONE
  assign wb_issue = !wbq_empty && !wb_drop && !hold_i && load_ok && wb_fresh_q &&
      (desc_out_q == '0);
  assign wbq_pop = wb_drop || wb_issue;

  always_comb begin
    data_issue = 1'b0;
    data_beam  = rr_q;
    for (int step = NumBeams - 1; step >= 0; step--) begin
      logic [BeamWidth:0] index;
      index = {1'b0, rr_q} + (BeamWidth + 1)'(step);
      if (index >= (BeamWidth + 1)'(NumBeams)) begin
        index = index - (BeamWidth + 1)'(NumBeams);
      end
      if (burst_valid_i[index[BeamWidth-1:0]]) begin
        data_issue = load_ok && !wb_issue;
        data_beam  = index[BeamWidth-1:0];
      end
    end
    burst_take_o = '0;
    burst_take_o[data_beam] = data_issue;
  end

  assign aw_fire = aw_valid_q && aw_ready_i;
  assign aw_valid_o = aw_valid_q;
  assign aw_o = aw_q;

  // Hold the address until it is accepted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q <= '0;
      aw_desc_q <= 1'b0;
      aw_beam_q <= '0;
      aw_rec_q <= '0;
      rr_q <= '0;
    end else begin
      if (aw_fire) begin
        aw_valid_q <= 1'b0;
      end
      if (wb_issue || data_issue) begin
        aw_valid_q <= 1'b1;
        aw_q.id <= '0;
        aw_q.size <= AxiSize16;
        aw_q.burst <= szb_pkg::AxiBurstIncr;
        aw_q.cache <= AxiCacheNormal;
        aw_q.prot <= '0;
        aw_desc_q <= wb_issue;
        if (wb_issue) begin
          aw_q.addr <= wb_addr_q;
          aw_q.len  <= 8'd1;
          aw_beam_q <= wbq_beam;
          aw_rec_q  <= '0;
        end else begin
          aw_q.addr <= burst_addr_i[data_beam];
          aw_q.len <= {4'b0000, burst_len_i[data_beam]};
          aw_beam_q <= data_beam;
          aw_rec_q <= burst_rec_i[data_beam];
          rr_q <= (data_beam == BeamWidth'(NumBeams - 1)) ? '0 : data_beam + 1'b1;
        end
      end
    end
  end

  // Ring slot of the next write-back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_addr_q <= '0;
      wb_fresh_q <= 1'b0;
      issue_count_q <= '0;
      done_count_q <= '0;
      desc_out_q <= '0;
      wb_handback_q <= 1'b0;
    end else begin
      wb_addr_q  <= ring_base_i + AddrWidth'({issue_count_q[11:0] & ring_mask_i, 5'b00000});
      wb_fresh_q <= !wb_issue && !restart_i;
      if (restart_i) begin
        issue_count_q <= '0;
        done_count_q  <= '0;
      end else begin
        if (wb_issue) begin
          issue_count_q <= issue_count_q + 1'b1;
        end
        if (wb_okay) begin
          done_count_q <= done_count_q + 1'b1;
        end
      end
      // One write-back is in flight at most, so one flag tells a buffer handed back
      if (wb_issue) begin
        wb_handback_q <= wbq_handback;
      end
      if (wb_issue && !(b_fire && track_desc)) begin
        desc_out_q <= desc_out_q + 1'b1;
      end else if (!wb_issue && b_fire && track_desc) begin
        desc_out_q <= desc_out_q - 1'b1;
      end
    end
  end

  // Track every burst until its response
  szb_fifo #(
      .Depth(MaxOutstanding),
      .Width(TrackWidth)
  ) u_track (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (aw_fire),
      .wdata_i({aw_desc_q, aw_beam_q, aw_rec_q}),
      .full_o (track_full),
      .pop_i  (b_fire),
      .rdata_o({track_desc, track_beam, track_rec}),
      .empty_o(track_empty),
      .count_o(track_count)
  );

  szb_fifo #(
      .Depth(MaxOutstanding),
      .Width(CommandWidth)
  ) u_command (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (aw_fire),
      .wdata_i({aw_desc_q, aw_beam_q, aw_q.len[3:0]}),
      .full_o (cmd_full),
      .pop_i  (cmd_pop),
      .rdata_o({cmd_desc, cmd_beam, cmd_len}),
      .empty_o(cmd_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // Only full and empty are needed.
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Read beats from the output buffer or build the descriptor
  assign emit = !cmd_empty && ((32'(out_count) + 32'(pipe_valid_q)) < OutDepth);
  assign emit_last = (beat_q == cmd_len);
  assign cmd_pop = emit && emit_last;
  assign ram_re_o = emit && !cmd_desc;
  assign ram_raddr_o = RamAddrWidth'(cmd_beam) * RamAddrWidth'(QueueBeats) +
      RamAddrWidth'(read_ptr_q[cmd_beam][QueueWidth-1:0]);
  assign desc_beam_o = cmd_beam;
  assign desc_emit_o = emit && cmd_desc && emit_last;
  assign read_ptr_o = read_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      pipe_valid_q <= 1'b0;
      pipe_desc_q <= 1'b0;
      pipe_last_q <= 1'b0;
      read_ptr_q <= '0;
    end else begin
      pipe_valid_q <= emit;
      if (emit) begin
        beat_q <= emit_last ? '0 : beat_q + 1'b1;
        pipe_desc_q <= cmd_desc;
        pipe_last_q <= emit_last;
        if (!cmd_desc) begin
          read_ptr_q[cmd_beam] <= read_ptr_q[cmd_beam] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit && cmd_desc) begin
      pipe_data_q <= beat_q[0] ? desc_i[2*BeatWidth-1:BeatWidth] : desc_i[BeatWidth-1:0];
    end
  end

  szb_fifo #(
      .Depth(OutDepth),
      .Width(BeatWidth + 1)
  ) u_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (pipe_valid_q),
      .wdata_i({pipe_last_q, pipe_desc_q ? pipe_data_q : ram_rdata_i}),
      .full_o (out_full),
      .pop_i  (w_valid_o && w_ready_i),
      .rdata_o(out_head),
      .empty_o(out_empty),
      .count_o(out_count)
  );

  assign w_valid_o = !out_empty;
  assign w_o.data = out_head[BeatWidth-1:0];
  assign w_o.strb = '1;
  assign w_o.last = out_head[BeatWidth];

  // Route write responses
  assign b_ready_o = 1'b1;
  assign b_fire = b_valid_i;
  assign resp_valid_o = b_fire && !track_desc;
  assign resp_beam_o = track_beam;
  assign resp_rec_o = track_rec;
  assign resp_error_o = (b_i.resp != szb_pkg::AxiRespOkay);

  // Release records and report write-back results
  always_comb begin
    release_o = '0;
    if (desc_emit_o) begin
      release_o[cmd_beam] = 1'b1;
    end
    if (wb_drop) begin
      release_o[wbq_beam] = 1'b1;
    end
  end

  // A buffer handed back counts in RING_DONE only, and its line was counted at its start
  assign wb_okay = b_fire && track_desc && (b_i.resp == szb_pkg::AxiRespOkay);
  assign published_o = wb_okay && !wb_handback_q;
  assign wb_fail_o = b_fire && track_desc && (b_i.resp != szb_pkg::AxiRespOkay);
  assign wb_error_o = wb_fail_o && !wb_handback_q;
  assign event_beam_o = track_beam;
  assign wb_drop_o = wb_drop && !wbq_handback;
  assign drop_beam_o = wbq_beam;
  assign done_count_o = done_count_q;
  assign desc_idle_o = (desc_out_q == '0);
  assign write_quiet_o = !aw_valid_q && track_empty;
  assign idle_o = !aw_valid_q && track_empty && cmd_empty && out_empty && !pipe_valid_q &&
      wbq_empty;

`ifndef SYNTHESIS
  // Write address and data hold until accepted
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ));
  // Bursts stay inside the limits
  a_aw_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o |-> (aw_o.len <= 8'd15) && (aw_o.addr[3:0] == 4'h0) && (aw_o.id == '0));
  a_aw_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o |-> (13'(aw_o.addr[11:4]) + 13'(aw_o.len)) < 13'd256);
  a_one_write_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_out_q <= 1);
  // At most eight bursts between address and response
  a_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(track_count) + 32'(aw_valid_q) <= MaxOutstanding);
  // Every response belongs to a tracked burst
  a_b_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> !track_empty);
  a_wbq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) publish_i |-> !wbq_full);
  a_command_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire |-> !cmd_full && !track_full);
  a_no_out_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_valid_q |-> !out_full);
  a_one_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wb_issue && data_issue));
`endif

endmodule
