// Line bank tag proof harness, summation and demodulator

module szb_line_bank_formal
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
    input logic                                                        pick_i
);

`include "szb_formal_sum_env.svh"

  localparam int unsigned BeamWidth = (NumBeams > 1) ? $clog2(NumBeams) : 1;

  szb_beam_t [NumBeams-1:0] sum_beam;
  logic sum_sat;
  szb_beam_t [NumBeams-1:0] iqd_beam;
  logic iqd_sat;

  // Summation and demodulator, connected as in szb_top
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
      .role_i            (RoleSingle),
      .casc_flag_i       (1'b0),
      .casc_sum_o        (),
      .casc_key_o        (),
      .casc_leaf_i       ('0),
      .beam_o            (sum_beam),
      .sat_o             (sum_sat)
  );

  szb_iqd #(
      .Cfg(Cfg)
  ) u_iqd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .firing_i   (firing_i),
      .load_i     (load_i),
      .load_done_i(load_done_i),
      .beam_i     (sum_beam),
      .sat_i      (sum_sat),
      .beam_o     (iqd_beam),
      .sat_o      (iqd_sat)
  );

  // Frame the lines
  // A line starts after the last one ended, and a firing has one line (Internal interfaces).
  logic part_open_q;
  logic line_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_open_q  <= 1'b0;
      line_taken_q <= 1'b0;
    end else begin
      if (firing_i.valid) begin
        line_taken_q <= 1'b0;
      end else if (part_valid_i && part_line_i.first) begin
        line_taken_q <= 1'b1;
      end
      if (part_valid_i) part_open_q <= !part_line_i.last;
    end
  end

  always_comb begin
    if (rst_ni && part_valid_i) begin
      assume (part_line_i.first == !part_open_q);
      assume (!part_line_i.first || !line_taken_q);
    end
  end

  // Announce a firing only with no line in flight
  // A line leaves the demodulator before the next firing boundary (Line output).
  logic [NumBeams-1:0] out_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_open_q <= '0;
    end else begin
      for (int beam = 0; beam < NumBeams; beam++) begin
        if (iqd_beam[beam].valid) out_open_q[beam] <= !iqd_beam[beam].last;
      end
    end
  end

  always_comb begin
    if (rst_ni && firing_i.valid) begin
      assume (!part_open_q && out_open_q == '0 && u_sum.stage_q == '0);
      assume (!u_iqd.flush_q && u_iqd.out_pipe_q == '0);
      for (int beam = 0; beam < NumBeams; beam++) begin
        assume (!sum_beam[beam].valid && !u_iqd.in_q[beam].valid && !iqd_beam[beam].valid);
      end
    end
  end

  // Follow one freely chosen line at the demodulator output
  logic [BeamWidth-1:0] beam_sel;
  always_ff @(posedge clk_i) beam_sel <= beam_sel;
  always_comb assume (32'(beam_sel) < NumBeams);

  logic firing_bank_q;
  logic tr_open_q;
  logic tr_done_q;
  logic tr_bank_q;
  szb_beam_t sel_beam;
  logic sel_start;
  logic sel_next;

  assign sel_beam  = iqd_beam[beam_sel];
  assign sel_start = sel_beam.valid && sel_beam.first && pick_i && !tr_open_q && !tr_done_q;
  assign sel_next  = sel_beam.valid && tr_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      firing_bank_q <= 1'b0;
      tr_open_q <= 1'b0;
      tr_done_q <= 1'b0;
      tr_bank_q <= 1'b0;
    end else begin
      if (firing_i.valid) firing_bank_q <= firing_i.bank;
      if (sel_start) begin
        tr_open_q <= !sel_beam.last;
        tr_done_q <= sel_beam.last;
        tr_bank_q <= sel_beam.tag.bank;
      end
      if (sel_next && sel_beam.last) begin
        tr_open_q <= 1'b0;
        tr_done_q <= 1'b1;
      end
    end
  end

  // Interface invariant: the first sample of a line carries the bank of the last firing
  // announcement, and every later sample of the line carries the same bank
  a_first_bank :
  assert property (@(posedge clk_i) !rst_ni || !sel_start || sel_beam.tag.bank == firing_bank_q);

  a_line_bank :
  assert property (@(posedge clk_i) !rst_ni || !sel_next || sel_beam.tag.bank == tr_bank_q);

  a_line_framed :
  assert property (@(posedge clk_i) !rst_ni || !sel_next || !sel_beam.first);

  // Auxiliary invariants for the induction
  // A partial reaches the summation output 6 cycles later, the demodulator input after 7
  // and, as an RF sample, the demodulator output after 8. The frame gap keeps a second
  // sample out of the pipeline meanwhile, so the line record held in szb_sum belongs to
  // the sample in flight. An IQ line's outputs are numbered from its first sample, and
  // each due output in the filter pipeline carries the flags of its number.
  localparam int unsigned SumStages = 6;
  localparam int unsigned PipeDepth = 13;
  localparam logic [GapWidth-1:0] SumOutGap = GapWidth'(SlotsPerFrame - SumStages);
  localparam logic [GapWidth-1:0] IqdInGap = SumOutGap - 1'b1;
  localparam logic [GapWidth-1:0] RfOutGap = SumOutGap - 2'd2;

  logic sum_any;
  logic in_any;
  logic rf_out_any;
  logic in_flight;
  logic first_ahead;
  logic tags_fresh;
  logic [4:0] dues_before[PipeDepth+1];
  logic [DepthWidth-1:0] left_pipe;
  logic [DepthWidth-1:0] emitted;
  logic flight_ok;
  logic bank_ok;
  logic numbers_ok;

  always_comb begin
    sum_any = 1'b0;
    in_any = 1'b0;
    rf_out_any = 1'b0;
    tags_fresh = 1'b1;
    for (int beam = 0; beam < NumBeams; beam++) begin
      sum_any = sum_any || sum_beam[beam].valid;
      in_any = in_any || u_iqd.in_q[beam].valid;
      rf_out_any = rf_out_any || (iqd_beam[beam].valid && !u_iqd.line_iq_q);
      if (u_iqd.active_q[beam] && u_iqd.tag_q[beam].bank != firing_bank_q) tags_fresh = 1'b0;
    end
    in_flight = u_sum.stage_q != '0 || sum_any || in_any || rf_out_any;
    first_ahead = (u_sum.stage_q != '0 || sum_any || in_any) && u_sum.line_first_q;

    // Count the due outputs in the filter pipeline, newest first
    dues_before[0] = '0;
    for (int stage = 0; stage < PipeDepth; stage++) begin
      dues_before[stage+1] = dues_before[stage] + 5'(u_iqd.out_pipe_q[stage].due);
    end
    left_pipe = u_iqd.issued_q - DepthWidth'(dues_before[PipeDepth]);
    emitted = left_pipe - DepthWidth'(iqd_beam[beam_sel].valid);

    // Frame the sample in flight and the followed line
    flight_ok = (!part_open_q || line_taken_q) &&
        (!in_flight || (line_taken_q && part_open_q == !u_sum.line_last_q));
    for (int stage = 0; stage < SumStages; stage++) begin
      if (u_sum.stage_q[stage] && gap_q != GapWidth'(SlotsPerFrame - 1 - stage)) begin
        flight_ok = 1'b0;
      end
    end
    for (int beam = 0; beam < NumBeams; beam++) begin
      logic counted;
      counted = int'(u_sum.beam_count_q) > beam;
      if (sum_beam[beam].valid != (u_sum.stage_q[SumStages-1] && counted) ||
          u_iqd.in_q[beam].valid != (in_any && counted)) begin
        flight_ok = 1'b0;
      end
      if (sum_beam[beam].valid && (gap_q != SumOutGap ||
          sum_beam[beam].first != u_sum.line_first_q ||
          sum_beam[beam].last != u_sum.line_last_q)) begin
        flight_ok = 1'b0;
      end
      if (u_iqd.in_q[beam].valid && (gap_q != IqdInGap ||
          u_iqd.in_q[beam].first != u_sum.line_first_q ||
          u_iqd.in_q[beam].last != u_sum.line_last_q)) begin
        flight_ok = 1'b0;
      end
      if (!u_iqd.line_iq_q && (iqd_beam[beam].valid != (rf_out_any && counted) ||
          (iqd_beam[beam].valid && (gap_q != RfOutGap ||
          iqd_beam[beam].first != u_sum.line_first_q ||
          iqd_beam[beam].last != u_sum.line_last_q)))) begin
        flight_ok = 1'b0;
      end
      if (iqd_beam[beam].valid && (!line_taken_q || first_ahead)) flight_ok = 1'b0;
    end
    if (tr_open_q && (!out_open_q[beam_sel] || !line_taken_q || first_ahead || tr_done_q)) begin
      flight_ok = 1'b0;
    end
    if (tr_open_q && !u_iqd.line_iq_q && (int'(u_sum.beam_count_q) <= int'(beam_sel) ||
        !(part_open_q || (in_flight && !u_sum.line_first_q)))) begin
      flight_ok = 1'b0;
    end

    // Keep the bank of the last firing wherever a sample or an IQ output can come from
    bank_ok = u_sum.bank_q == firing_bank_q && (!tr_open_q || tr_bank_q == firing_bank_q);
    for (int beam = 0; beam < NumBeams; beam++) begin
      if ((sum_beam[beam].valid && sum_beam[beam].tag.bank != firing_bank_q) ||
          (u_iqd.in_q[beam].valid && u_iqd.in_q[beam].tag.bank != firing_bank_q) ||
          (iqd_beam[beam].valid && iqd_beam[beam].tag.bank != firing_bank_q)) begin
        bank_ok = 1'b0;
      end
    end
    if ((u_iqd.flush_q || dues_before[PipeDepth] != '0) &&
        (!u_iqd.line_iq_q || !line_taken_q || first_ahead || !tags_fresh)) begin
      bank_ok = 1'b0;
    end
    if (u_iqd.line_iq_q && u_sum.beam_count_q != '0 && line_taken_q && !first_ahead &&
        (part_open_q || in_flight) && !tags_fresh) begin
      bank_ok = 1'b0;
    end

    // Number the due outputs, the IQ outputs and the followed IQ line
    numbers_ok = 1'b1;
    for (int stage = 0; stage < PipeDepth; stage++) begin
      logic [DepthWidth-1:0] number;
      number = u_iqd.issued_q - 1'b1 - DepthWidth'(dues_before[stage]);
      if (u_iqd.out_pipe_q[stage].due &&
          (u_iqd.out_pipe_q[stage].first != (number == '0) ||
          u_iqd.out_pipe_q[stage].last != (number == u_iqd.out_count_q - 1'b1))) begin
        numbers_ok = 1'b0;
      end
    end
    for (int beam = 0; beam < NumBeams; beam++) begin
      if (iqd_beam[beam].valid && u_iqd.line_iq_q && (!u_iqd.active_q[beam] ||
          iqd_beam[beam].first != (left_pipe == DepthWidth'(1)) ||
          iqd_beam[beam].last != (left_pipe == u_iqd.out_count_q))) begin
        numbers_ok = 1'b0;
      end
    end
    if (tr_open_q && u_iqd.line_iq_q && (!u_iqd.active_q[beam_sel] || emitted == '0 ||
        emitted > u_iqd.out_count_q - 1'b1)) begin
      numbers_ok = 1'b0;
    end
  end

  a_flight :
  assert property (@(posedge clk_i) !rst_ni || flight_ok);

  a_bank :
  assert property (@(posedge clk_i) !rst_ni || bank_ok);

  a_numbers :
  assert property (@(posedge clk_i) !rst_ni || numbers_ok);

  // Reach an RF line of two samples or more
  c_rf_line :
  cover property (@(posedge clk_i) rst_ni && sel_next && sel_beam.last &&
      sel_beam.tag.format == FmtRf);

  // Reach the first and the last sample of an IQ line of two samples or more
  c_iq_first :
  cover property (@(posedge clk_i) rst_ni && sel_start && sel_beam.tag.format == FmtIq);

  c_iq_line :
  cover property (@(posedge clk_i) rst_ni && sel_next && sel_beam.last &&
      sel_beam.tag.format == FmtIq);

endmodule
