// DMA line buffer and line records

module szb_dma_linebuf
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
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  szb_pkg::szb_beam_t [    NumBeams-1:0]                beam_i,
    input  logic                                                 accept_i,
    input  logic                                                 cut_i,
    input  logic                                                 publish_ok_i,
    input  logic                                                 epoch_i,
    input  logic                                                 pool_valid_i,
    input  buffer_t                                              pool_head_i,
    output logic                                                 pool_pop_o,
    output logic                                                 pool_return_o,
    output buffer_t                                              pool_buffer_o,
    output logic               [   HeldWidth-1:0]                held_o,
    output logic                                                 ram_we_o,
    output logic               [RamAddrWidth-1:0]                ram_waddr_o,
    output logic               [   BeatWidth-1:0]                ram_wdata_o,
    input  logic               [    NumBeams-1:0][ PtrWidth-1:0] read_ptr_i,
    output logic               [    NumBeams-1:0]                burst_valid_o,
    output logic               [    NumBeams-1:0][AddrWidth-1:0] burst_addr_o,
    output logic               [    NumBeams-1:0][          3:0] burst_len_o,
    output logic               [    NumBeams-1:0][ RecWidth-1:0] burst_rec_o,
    input  logic               [    NumBeams-1:0]                burst_take_i,
    input  logic                                                 resp_valid_i,
    input  logic               [   BeamWidth-1:0]                resp_beam_i,
    input  logic               [    RecWidth-1:0]                resp_rec_i,
    input  logic                                                 resp_error_i,
    output logic                                                 publish_o,
    output logic               [   BeamWidth-1:0]                publish_beam_o,
    output logic                                                 publish_epoch_o,
    output logic                                                 handback_o,
    input  logic               [    NumBeams-1:0]                release_i,
    input  logic               [   BeamWidth-1:0]                desc_beam_i,
    input  logic                                                 desc_emit_i,
    output logic               [ 2*BeatWidth-1:0]                desc_o,
    output logic                                                 drop_o,
    output logic               [   NumCauses-1:0]                drop_cause_o,
    output logic               [   BeamWidth-1:0]                drop_beam_o,
    output logic                                                 busy_o,
    output logic                                                 stale_o,
    output logic                                                 cut_o
);

  localparam int unsigned RecPtrWidth = RecWidth + 1;
  localparam int unsigned SampleWidth = szb_pkg::DepthWidth;
  localparam int unsigned LanesRf = 8;

  // Input stage
  logic [NumBeams-1:0] stage_valid_q;
  szb_pkg::szb_beam_t [NumBeams-1:0] stage_q;
  logic [NumBeams-1:0][LineBeatWidth-1:0] stage_need_q;

  // Receive state
  logic [NumBeams-1:0] rx_active_q;
  logic [NumBeams-1:0] rx_handback_q;
  logic [NumBeams-1:0] rx_discard_q;
  logic [NumBeams-1:0] rx_iq_q;
  logic [NumBeams-1:0][SampleWidth-1:0] rx_samples_q;
  logic [NumBeams-1:0][SampleWidth-1:0] rx_limit_q;
  logic [NumBeams-1:0][BeatWidth-1:0] pack_q;
  logic [NumBeams-1:0] pend_q;
  logic [NumBeams-1:0] pend_write_q;
  logic [NumBeams-1:0] pend_final_q;
  logic [NumBeams-1:0][PtrWidth-1:0] write_ptr_q;
  logic [NumBeams-1:0][PtrWidth-1:0] rx_start_q;
  logic [NumBeams-1:0][PtrWidth-1:0] issue_ptr_q;

  // Line records
  szb_pkg::szb_tag_t rec_tag_q[NumBeams][RecDepth];
  szb_pkg::szb_flags_t rec_flags_q[NumBeams][RecDepth];
  buffer_t rec_buffer_q[NumBeams][RecDepth];
  logic [SampleWidth-1:0] rec_samples_q[NumBeams][RecDepth];
  logic [LineBeatWidth-1:0] rec_beats_q[NumBeams][RecDepth];
  logic [OutCountWidth-1:0] rec_out_q[NumBeams][RecDepth];
  logic rec_epoch_q[NumBeams][RecDepth];
  logic rec_ended_q[NumBeams][RecDepth];
  logic rec_overflow_q[NumBeams][RecDepth];
  logic rec_error_q[NumBeams][RecDepth];
  logic rec_queued_q[NumBeams][RecDepth];
  logic rec_handback_q[NumBeams][RecDepth];
  logic rec_cut_q[NumBeams][RecDepth];
  logic [NumBeams-1:0][RecPtrWidth-1:0] head_q;
  logic [NumBeams-1:0][RecPtrWidth-1:0] tail_q;
  logic [NumBeams-1:0][RecPtrWidth-1:0] issue_q;
  logic [NumBeams-1:0][LineBeatWidth-1:0] issue_beats_q;

  // Burst candidates
  logic [NumBeams-1:0] cand_live_q;
  logic [NumBeams-1:0] cand_fresh_q;
  logic [NumBeams-1:0] cand_ended_q;
  logic [NumBeams-1:0][AddrWidth-1:0] cand_addr_q;
  logic [NumBeams-1:0][LineBeatWidth-1:0] cand_avail_q;
  logic [NumBeams-1:0][RecWidth-1:0] cand_rec_q;
  logic [HeldWidth-1:0] held_q;
  logic open_q;
  logic cut_q;

  // Line events
  logic start_any;
  logic [BeamWidth-1:0] start_beam;
  logic [NumBeams-1:0] comp_ready;
  logic comp_any;
  logic [BeamWidth-1:0] comp_beam;
  logic start_take;
  logic start_handback;
  logic start_drop;
  logic [NumCauses-1:0] start_cause;
  logic comp_publish;
  logic comp_handback;
  logic comp_discard;
  logic comp_drop;
  logic [NumCauses-1:0] comp_cause;
  logic comp_return;
  logic [RecWidth-1:0] comp_rec;

  // Sample consumption
  logic [NumBeams-1:0] consume;
  logic [NumBeams-1:0] consume_take;
  logic [NumBeams-1:0] consume_open;

  // Output buffer write
  logic write_any;
  logic [BeamWidth-1:0] write_beam;
  logic write_overflow;
  logic [PtrWidth-1:0] write_occupancy;
  logic [PtrWidth-1:0] cut_ptr;
  logic [LineBeatWidth-1:0] cut_beats;
  logic [NumBeams-1:0][PtrWidth-1:0] write_ptr_next;

  // Per-beam views of the sample and the records
  logic [NumBeams-1:0][SampleWidth-1:0] sample_index;
  logic [NumBeams-1:0][SampleWidth-1:0] sample_limit;
  logic [NumBeams-1:0] sample_iq;
  logic [NumBeams-1:0] sample_in_range;
  logic [NumBeams-1:0][2:0] sample_lane;
  logic [NumBeams-1:0] sample_beat_end;
  logic [NumBeams-1:0] sample_keep;
  logic [NumBeams-1:0] sample_handback;
  logic [NumBeams-1:0] sample_pack;
  logic [NumBeams-1:0] handback_end;
  logic [NumBeams-1:0][RecWidth-1:0] rx_rec;
  logic [NumBeams-1:0][RecWidth-1:0] tail_rec;
  logic [NumBeams-1:0][RecWidth-1:0] issue_rec;
  logic [NumBeams-1:0][RecDepth-1:0] out_inc;
  logic [NumBeams-1:0][RecDepth-1:0] out_dec;

  // Issue
  logic [NumBeams-1:0] advance;
  logic [NumBeams-1:0][4:0] burst_max;
  logic [NumBeams-1:0][4:0] burst_beats;
  logic [NumBeams-1:0][LineBeatWidth-1:0] issue_beats_next;
  logic [NumBeams-1:0][PtrWidth-1:0] issue_ptr_next;
  logic [NumBeams-1:0] rx_is_issue;

  // Return the low bits of a record pointer
  /* verilator lint_off UNUSEDSIGNAL */
  // The wrap bit only tells full from empty.
  function automatic logic [RecWidth-1:0] rec_index(logic [RecPtrWidth-1:0] ptr);
    return ptr[RecWidth-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Count beats of a line from its sample count and format
  function automatic logic [LineBeatWidth-1:0] line_beats(logic [SampleWidth-1:0] count, logic iq);
    logic [SampleWidth+1:0] rounded;
    if (iq) begin
      rounded = {2'b00, count} + (SampleWidth + 2)'(3);
      return LineBeatWidth'(rounded >> 2);
    end
    rounded = {2'b00, count} + (SampleWidth + 2)'(7);
    return LineBeatWidth'(rounded >> 3);
  endfunction

  // Place one sample into the packing register
  function automatic logic [BeatWidth-1:0] pack_sample(
      logic [BeatWidth-1:0] pack, logic [31:0] data, logic [2:0] lane, logic iq);
    logic [BeatWidth-1:0] result;
    result = pack;
    for (int slot = 0; slot < LanesRf; slot++) begin
      if (iq) begin
        if (lane[1:0] == 2'(slot / 2)) begin
          result[16*slot+:16] = data[16*(slot%2)+:16];
        end else if (lane[1:0] == 2'd0) begin
          result[16*slot+:16] = '0;
        end
      end else begin
        if (lane == 3'(slot)) begin
          result[16*slot+:16] = data[15:0];
        end else if (lane == 3'd0) begin
          result[16*slot+:16] = '0;
        end
      end
    end
    return result;
  endfunction

  // Pick the lowest beam with a first sample waiting
  always_comb begin
    start_any  = 1'b0;
    start_beam = '0;
    for (int beam = NumBeams - 1; beam >= 0; beam--) begin
      if (stage_valid_q[beam] && stage_q[beam].first) begin
        start_any  = 1'b1;
        start_beam = BeamWidth'(beam);
      end
    end
  end

  // Find heads whose data are all answered
  always_comb begin
    comp_any  = 1'b0;
    comp_beam = '0;
    for (int beam = NumBeams - 1; beam >= 0; beam--) begin
      logic [RecWidth-1:0] head;
      head = rec_index(head_q[beam]);
      comp_ready[beam] = (head_q[beam] != tail_q[beam]) && (head_q[beam] != issue_q[beam]) &&
          (rec_out_q[beam][head] == '0) && !rec_queued_q[beam][head];
      if (comp_ready[beam]) begin
        comp_any  = !start_any;
        comp_beam = BeamWidth'(beam);
      end
    end
  end

  // Decide the start of a line
  always_comb begin
    logic rec_full;
    rec_full = (tail_q[start_beam] - head_q[start_beam]) == RecPtrWidth'(RecDepth);
    start_take = 1'b0;
    start_handback = 1'b0;
    start_drop = 1'b0;
    start_cause = '0;
    if (start_any) begin
      if (!accept_i) begin
        start_drop = 1'b1;
        start_cause[CauseHalted] = 1'b1;
      end else if (rec_full) begin
        start_drop = 1'b1;
        start_cause[CauseOverflow] = 1'b1;
      end else if (!pool_valid_i) begin
        start_drop = 1'b1;
        start_cause[CauseNobuf] = 1'b1;
      end else if (pool_head_i.capacity[31:4] < 28'(stage_need_q[start_beam])) begin
        start_drop = 1'b1;
        start_cause[CauseSize] = 1'b1;
        start_handback = 1'b1;
      end else begin
        start_take = 1'b1;
      end
    end
  end

  // Decide the end of a line
  always_comb begin
    comp_rec = rec_index(head_q[comp_beam]);
    comp_publish = 1'b0;
    comp_handback = 1'b0;
    comp_discard = 1'b0;
    comp_drop = 1'b0;
    comp_cause = '0;
    comp_return = 1'b0;
    if (comp_any) begin
      // A buffer found too small was counted at the line's start. It goes back to the host
      // unless its ring is gone.
      if (rec_handback_q[comp_beam][comp_rec]) begin
        comp_handback = publish_ok_i && (rec_epoch_q[comp_beam][comp_rec] == epoch_i) &&
            !rec_cut_q[comp_beam][comp_rec];
        comp_discard = !comp_handback;
      end else if (rec_overflow_q[comp_beam][comp_rec]) begin
        comp_drop = 1'b1;
        comp_cause[CauseOverflow] = 1'b1;
      end else if (rec_error_q[comp_beam][comp_rec]) begin
        comp_drop = 1'b1;
        comp_cause[CauseBresp] = 1'b1;
      end else if (!publish_ok_i || (rec_epoch_q[comp_beam][comp_rec] != epoch_i) ||
                   rec_cut_q[comp_beam][comp_rec]) begin
        comp_drop = 1'b1;
        comp_cause[CauseHalted] = 1'b1;
      end else begin
        comp_publish = 1'b1;
      end
      comp_return = comp_drop && publish_ok_i && (rec_epoch_q[comp_beam][comp_rec] == epoch_i) &&
          !rec_cut_q[comp_beam][comp_rec];
    end
  end

  // Pool and event outputs
  assign pool_pop_o = start_take || start_handback;
  assign pool_return_o = comp_return;
  assign pool_buffer_o = rec_buffer_q[comp_beam][comp_rec];
  assign publish_o = comp_publish || comp_handback;
  assign publish_beam_o = comp_beam;
  assign publish_epoch_o = rec_epoch_q[comp_beam][comp_rec];
  assign handback_o = comp_handback;
  assign drop_o = start_drop || comp_drop;
  assign drop_cause_o = start_cause | comp_cause;
  assign drop_beam_o = start_drop ? start_beam : comp_beam;
  // The held sum lags the pool by a cycle, so add the record opened in the last one
  assign held_o = held_q + HeldWidth'(open_q);
  assign cut_o = cut_q;

  // Consume staged samples
  always_comb begin
    for (int beam = 0; beam < NumBeams; beam++) begin
      consume[beam] = stage_valid_q[beam] &&
          (!stage_q[beam].first || (start_any && (start_beam == BeamWidth'(beam))));
      consume_take[beam] = consume[beam] && stage_q[beam].first && start_take;
      consume_open[beam] = consume[beam] && stage_q[beam].first && pool_pop_o;
    end
  end

  // Pick the lowest beam with a beat to write
  always_comb begin
    write_any  = 1'b0;
    write_beam = '0;
    for (int beam = NumBeams - 1; beam >= 0; beam--) begin
      if (pend_q[beam]) begin
        write_any  = 1'b1;
        write_beam = BeamWidth'(beam);
      end
    end
    write_occupancy = write_ptr_q[write_beam] - read_ptr_i[write_beam];
    write_overflow = write_any && pend_write_q[write_beam] && !cut_i &&
        (write_occupancy == PtrWidth'(QueueBeats));

    // Cut an overflowing line back to its issued beats
    cut_ptr = rx_is_issue[write_beam] ? issue_ptr_next[write_beam] : rx_start_q[write_beam];
    cut_beats = rx_is_issue[write_beam] ? issue_beats_next[write_beam] : '0;
  end

  // Next write pointer of every beam
  always_comb begin
    for (int beam = 0; beam < NumBeams; beam++) begin
      write_ptr_next[beam] = write_ptr_q[beam];
      if (cut_i) begin
        write_ptr_next[beam] = issue_ptr_q[beam];
      end else if (write_any && (write_beam == BeamWidth'(beam))) begin
        if (write_overflow) begin
          write_ptr_next[beam] = cut_ptr;
        end else if (ram_we_o) begin
          write_ptr_next[beam] = write_ptr_q[beam] + 1'b1;
        end
      end
    end
  end

  assign ram_we_o = write_any && pend_write_q[write_beam] && !write_overflow && !cut_i;
  assign ram_waddr_o = RamAddrWidth'(write_beam) * RamAddrWidth'(QueueBeats) +
      RamAddrWidth'(write_ptr_q[write_beam][QueueWidth-1:0]);
  assign ram_wdata_o = pack_q[write_beam];

  // Size the next burst of every beam
  always_comb begin
    for (int beam = 0; beam < NumBeams; beam++) begin
      logic [RecWidth-1:0] issue;
      issue = rec_index(issue_q[beam]);
      advance[beam] = (issue_q[beam] != tail_q[beam]) && rec_ended_q[beam][issue] &&
          (rec_beats_q[beam][issue] == issue_beats_q[beam]);
      burst_max[beam] = beats_to_boundary(cand_addr_q[beam][11:4]);
      if (cand_avail_q[beam] < LineBeatWidth'(burst_max[beam])) begin
        burst_beats[beam] = 5'(cand_avail_q[beam]);
      end else begin
        burst_beats[beam] = burst_max[beam];
      end
      burst_valid_o[beam] = cand_live_q[beam] && cand_fresh_q[beam] && !cut_i &&
          (cand_ended_q[beam] ? (cand_avail_q[beam] != '0) :
           (cand_avail_q[beam] >= LineBeatWidth'(burst_max[beam])));
      burst_addr_o[beam] = cand_addr_q[beam];
      burst_len_o[beam] = 4'(burst_beats[beam] - 5'd1);
      burst_rec_o[beam] = cand_rec_q[beam];
    end
  end

  // Beats issued up to the end of this cycle
  always_comb begin
    for (int beam = 0; beam < NumBeams; beam++) begin
      issue_beats_next[beam] = issue_beats_q[beam];
      issue_ptr_next[beam]   = issue_ptr_q[beam];
      if (burst_take_i[beam]) begin
        issue_beats_next[beam] = issue_beats_q[beam] + LineBeatWidth'(burst_beats[beam]);
        issue_ptr_next[beam]   = issue_ptr_q[beam] + PtrWidth'(burst_beats[beam]);
      end
      rx_is_issue[beam] = (issue_q[beam] != tail_q[beam]) &&
          (issue_rec[beam] == rec_index(tail_q[beam] - 1'b1));
    end
  end

  // Place the staged sample in its line
  always_comb begin
    for (int beam = 0; beam < NumBeams; beam++) begin
      sample_index[beam] = consume_open[beam] ? '0 : rx_samples_q[beam];
      sample_limit[beam] = consume_open[beam] ? stage_q[beam].tag.count : rx_limit_q[beam];
      sample_iq[beam] = consume_open[beam] ? (stage_q[beam].tag.format == szb_pkg::FmtIq) :
          rx_iq_q[beam];
      sample_in_range[beam] = sample_index[beam] < sample_limit[beam];
      sample_lane[beam] = sample_iq[beam] ? {1'b0, sample_index[beam][1:0]} :
          sample_index[beam][2:0];
      sample_beat_end[beam] = sample_iq[beam] ? (sample_index[beam][1:0] == 2'd3) :
          (sample_index[beam][2:0] == 3'd7);
      sample_keep[beam] = consume[beam] && (consume_open[beam] ||
          ((rx_active_q[beam] || rx_handback_q[beam]) && !stage_q[beam].first));
      sample_handback[beam] = consume_open[beam] ? start_handback : rx_handback_q[beam];
      sample_pack[beam] = sample_keep[beam] && !sample_handback[beam];
      handback_end[beam] = sample_keep[beam] && sample_handback[beam] && stage_q[beam].last;
      rx_rec[beam] = rec_index(tail_q[beam] - 1'b1);
      tail_rec[beam] = rec_index(tail_q[beam]);
      issue_rec[beam] = rec_index(issue_q[beam]);
      for (int rec = 0; rec < RecDepth; rec++) begin
        out_inc[beam][rec] = burst_take_i[beam] && (cand_rec_q[beam] == RecWidth'(rec));
        out_dec[beam][rec] = resp_valid_i && (resp_beam_i == BeamWidth'(beam)) &&
            (resp_rec_i == RecWidth'(rec));
      end
    end
  end

  // Stage incoming samples
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      for (int beam = 0; beam < NumBeams; beam++) begin
        if (beam_i[beam].valid) begin
          stage_valid_q[beam] <= 1'b1;
        end else if (consume[beam]) begin
          stage_valid_q[beam] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int beam = 0; beam < NumBeams; beam++) begin
      if (beam_i[beam].valid) begin
        stage_q[beam] <= beam_i[beam];
        stage_need_q[beam] <= line_beats(
            beam_i[beam].tag.count, beam_i[beam].tag.format == szb_pkg::FmtIq
        );
      end
    end
  end

  // Pack samples and track each beam's line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_active_q   <= '0;
      rx_handback_q <= '0;
      rx_discard_q  <= '0;
      rx_iq_q       <= '0;
      rx_samples_q  <= '0;
      rx_limit_q    <= '0;
      pend_q        <= '0;
      pend_write_q  <= '0;
      pend_final_q  <= '0;
      write_ptr_q   <= '0;
      rx_start_q    <= '0;
      issue_ptr_q   <= '0;
    end else begin
      for (int beam = 0; beam < NumBeams; beam++) begin
        write_ptr_q[beam] <= write_ptr_next[beam];
        issue_ptr_q[beam] <= issue_ptr_next[beam];

        // Retire the written beat
        if (write_any && (write_beam == BeamWidth'(beam))) begin
          pend_q[beam] <= 1'b0;
          if (write_overflow && !pend_final_q[beam]) begin
            rx_active_q[beam]  <= 1'b0;
            rx_discard_q[beam] <= 1'b1;
          end
        end

        // Open or refuse a line
        if (consume[beam] && stage_q[beam].first) begin
          rx_active_q[beam]   <= start_take && !stage_q[beam].last;
          rx_handback_q[beam] <= start_handback && !stage_q[beam].last;
          rx_discard_q[beam]  <= !pool_pop_o && !stage_q[beam].last;
          rx_iq_q[beam]       <= sample_iq[beam];
          rx_limit_q[beam]    <= sample_limit[beam];
          rx_samples_q[beam]  <= '0;
        end
        if (consume_take[beam]) begin
          rx_start_q[beam] <= write_ptr_next[beam];
        end

        // Count the samples of an open line, and pack them unless its buffer goes back
        if (sample_keep[beam] && sample_in_range[beam]) begin
          rx_samples_q[beam] <= sample_index[beam] + 1'b1;
        end
        if (handback_end[beam]) begin
          rx_handback_q[beam] <= 1'b0;
        end
        if (sample_pack[beam]) begin
          if (stage_q[beam].last) begin
            rx_active_q[beam]  <= 1'b0;
            pend_q[beam]       <= 1'b1;
            pend_final_q[beam] <= 1'b1;
            pend_write_q[beam] <= sample_in_range[beam] || (sample_lane[beam] != 3'd0);
          end else if (sample_in_range[beam] && sample_beat_end[beam]) begin
            pend_q[beam]       <= 1'b1;
            pend_final_q[beam] <= 1'b0;
            pend_write_q[beam] <= 1'b1;
          end
        end

        // Skip the rest of a refused line
        if (consume[beam] && !stage_q[beam].first && rx_discard_q[beam] && stage_q[beam].last) begin
          rx_discard_q[beam] <= 1'b0;
        end

        // Cut the open line and drop its unwritten beat
        if (cut_i) begin
          pend_q[beam] <= 1'b0;
          if (rx_active_q[beam]) begin
            rx_active_q[beam]  <= 1'b0;
            rx_discard_q[beam] <= !(consume[beam] && stage_q[beam].last);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int beam = 0; beam < NumBeams; beam++) begin
      if (sample_pack[beam] && sample_in_range[beam]) begin
        pack_q[beam] <=
            pack_sample(pack_q[beam], stage_q[beam].data, sample_lane[beam], sample_iq[beam]);
      end
    end
  end

  // Record control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      issue_q <= '0;
      issue_beats_q <= '0;
      for (int beam = 0; beam < NumBeams; beam++) begin
        for (int rec = 0; rec < RecDepth; rec++) begin
          rec_beats_q[beam][rec]    <= '0;
          rec_out_q[beam][rec]      <= '0;
          rec_epoch_q[beam][rec]    <= 1'b0;
          rec_ended_q[beam][rec]    <= 1'b0;
          rec_overflow_q[beam][rec] <= 1'b0;
          rec_error_q[beam][rec]    <= 1'b0;
          rec_queued_q[beam][rec]   <= 1'b0;
          rec_handback_q[beam][rec] <= 1'b0;
          rec_cut_q[beam][rec]      <= 1'b0;
        end
      end
    end else begin
      for (int beam = 0; beam < NumBeams; beam++) begin
        // Open a record
        if (consume_open[beam]) begin
          rec_beats_q[beam][tail_rec[beam]]    <= '0;
          rec_out_q[beam][tail_rec[beam]]      <= '0;
          rec_epoch_q[beam][tail_rec[beam]]    <= epoch_i;
          rec_ended_q[beam][tail_rec[beam]]    <= handback_end[beam];
          rec_overflow_q[beam][tail_rec[beam]] <= 1'b0;
          rec_error_q[beam][tail_rec[beam]]    <= 1'b0;
          rec_queued_q[beam][tail_rec[beam]]   <= 1'b0;
          rec_handback_q[beam][tail_rec[beam]] <= start_handback;
          rec_cut_q[beam][tail_rec[beam]]      <= 1'b0;
          tail_q[beam]                         <= tail_q[beam] + 1'b1;
        end

        // Close a record that writes no data
        if (handback_end[beam] && !consume_open[beam]) begin
          rec_ended_q[beam][rx_rec[beam]] <= 1'b1;
        end

        // Count written beats and close the record
        if (write_any && (write_beam == BeamWidth'(beam))) begin
          if (ram_we_o) begin
            rec_beats_q[beam][rx_rec[beam]] <= rec_beats_q[beam][rx_rec[beam]] + 1'b1;
          end
          if (write_overflow) begin
            rec_beats_q[beam][rx_rec[beam]]    <= cut_beats;
            rec_overflow_q[beam][rx_rec[beam]] <= 1'b1;
            rec_ended_q[beam][rx_rec[beam]]    <= 1'b1;
          end else if (pend_final_q[beam]) begin
            rec_ended_q[beam][rx_rec[beam]] <= 1'b1;
          end
        end

        // Issue bursts and move to the next record
        if (burst_take_i[beam]) begin
          issue_beats_q[beam] <= issue_beats_next[beam];
        end else if (advance[beam]) begin
          issue_q[beam] <= issue_q[beam] + 1'b1;
          issue_beats_q[beam] <= '0;
        end

        // Count outstanding bursts per record
        for (int rec = 0; rec < RecDepth; rec++) begin
          if (out_inc[beam][rec] && !out_dec[beam][rec]) begin
            rec_out_q[beam][rec] <= rec_out_q[beam][rec] + 1'b1;
          end else if (out_dec[beam][rec] && !out_inc[beam][rec]) begin
            rec_out_q[beam][rec] <= rec_out_q[beam][rec] - 1'b1;
          end
          if (out_dec[beam][rec] && resp_error_i) begin
            rec_error_q[beam][rec] <= 1'b1;
          end
        end

        // Cut every held line back to its issued beats. No burst is taken and no line
        // opens while the cut is applied, so the issue record's count is final.
        if (cut_i) begin
          for (int rec = 0; rec < RecDepth; rec++) begin
            logic [RecWidth-1:0] from_head;
            logic [RecWidth-1:0] from_issue;
            from_head  = RecWidth'(rec) - rec_index(head_q[beam]);
            from_issue = RecWidth'(rec) - issue_rec[beam];
            if (RecPtrWidth'(from_head) < (tail_q[beam] - head_q[beam])) begin
              rec_cut_q[beam][rec] <= 1'b1;
            end
            if (RecPtrWidth'(from_issue) < (tail_q[beam] - issue_q[beam])) begin
              rec_ended_q[beam][rec] <= 1'b1;
              rec_beats_q[beam][rec] <= (from_issue == '0) ? issue_beats_q[beam] : '0;
            end
          end
        end

        // Queue or retire the head
        if (publish_o && (comp_beam == BeamWidth'(beam))) begin
          rec_queued_q[beam][comp_rec] <= 1'b1;
        end
        if (((comp_drop || comp_discard) && (comp_beam == BeamWidth'(beam))) || release_i[beam])
        begin
          head_q[beam] <= head_q[beam] + 1'b1;
        end
      end
    end
  end

  // Record contents
  always_ff @(posedge clk_i) begin
    for (int beam = 0; beam < NumBeams; beam++) begin
      if (consume_open[beam]) begin
        rec_tag_q[beam][tail_rec[beam]]    <= stage_q[beam].tag;
        rec_buffer_q[beam][tail_rec[beam]] <= pool_head_i;
      end
      if (sample_keep[beam] && stage_q[beam].last) begin
        rec_flags_q[beam][consume_open[beam]?tail_rec[beam] : rx_rec[beam]] <= stage_q[beam].flags;
        rec_samples_q[beam][consume_open[beam] ? tail_rec[beam] : rx_rec[beam]] <=
            sample_in_range[beam] ? sample_index[beam] + 1'b1 : sample_index[beam];
      end
    end
  end

  // Burst candidates, one cycle behind the record state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_live_q  <= '0;
      cand_fresh_q <= '0;
      cand_ended_q <= '0;
      cand_avail_q <= '0;
      cand_rec_q   <= '0;
      held_q       <= '0;
      open_q       <= 1'b0;
      cut_q        <= 1'b0;
    end else begin
      for (int beam = 0; beam < NumBeams; beam++) begin
        // A cut line leaves a candidate sized from beats that are gone
        cand_live_q[beam] <= (issue_q[beam] != tail_q[beam]) && !advance[beam];
        cand_fresh_q[beam] <= !(burst_take_i[beam] || advance[beam] || cut_i ||
            (write_overflow && (write_beam == BeamWidth'(beam))));
        cand_ended_q[beam] <= rec_ended_q[beam][issue_rec[beam]];
        cand_avail_q[beam] <= rec_beats_q[beam][issue_rec[beam]] - issue_beats_q[beam];
        cand_rec_q[beam] <= issue_rec[beam];
      end
      held_q <= held_count(head_q, tail_q);
      open_q <= pool_pop_o;
      cut_q  <= cut_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int beam = 0; beam < NumBeams; beam++) begin
      cand_addr_q[beam] <= rec_buffer_q[beam][rec_index(issue_q[beam])].addr +
          AddrWidth'({issue_beats_q[beam], 4'b0000});
    end
  end

  // Sum the records held by every beam
  function automatic logic [HeldWidth-1:0] held_count(logic [NumBeams-1:0][RecPtrWidth-1:0] head,
                                                      logic [NumBeams-1:0][RecPtrWidth-1:0] tail);
    logic [  HeldWidth-1:0] sum;
    logic [RecPtrWidth-1:0] count;
    sum = '0;
    for (int beam = 0; beam < NumBeams; beam++) begin
      // Subtract at pointer width, because a wider cast would not wrap
      count = tail[beam] - head[beam];
      sum   = sum + HeldWidth'(count);
    end
    return sum;
  endfunction

  // Descriptor of a beam's head record
  always_comb begin
    logic [RecWidth-1:0] head;
    head = rec_index(head_q[desc_beam_i]);
    desc_o = '0;
    desc_o[AddrWidth-1:0] = rec_buffer_q[desc_beam_i][head].addr;
    desc_o[64+:32] = {13'b0, rec_beats_q[desc_beam_i][head], 4'b0000};
    desc_o[96+:32] = {27'b0, rec_tag_q[desc_beam_i][head].group_size};
    desc_o[128+:32] = rec_tag_q[desc_beam_i][head].firing;
    desc_o[160+:32] = rec_tag_q[desc_beam_i][head].frame;
    desc_o[192+:32] = {
      rec_tag_q[desc_beam_i][head].decim,
      rec_tag_q[desc_beam_i][head].format,
      rec_tag_q[desc_beam_i][head].rx_profile,
      1'b0,
      rec_tag_q[desc_beam_i][head].bank,
      rec_tag_q[desc_beam_i][head].beam,
      rec_tag_q[desc_beam_i][head].line
    };
    desc_o[224+:32] = {
      1'b1, 7'b0, rec_flags_q[desc_beam_i][head], rec_samples_q[desc_beam_i][head]
    };

    // Clear the group size of a buffer handed back, whose byte count is already zero
    if (rec_handback_q[desc_beam_i][head]) begin
      desc_o[96+:32] = '0;
    end
  end

  // Find records opened before the last restart. A restart waits for them, so that the
  // one-bit epoch never matches a record from two restarts ago.
  always_comb begin
    logic [RecWidth-1:0] offset;
    logic [RecPtrWidth-1:0] count;
    stale_o = 1'b0;
    for (int beam = 0; beam < NumBeams; beam++) begin
      count = tail_q[beam] - head_q[beam];
      for (int rec = 0; rec < RecDepth; rec++) begin
        offset = RecWidth'(rec) - rec_index(head_q[beam]);
        if ((RecPtrWidth'(offset) < count) && (rec_epoch_q[beam][rec] != epoch_i)) begin
          stale_o = 1'b1;
        end
      end
    end
  end

  // Activity
  always_comb begin
    busy_o = |stage_valid_q || |pend_q || |rx_active_q;
    for (int beam = 0; beam < NumBeams; beam++) begin
      busy_o = busy_o || (head_q[beam] != tail_q[beam]);
    end
  end

  // Reject a buffer that does not split into power-of-two queues
  if ((QueueBeats * NumBeams != Cfg.OutBufBeats) || ((1 << QueueWidth) != QueueBeats))
  begin : g_bad_split
    $error("output buffer must split into equal power-of-two queues");
  end

`ifndef SYNTHESIS
  // Shadow of the bank seen at the port with each accepted first sample
  logic [NumBeams-1:0] port_bank_q;
  logic shadow_bank_q[NumBeams][RecDepth];
  logic [NumBeams-1:0] line_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_bank_q <= '0;
      line_open_q <= '0;
    end else begin
      for (int beam = 0; beam < NumBeams; beam++) begin
        if (beam_i[beam].valid && beam_i[beam].first) begin
          port_bank_q[beam] <= beam_i[beam].tag.bank;
        end
        if (consume_open[beam]) begin
          shadow_bank_q[beam][rec_index(tail_q[beam])] <= port_bank_q[beam];
        end
        if (consume[beam] && stage_q[beam].first) begin
          line_open_q[beam] <= !stage_q[beam].last;
        end else if (consume[beam] && stage_q[beam].last) begin
          line_open_q[beam] <= 1'b0;
        end
      end
    end
  end

  for (genvar beam = 0; beam < NumBeams; beam++) begin : g_assert
    // One sample per beam at a time, beats leave before the next one
    a_stage_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        beam_i[beam].valid |-> !stage_valid_q[beam] || consume[beam]);
    a_pend_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        consume[beam] && pend_q[beam] |-> write_any && (write_beam == BeamWidth'(beam)));
    // A line starts only after the previous one ended
    a_first_after_last :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        consume[beam] && stage_q[beam].first |-> !line_open_q[beam]);
    // Queue occupancy never exceeds its share
    a_queue_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (write_ptr_q[beam] - read_ptr_i[beam]) <= PtrWidth'(QueueBeats));
    // Record FIFO and issue pointer order
    a_rec_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (tail_q[beam] - head_q[beam]) <= RecPtrWidth'(RecDepth));
    // Issued beats lie between the read and write pointers, and a cut keeps them
    a_issue_in_queue :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (issue_ptr_q[beam] - read_ptr_i[beam]) <= (write_ptr_q[beam] - read_ptr_i[beam]));
    a_cut_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_overflow && (write_beam == BeamWidth'(beam)) |->
        (cut_ptr - issue_ptr_next[beam]) <= (write_ptr_q[beam] - issue_ptr_next[beam]));
    a_issue_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (issue_q[beam] - head_q[beam]) <= (tail_q[beam] - head_q[beam]));
    a_take_fresh :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        burst_take_i[beam] |-> burst_valid_o[beam] && !advance[beam]);
    // A cut leaves no beat to issue
    a_cut_issued :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cut_q && (issue_q[beam] != tail_q[beam]) |->
        rec_ended_q[beam][issue_rec[beam]] &&
        (rec_beats_q[beam][issue_rec[beam]] == issue_beats_q[beam]));
    // A released head was queued for publication
    a_release_queued :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        release_i[beam] |-> rec_queued_q[beam][rec_index(
        head_q[beam]
    )] && (head_q[beam] != tail_q[beam]));
    a_one_pop :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(release_i[beam] && (comp_drop || comp_discard) && (comp_beam == BeamWidth'(beam))));
    // A record of a buffer handed back never writes data
    a_handback_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rec_handback_q[beam][rec_index(
        head_q[beam]
    )] && (head_q[beam] != tail_q[beam]) |-> (rec_beats_q[beam][rec_index(
        head_q[beam]
    )] == '0) && (rec_out_q[beam][rec_index(
        head_q[beam]
    )] == '0));
    a_handback_no_pack :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(rx_handback_q[beam] && (rx_active_q[beam] || rx_discard_q[beam])));
    // Publish a line only whole, with every beat written and answered OKAY
    a_publish_whole :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        comp_publish && (comp_beam == BeamWidth'(beam)) |->
        rec_ended_q[beam][comp_rec] && !rec_overflow_q[beam][comp_rec] &&
        !rec_error_q[beam][comp_rec] && (rec_out_q[beam][comp_rec] == '0) &&
        (rec_beats_q[beam][comp_rec] == line_beats(
        rec_samples_q[beam][comp_rec], rec_tag_q[beam][comp_rec].format == szb_pkg::FmtIq
    )));
    // Write back the bank of the line's first sample
    a_bank_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        desc_emit_i && (desc_beam_i == BeamWidth'(beam)) |->
        desc_o[192+18] == shadow_bank_q[beam][rec_index(
        head_q[beam]
    )]);
  end

  // The prefetch never sees fewer held records than there are
  a_held_covers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_o >= held_count(head_q, tail_q));

  // Every line event is exactly one of publish and drop
  a_event_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(comp_publish && comp_drop) && !(start_take && start_drop) && $onehot0(
      drop_cause_o
  ) && $onehot0(
      {comp_publish, comp_handback, comp_discard, comp_drop}
  ));

  // No line opens and no beat or burst is added while lines are cut
  a_cut_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cut_i |-> !pool_pop_o && !ram_we_o && (burst_valid_o == '0));

  // A line cut before a restart or at a halt is never published or handed back
  a_cut_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      comp_any && rec_cut_q[comp_beam][comp_rec] |-> !comp_publish && !comp_handback &&
      !comp_return);

  // A buffer goes back to the host only from a line refused for its size
  a_handback_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_handback |-> start_drop && start_cause[CauseSize]);
`endif

endmodule
