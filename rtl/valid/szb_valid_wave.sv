// Transmit wave checks and transmit terms

module szb_valid_wave #(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull,
    localparam int unsigned TxWidth = $clog2(Cfg.NumTxProfiles),
    localparam int unsigned LimitWidth = szb_valid_pkg::LimitWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic word_valid_i,
    input logic [6:0] word_index_i,
    input logic [TxWidth-1:0] word_profile_i,
    input logic [31:0] word_i,
    output logic cordic_start_o,
    output logic signed [15:0] cordic_angle_o,
    input logic cordic_busy_i,
    input logic signed [szb_valid_pkg::UnitWidth-1:0] cordic_sin_i,
    input logic signed [szb_valid_pkg::UnitWidth-1:0] cordic_cos_i,
    input logic pair_start_i,
    input logic [2:0] beam_count_i,
    input logic [Cfg.NumTxProfiles-1:0] pairs_i,
    input logic [szb_valid_pkg::ScaleWidth-1:0] scale_i,
    input logic [15:0] speed_i,
    input logic [15:0] depth_start_i,
    input logic [15:0] depth_count_i,
    input szb_valid_pkg::szb_valid_beam_t [Cfg.NumBeams-1:0] beams_i,
    output logic table_busy_o,
    output logic pair_busy_o,
    output logic [2:0] beams_done_o,
    output logic signed [Cfg.NumBeams-1:0][LimitWidth-1:0] oldest_o,
    output logic signed [Cfg.NumBeams-1:0][LimitWidth-1:0] newest_o,
    output logic wave_bad_o
);

  import szb_valid_pkg::*;

  localparam int unsigned MagWidth = szb_valid_pkg::SourceWidth;

  logic wave_bad;
  logic source_bad;
  logic wave_re;
  logic [TxWidth-1:0] wave_raddr;
  szb_valid_wave_t wave_row;
  logic square_valid;
  logic [2*MagWidth-1:0] square;
  logic [TxWidth-1:0] square_profile;
  logic root_valid;
  logic [MagWidth-1:0] root;
  logic [TxWidth-1:0] root_profile;

  szb_valid_txwave #(
      .Cfg(Cfg)
  ) u_txwave (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .word_valid_i    (word_valid_i),
      .word_index_i    (word_index_i),
      .word_profile_i  (word_profile_i),
      .word_i          (word_i),
      .busy_o          (table_busy_o),
      .wave_bad_o      (wave_bad),
      .cordic_start_o  (cordic_start_o),
      .cordic_angle_o  (cordic_angle_o),
      .cordic_busy_i   (cordic_busy_i),
      .cordic_sin_i    (cordic_sin_i),
      .cordic_cos_i    (cordic_cos_i),
      .source_valid_o  (square_valid),
      .source_square_o (square),
      .source_profile_o(square_profile),
      .source_valid_i  (root_valid),
      .source_root_i   (root),
      .source_profile_i(root_profile),
      .wave_re_i       (wave_re),
      .wave_raddr_i    (wave_raddr),
      .wave_rdata_o    (wave_row)
  );

  szb_valid_pair #(
      .Cfg(Cfg)
  ) u_pair (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .start_i         (pair_start_i),
      .beam_count_i    (beam_count_i),
      .pairs_i         (pairs_i),
      .wave_re_o       (wave_re),
      .wave_raddr_o    (wave_raddr),
      .wave_i          (wave_row),
      .source_valid_i  (square_valid),
      .source_square_i (square),
      .source_profile_i(square_profile),
      .source_valid_o  (root_valid),
      .source_root_o   (root),
      .source_profile_o(root_profile),
      .scale_i         (scale_i),
      .speed_i         (speed_i),
      .depth_start_i   (depth_start_i),
      .depth_count_i   (depth_count_i),
      .beams_i         (beams_i),
      .busy_o          (pair_busy_o),
      .beams_done_o    (beams_done_o),
      .oldest_o        (oldest_o),
      .newest_o        (newest_o),
      .source_bad_o    (source_bad)
  );

  assign wave_bad_o = wave_bad || source_bad;

`ifndef SYNTHESIS
  // Lint counts the disable condition as a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni) pair_start_i |-> !table_busy_o)
  else $error("szb_valid_wave: transmit terms started before the wave table settled");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
