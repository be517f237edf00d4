// Compounding of one beam

module szb_cmp_beam #(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  szb_pkg::szb_beam_t beam_i,
    input  logic               cut_i,
    output szb_pkg::szb_beam_t beam_o,
    output logic               drop_o,
    output logic               sat_o
);

  import szb_pkg::*;

  localparam int unsigned AddrWidth = (Cfg.AccDepth > 1) ? $clog2(Cfg.AccDepth) : 1;
  localparam int unsigned HalfWidth = RfWidth;
  localparam int unsigned RoundWidth = AccWidth + 1;
  localparam int unsigned PendingWidth = 2;
  localparam int unsigned GapWidth = $clog2(SlotsPerFrame);
  localparam int unsigned Latency = 7;

  // Handling of one line, chosen at its first sample
  typedef enum logic [2:0] {
    ModeIdle    = 3'd0,
    ModePass    = 3'd1,
    ModeFirst   = 3'd2,
    ModeMiddle  = 3'd3,
    ModeLast    = 3'd4,
    ModeDiscard = 3'd5
  } mode_e;

  // One sample in the pipeline
  typedef struct packed {
    logic                  valid;
    logic                  first;
    logic                  last;
    mode_e                 mode;
    logic [DepthWidth-1:0] index;
    logic [WordWidth-1:0]  data;
  } step_t;

  // Input stage
  szb_beam_t in_q;
  logic cut_q;

  // Group and line state
  logic open_q;
  logic [GroupSizeWidth-1:0] size_q;
  szb_flags_t group_flags_q;
  mode_e mode_q;
  logic [DepthWidth-1:0] index_q;
  szb_tag_t line_tag_q;
  szb_flags_t line_flags_q;
  logic [ShiftWidth-1:0] line_shift_q;
  logic line_iq_q;
  logic [PendingWidth-1:0] pending_q;
  logic drop_q;

  // Pipeline
  step_t decode_q;
  step_t read_q;
  step_t add_q;
  step_t sum_q;
  // The sample index is not needed after the write
  /* verilator lint_off UNUSEDSIGNAL */
  step_t round_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [AccWidth-1:0] acc_q[2];
  logic signed [AccWidth-1:0] sum_value_q[2];
  logic signed [RoundWidth-1:0] round_value_q[2];
  logic line_sat_q;
  szb_beam_t beam_q;
  logic sat_q;

  // Register the input
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q  <= '0;
      cut_q <= 1'b0;
    end else begin
      in_q  <= beam_i;
      cut_q <= cut_i;
    end
  end

  // Decide the line at its first sample
  logic start;
  logic open_now;
  logic cut_drop;
  logic start_drop;
  logic orphan;
  logic unclosed;
  mode_e start_mode;
  mode_e sample_mode;
  logic open_next;
  logic [GroupSizeWidth-1:0] size_next;
  szb_flags_t flags_base;
  logic [DepthWidth-1:0] sample_index;

  assign start = in_q.valid && in_q.first;
  assign open_now = open_q && !cut_q;
  assign cut_drop = cut_q && open_q;

  always_comb begin
    start_mode = ModeIdle;
    open_next = open_now;
    size_next = size_q;
    start_drop = 1'b0;
    orphan = 1'b0;
    unclosed = 1'b0;
    if (start) begin
      unique case (in_q.tag.cpos)
        PosSingle: begin
          start_mode = ModePass;
          start_drop = open_now;
          unclosed   = open_now;
          open_next  = 1'b0;
        end
        PosFirst: begin
          start_mode = ModeFirst;
          start_drop = open_now;
          unclosed   = open_now;
          open_next  = 1'b1;
          size_next  = GroupSizeWidth'(1);
        end
        PosMiddle: begin
          if (open_now) begin
            start_mode = ModeMiddle;
            size_next  = size_q + 1'b1;
          end else begin
            start_mode = ModeDiscard;
            start_drop = 1'b1;
            orphan = 1'b1;
          end
        end
        default: begin
          if (open_now) begin
            start_mode = ModeLast;
            size_next  = size_q + 1'b1;
            open_next  = 1'b0;
          end else begin
            start_mode = ModeDiscard;
            start_drop = 1'b1;
            orphan = 1'b1;
          end
        end
      endcase
    end
  end

  assign sample_mode  = start ? start_mode : mode_q;
  assign sample_index = start ? '0 : index_q;
  assign flags_base   = (start && (start_mode == ModeFirst)) ? '0 : group_flags_q;

  // Track the group and the line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      size_q <= '0;
      group_flags_q <= '0;
      mode_q <= ModeIdle;
      index_q <= '0;
      line_tag_q <= '0;
      line_flags_q <= '0;
      line_shift_q <= '0;
      line_iq_q <= 1'b0;
    end else begin
      open_q <= open_next;
      size_q <= size_next;
      if (start && (start_mode == ModeFirst)) begin
        group_flags_q <= '0;
      end
      if (in_q.valid) begin
        mode_q  <= in_q.last ? ModeIdle : sample_mode;
        index_q <= sample_index + 1'b1;
        if (in_q.last && (sample_mode == ModeFirst || sample_mode == ModeMiddle)) begin
          group_flags_q <= flags_base | in_q.flags;
        end
        if (in_q.last) begin
          line_flags_q <= (sample_mode == ModeLast) ? (flags_base | in_q.flags) : in_q.flags;
        end
      end
      if (start) begin
        line_tag_q <= in_q.tag;
        line_tag_q.group_size <= (start_mode == ModeLast) ? size_next : GroupSizeWidth'(1);
        line_shift_q <= in_q.tag.shift;
        line_iq_q <= (in_q.tag.format == FmtIq);
      end
    end
  end

  // Count drops, at most one pulse per cycle
  logic [PendingWidth:0] pending_total;

  assign pending_total = (PendingWidth + 1)'(pending_q) + (PendingWidth + 1)'(cut_drop) +
      (PendingWidth + 1)'(start_drop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      drop_q <= 1'b0;
    end else begin
      drop_q <= (pending_total != '0);
      pending_q <= (pending_total != '0) ? PendingWidth'(pending_total - 1'b1) : '0;
    end
  end

  // Carry the samples through the pipeline
  step_t decode_next;

  always_comb begin
    decode_next.valid = in_q.valid && (sample_mode != ModeIdle);
    decode_next.first = in_q.first;
    decode_next.last  = in_q.last;
    decode_next.mode  = sample_mode;
    decode_next.index = sample_index;
    decode_next.data  = in_q.data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_q <= '0;
      read_q   <= '0;
      add_q    <= '0;
      sum_q    <= '0;
      round_q  <= '0;
    end else begin
      decode_q <= decode_next;
      read_q   <= decode_q;
      add_q    <= read_q;
      sum_q    <= add_q;
      round_q  <= sum_q;
    end
  end

  // Read the accumulator two cycles after arrival and write it back three cycles later.
  // Samples of a beam are a frame apart, so the two never meet on the one port.
  logic read_req;
  logic write_req;
  logic ram_req;
  logic [AddrWidth-1:0] ram_addr;
  logic [2*AccWidth-1:0] ram_wdata;
  logic [2*AccWidth-1:0] ram_rdata;

  assign read_req  = decode_q.valid && (decode_q.mode == ModeMiddle || decode_q.mode == ModeLast);
  assign write_req = sum_q.valid && (sum_q.mode == ModeFirst || sum_q.mode == ModeMiddle);
  assign ram_req   = read_req || write_req;
  assign ram_addr  = write_req ? AddrWidth'(sum_q.index) : AddrWidth'(decode_q.index);
  assign ram_wdata = {sum_value_q[1], sum_value_q[0]};

  szb_ram_1p #(
      .Depth(Cfg.AccDepth),
      .Width(2 * AccWidth)
  ) u_acc (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (write_req),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Take the accumulator of a middle or last line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '{default: '0};
    end else if (read_q.valid) begin
      for (int half = 0; half < 2; half++) begin
        acc_q[half] <= (read_q.mode == ModeMiddle || read_q.mode == ModeLast) ?
            ram_rdata[half*AccWidth+:AccWidth] : '0;
      end
    end
  end

  // Add the sample, I in the low half and Q in the high half
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_value_q <= '{default: '0};
    end else if (add_q.valid) begin
      for (int half = 0; half < 2; half++) begin
        sum_value_q[half] <= acc_q[half] +
            AccWidth'(signed'(add_q.data[half*HalfWidth+:HalfWidth]));
      end
    end
  end

  // Add half of the divisor, so the shift rounds half up
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_value_q <= '{default: '0};
    end else if (sum_q.valid) begin
      for (int half = 0; half < 2; half++) begin
        round_value_q[half] <= RoundWidth'(sum_value_q[half]) +
            ((line_shift_q == '0) ? '0 : RoundWidth'(1) <<< (line_shift_q - 1'b1));
      end
    end
  end

  // Shift and saturate each half
  logic signed [RoundWidth-1:0] shifted[2];
  logic [1:0] clipped;
  logic [HalfWidth-1:0] clamped[2];
  logic emit;
  logic sample_sat;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      shifted[half] = round_value_q[half] >>> line_shift_q;
      clipped[half] = (shifted[half][RoundWidth-1:HalfWidth-1] != '0) &&
          (shifted[half][RoundWidth-1:HalfWidth-1] != '1);
      if (!clipped[half]) begin
        clamped[half] = shifted[half][HalfWidth-1:0];
      end else if (shifted[half][RoundWidth-1]) begin
        clamped[half] = {1'b1, {(HalfWidth - 1) {1'b0}}};
      end else begin
        clamped[half] = {1'b0, {(HalfWidth - 1) {1'b1}}};
      end
    end
  end

  // RF lines write only the low half, so only its clip counts
  assign emit = round_q.valid && (round_q.mode == ModePass || round_q.mode == ModeLast);
  assign sample_sat = round_q.valid && (round_q.mode == ModeLast) &&
      (clipped[0] || (line_iq_q && clipped[1]));

  // Drive the compound or passed sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beam_q <= '0;
      sat_q <= 1'b0;
      line_sat_q <= 1'b0;
    end else begin
      beam_q.valid <= emit;
      sat_q <= sample_sat;
      if (emit) begin
        beam_q.first <= round_q.first;
        beam_q.last  <= round_q.last;
        if (round_q.first) begin
          beam_q.tag <= line_tag_q;
        end
        if (round_q.mode == ModePass) begin
          beam_q.data  <= round_q.data;
          beam_q.flags <= round_q.last ? line_flags_q : '0;
        end else begin
          beam_q.data  <= {clamped[1], clamped[0]};
          beam_q.flags <= '0;
          if (round_q.last) begin
            beam_q.flags <= line_flags_q;
            beam_q.flags.cmp_sat <= line_flags_q.cmp_sat || sample_sat ||
                (!round_q.first && line_sat_q);
          end
        end
        line_sat_q <= sample_sat || (!round_q.first && line_sat_q);
      end
    end
  end

  assign beam_o = beam_q;
  assign drop_o = drop_q;
  assign sat_o  = sat_q;

