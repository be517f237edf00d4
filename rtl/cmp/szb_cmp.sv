// Coherent compounding

module szb_cmp #(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  szb_pkg::szb_beam_t [Cfg.NumBeams-1:0] beam_i,
    input  logic                                  group_cut_i,
    output szb_pkg::szb_beam_t [Cfg.NumBeams-1:0] beam_o,
    output logic               [Cfg.NumBeams-1:0] drop_o,
    output logic               [Cfg.NumBeams-1:0] sat_o
);

  import szb_pkg::*;

  // Cycles from a sample at beam_i to the same sample at beam_o
  localparam int unsigned CmpLatency = 7;

  // One accumulator and pipeline per beam
  for (genvar beam = 0; beam < Cfg.NumBeams; beam++) begin : g_beam
    szb_cmp_beam #(
        .Cfg(Cfg)
    ) u_beam (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .beam_i(beam_i[beam]),
        .cut_i (group_cut_i),
        .beam_o(beam_o[beam]),
        .drop_o(drop_o[beam]),
        .sat_o (sat_o[beam])
    );
  end

`ifndef SYNTHESIS
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */

  // The beams of a line share its first and last samples
  for (genvar beam = 1; beam < Cfg.NumBeams; beam++) begin : g_line_check
    a_beams_together :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        beam_i[beam].valid && beam_i[0].valid |->
        beam_i[beam].first == beam_i[0].first && beam_i[beam].last == beam_i[0].last);
  end

  // Every emitted sample entered CmpLatency cycles earlier
  for (genvar beam = 0; beam < Cfg.NumBeams; beam++) begin : g_latency
    a_latency :
    assert property (@(posedge clk_i) disable iff (!rst_ni) beam_o[beam].valid |-> $past(
        beam_i[beam].valid, CmpLatency
    ));
  end

  // A group has at most GroupMax lines
  for (genvar beam = 0; beam < Cfg.NumBeams; beam++) begin : g_group_max
    a_group_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        beam_o[beam].valid && beam_o[beam].first |->
        beam_o[beam].tag.group_size >= GroupSizeWidth'(1) &&
        beam_o[beam].tag.group_size <= GroupSizeWidth'(GroupMax));
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
