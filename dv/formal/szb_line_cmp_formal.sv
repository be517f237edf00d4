// Compound group proof harness

module szb_line_cmp_formal
  import szb_pkg::*;
#(
    parameter int unsigned NumBeams = 2,
    parameter int unsigned AccDepth = 2
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input szb_beam_t [NumBeams-1:0] beam_i,
    input logic                     group_cut_i
);

  localparam szb_cfg_t Cfg = '{
      NumChannels: 16,
      NumLanes: 2,
      NumBeams: NumBeams,
      RingDepth: 1024,
      NumTxProfiles: 16,
      NumRxProfiles: 16,
      ImageWords: 4096,
      ListDepth: 16,
      AxiAddrWidth: 40,
      AxiDataWidth: 128,
      AxiIdWidth: 4,
      OutBufBeats: 16,
      ApbAddrWidth: 18,
      AccDepth: AccDepth
  };
  localparam int unsigned Latency = 7;
  localparam int unsigned DebtWidth = 3;
  localparam int unsigned QuietWidth = 2;

  szb_beam_t [NumBeams-1:0] beam_o;
  logic [NumBeams-1:0] drop_o;
  logic [NumBeams-1:0] sat_o;

  szb_cmp #(
      .Cfg(Cfg)
  ) u_cmp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .beam_i     (beam_i),
      .group_cut_i(group_cut_i),
      .beam_o     (beam_o),
      .drop_o     (drop_o),
      .sat_o      (sat_o)
  );

  // Start in reset, for the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb assume (rst_ni == started_q);

  // Frame each beam's lines
  // A beam's samples come at most once per frame, and a line starts after the last one
  // ended (Internal interfaces, Demodulator to DMA). The sequencer cuts a group only at a
  // firing boundary, when the group's latest line has passed (Coherent compounding, Cuts
  // and the swap mode).
  logic [NumBeams-1:0] in_open_q;

  szb_formal_line_frame #(
      .NumBeams (NumBeams),
      .SampleGap(SlotsPerFrame)
  ) u_frame (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .beam_i(beam_i),
      .open_o(in_open_q)
  );

  always_comb begin
    for (int beam = 0; beam < NumBeams; beam++) begin
      if (rst_ni && group_cut_i) assume (!in_open_q[beam]);
    end
  end

  // A published sample, its position and bank, delayed by the unit's latency
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic bank;
    logic mixed;
  } ref_sample_t;

  ref_sample_t [NumBeams-1:0][Latency-1:0] ref_pipe_q;

  // Reference of the compounding rules, per beam, applied at the input: the cut of a
  // boundary first, then the line that starts in the same cycle
  logic [NumBeams-1:0] ref_open_q;
  logic [NumBeams-1:0] ref_bank_q;
  logic [NumBeams-1:0] ref_mixed_q;
  logic [NumBeams-1:0] ref_publish_q;
  logic [NumBeams-1:0] ref_line_bank_q;
  logic [NumBeams-1:0] ref_open_now;
  logic [NumBeams-1:0] ref_start;
  logic [NumBeams-1:0] ref_publish;
  logic [NumBeams-1:0] ref_line_bank;
  logic [NumBeams-1:0] ref_mixed;
  logic [NumBeams-1:0][1:0] ref_events;

  always_comb begin
    for (int beam = 0; beam < NumBeams; beam++) begin
      szb_cpos_e cpos;
      cpos = beam_i[beam].tag.cpos;
      ref_open_now[beam] = ref_open_q[beam] && !group_cut_i;
      ref_start[beam] = beam_i[beam].valid && beam_i[beam].first;
      ref_events[beam] = 2'(group_cut_i && ref_open_q[beam]);
      if (ref_start[beam]) begin
        if ((cpos == PosSingle || cpos == PosFirst) && ref_open_now[beam]) begin
          ref_events[beam] = ref_events[beam] + 2'd1;
        end
        if ((cpos == PosMiddle || cpos == PosLast) && !ref_open_now[beam]) begin
          ref_events[beam] = ref_events[beam] + 2'd1;
        end
      end
      ref_publish[beam] = ref_start[beam] ? (cpos == PosSingle ||
          (cpos == PosLast && ref_open_now[beam])) : ref_publish_q[beam];
      ref_line_bank[beam] = ref_start[beam] ? beam_i[beam].tag.bank : ref_line_bank_q[beam];
      ref_mixed[beam] = ref_start[beam] ? (cpos == PosLast && (ref_mixed_q[beam] ||
          beam_i[beam].tag.bank != ref_bank_q[beam])) : ref_pipe_q[beam][0].mixed;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_open_q <= '0;
      ref_bank_q <= '0;
      ref_mixed_q <= '0;
      ref_publish_q <= '0;
      ref_line_bank_q <= '0;
    end else begin
      for (int beam = 0; beam < NumBeams; beam++) begin
        ref_open_q[beam] <= ref_open_now[beam];
        ref_publish_q[beam] <= ref_publish[beam];
        ref_line_bank_q[beam] <= ref_line_bank[beam];
        if (ref_start[beam]) begin
          unique case (beam_i[beam].tag.cpos)
            PosSingle: ref_open_q[beam] <= 1'b0;
            PosFirst: begin
              ref_open_q[beam]  <= 1'b1;
              ref_bank_q[beam]  <= beam_i[beam].tag.bank;
              ref_mixed_q[beam] <= 1'b0;
            end
            PosMiddle: begin
              if (ref_open_now[beam] && beam_i[beam].tag.bank != ref_bank_q[beam]) begin
                ref_mixed_q[beam] <= 1'b1;
              end
            end
            default:   ref_open_q[beam] <= 1'b0;
          endcase
        end
      end
    end
  end

  // The bank of a beam's lines changes only where no group is open, because a swap at a
  // boundary inside a group cuts it there (Coherent compounding, Cuts and the swap mode)
  logic [NumBeams-1:0] seen_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_bank_q <= '0;
    end else begin
      for (int beam = 0; beam < NumBeams; beam++) begin
        if (ref_start[beam]) seen_bank_q[beam] <= beam_i[beam].tag.bank;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int beam = 0; beam < NumBeams; beam++) begin
        if (ref_start[beam] && ref_open_now[beam]) begin
          assume (beam_i[beam].tag.bank == seen_bank_q[beam]);
        end
      end
    end
  end

  // Delay the reference by the unit's latency
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_pipe_q <= '0;
    end else begin
      for (int beam = 0; beam < NumBeams; beam++) begin
        ref_pipe_q[beam][0] <= '{
            valid: beam_i[beam].valid && ref_publish[beam],
            first: beam_i[beam].first,
            last: beam_i[beam].last,
            bank: ref_line_bank[beam],
            mixed: ref_mixed[beam]
        };
        for (int stage = 1; stage < Latency; stage++) begin
          ref_pipe_q[beam][stage] <= ref_pipe_q[beam][stage-1];
        end
      end
    end
  end

  // Count the drops owed and paid, and the cycles since the last owed one
  logic [NumBeams-1:0][ DebtWidth-1:0] debt_q;
  logic [NumBeams-1:0][QuietWidth-1:0] quiet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      debt_q  <= '0;
      quiet_q <= '1;
    end else begin
      for (int beam = 0; beam < NumBeams; beam++) begin
        debt_q[beam] <= debt_q[beam] + DebtWidth'(ref_events[beam]) - DebtWidth'(drop_o[beam]);
        if (ref_events[beam] != '0) quiet_q[beam] <= '0;
        else if (quiet_q[beam] != '1) quiet_q[beam] <= quiet_q[beam] + 1'b1;
      end
    end
  end

  // Remember a cut that owes a count for two cycles, for the cover statement
  logic [NumBeams-1:0][1:0] cut_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_owed_q <= '0;
    end else begin
      for (int beam = 0; beam < NumBeams; beam++) begin
        cut_owed_q[beam] <= {cut_owed_q[beam][0], group_cut_i && ref_open_q[beam]};
      end
    end
  end

  for (genvar beam = 0; beam < NumBeams; beam++) begin : g_beam
    ref_sample_t expect_out;
    assign expect_out = ref_pipe_q[beam][Latency-1];

`ifndef LINE_BANK
    // Property 6 at the compounding unit: every sample of a published line, single or
    // compound, leaves after the fixed latency with its position, and no other sample
    // leaves, so a line is published whole. Every cut group and discarded line is
    // counted once per beam, within three cycles.
    a_published_whole :
    assert property (@(posedge clk_i) !rst_ni || (beam_o[beam].valid == expect_out.valid &&
        (!expect_out.valid || (beam_o[beam].first == expect_out.first &&
        beam_o[beam].last == expect_out.last))));

    a_counted_once :
    assert property (@(posedge clk_i) !rst_ni || !drop_o[beam] || debt_q[beam] != '0);

    a_counted :
    assert property (@(posedge clk_i) !rst_ni || quiet_q[beam] != '1 || debt_q[beam] == '0);

    // Reach a compound line's last sample, a cut group's count and a discarded line
    c_compound :
    cover property (@(posedge clk_i) rst_ni && beam_o[beam].valid && beam_o[beam].last &&
        beam_o[beam].tag.group_size == 5'd3);

    c_cut_counted :
    cover property (@(posedge clk_i) rst_ni && drop_o[beam] && cut_owed_q[beam][1]);

    c_two_drops :
    cover property (@(posedge clk_i) rst_ni && drop_o[beam] && debt_q[beam] == 3'd2);
`else
    // Property 2 at the compounding unit: a published line leaves only as the reference
    // publishes it, every sample with the bank of its last firing, and every firing of a
    // compound line has that bank
    a_published_only :
    assert property (@(posedge clk_i) !rst_ni || beam_o[beam].valid == expect_out.valid);

    a_line_bank :
    assert property (@(posedge clk_i) !rst_ni || !beam_o[beam].valid ||
        beam_o[beam].tag.bank == expect_out.bank);

    a_group_bank :
    assert property (@(posedge clk_i) !rst_ni || !beam_o[beam].valid || !expect_out.mixed);

    // Reach a compound IQ line of bank 1 after a cut
    c_compound_bank :
    cover property (@(posedge clk_i) rst_ni && beam_o[beam].valid && beam_o[beam].last &&
        beam_o[beam].tag.group_size == 5'd2 && beam_o[beam].tag.bank &&
        beam_o[beam].tag.format == FmtIq);
`endif
  end

endmodule