`ifndef SYNTHESIS
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */

  // Samples arrive at most once per frame
  logic [GapWidth-1:0] gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) gap_q <= GapWidth'(SlotsPerFrame - 1);
    else if (in_q.valid) gap_q <= '0;
    else if (gap_q != GapWidth'(SlotsPerFrame - 1)) gap_q <= gap_q + 1'b1;
  end

  a_frame_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_q.valid |-> gap_q == GapWidth'(SlotsPerFrame - 1));

  // A line starts after the previous one ended
  a_line_framed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_q.valid |-> in_q.first == (mode_q == ModeIdle));

  // The sequencer's cuts keep the group order: a single or first line finds no open
  // group, and a middle or last line finds one
  c_unclosed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) unclosed);

  c_orphan :
  cover property (@(posedge clk_i) disable iff (!rst_ni) orphan);

  // The unit test feeds both cases on purpose, so it builds with SZB_CMP_ORDER_EXPECTED
  // and counts them instead
`ifndef SZB_CMP_ORDER_EXPECTED
  a_group_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !unclosed);

  a_group_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !orphan);
`endif

  // A group is first, middles and last, at most GroupMax lines
  a_group_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_q |-> size_q >= GroupSizeWidth'(1) && size_q <= GroupSizeWidth'(GroupMax));

  a_group_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_mode == ModeMiddle || start_mode == ModeLast |-> size_q < GroupSizeWidth'(GroupMax));

  // A cut comes at a firing boundary, between lines
  a_cut_between_lines :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_q |-> mode_q == ModeIdle);

  // Every line of a group has the bank of its first line
  logic group_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) group_bank_q <= 1'b0;
    else if (start && start_mode == ModeFirst) group_bank_q <= in_q.tag.bank;
  end

  a_group_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_mode == ModeMiddle || start_mode == ModeLast |-> in_q.tag.bank == group_bank_q);

  // One accumulator read and one write per sample, on distinct cycles, each at most
  // once per frame, within the accumulator depth
  logic [GapWidth-1:0] read_gap_q;
  logic [GapWidth-1:0] write_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_gap_q  <= GapWidth'(SlotsPerFrame - 1);
      write_gap_q <= GapWidth'(SlotsPerFrame - 1);
    end else begin
      if (read_req) read_gap_q <= '0;
      else if (read_gap_q != GapWidth'(SlotsPerFrame - 1)) read_gap_q <= read_gap_q + 1'b1;
      if (write_req) write_gap_q <= '0;
      else if (write_gap_q != GapWidth'(SlotsPerFrame - 1)) write_gap_q <= write_gap_q + 1'b1;
    end
  end

  a_port_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read_req && write_req));

  a_read_per_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_req |-> read_gap_q == GapWidth'(SlotsPerFrame - 1));

  a_write_per_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_req |-> write_gap_q == GapWidth'(SlotsPerFrame - 1));

  a_write_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_req && decode_q.mode == ModeMiddle |-> ##3 write_req);

  a_read_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_req |-> 32'(decode_q.index) < Cfg.AccDepth);

  a_write_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_req |-> 32'(sum_q.index) < Cfg.AccDepth);

  // Every sample leaves after the same latency, and an emitted line keeps one bank
  a_fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beam_q.valid |-> $past(
      beam_i.valid, Latency
  ));

  logic out_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_bank_q <= 1'b0;
    else if (beam_q.valid && beam_q.first) out_bank_q <= beam_q.tag.bank;
  end

  a_out_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beam_q.valid && !beam_q.first |-> beam_q.tag.bank == out_bank_q);

  // The drop backlog never overflows
  a_pending_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending_total < (PendingWidth + 1)'(1 << PendingWidth));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
