// Transmit wave words of the validator

module szb_valid_txwave #(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull,
    localparam int unsigned TxWidth = $clog2(Cfg.NumTxProfiles),
    localparam int unsigned UnitWidth = szb_valid_pkg::UnitWidth,
    localparam int unsigned MagWidth = szb_valid_pkg::SourceWidth
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            clear_i,
    input  logic                                            word_valid_i,
    input  logic                           [           6:0] word_index_i,
    input  logic                           [   TxWidth-1:0] word_profile_i,
    input  logic                           [          31:0] word_i,
    output logic                                            busy_o,
    output logic                                            wave_bad_o,
    output logic                                            cordic_start_o,
    output logic signed                    [          15:0] cordic_angle_o,
    input  logic                                            cordic_busy_i,
    input  logic signed                    [ UnitWidth-1:0] cordic_sin_i,
    input  logic signed                    [ UnitWidth-1:0] cordic_cos_i,
    output logic                                            source_valid_o,
    output logic                           [2*MagWidth-1:0] source_square_o,
    output logic                           [   TxWidth-1:0] source_profile_o,
    input  logic                                            source_valid_i,
    input  logic                           [  MagWidth-1:0] source_root_i,
    input  logic                           [   TxWidth-1:0] source_profile_i,
    input  logic                                            wave_re_i,
    input  logic                           [   TxWidth-1:0] wave_raddr_i,
    output szb_valid_pkg::szb_valid_wave_t                  wave_rdata_o
);

  import szb_pkg::*;

  localparam logic signed [15:0] AngleMax = 16'sd8192;
  localparam int unsigned SourceFrac = 4;

  // Capture of the wave words
  logic [1:0] kind_q;
  logic signed [15:0] angle_q;
  logic signed [15:0] source_x_q, source_z_q;
  logic offset_word;

  assign offset_word = word_valid_i && word_index_i == 7'(TxWordOffset);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q     <= '0;
      angle_q    <= '0;
      source_x_q <= '0;
      source_z_q <= '0;
    end else if (word_valid_i) begin
      unique case (word_index_i)
        7'(TxWordKind): kind_q <= word_i[1:0];
        7'(TxWordAngle): angle_q <= word_i[15:0];
        7'(TxWordSource): begin
          source_x_q <= word_i[15:0];
          source_z_q <= word_i[31:16];
        end
        default: ;
      endcase
    end
  end

  // Reject kind 3, a steep plane wave and a source at or in front of the array
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wave_bad_o <= 1'b0;
    end else if (clear_i) begin
      wave_bad_o <= 1'b0;
    end else if (offset_word) begin
      if (kind_q == 2'd3 || (kind_q == WavePlane && (angle_q > AngleMax || angle_q < -AngleMax)) ||
          (kind_q == WaveDiverging && !source_z_q[15])) begin
        wave_bad_o <= 1'b1;
      end
    end
  end

  // Row of the profile, written at its offset word and again with its direction or distance
  szb_valid_pkg::szb_valid_wave_t row_q;
  logic [TxWidth-1:0] row_profile_q;
  logic cordic_wait_q;
  logic cordic_busy_q;
  logic cordic_done;
  logic square_valid_q;
  logic [31:0] square_x_q, square_z_q;
  logic source_wait_q;

  assign cordic_start_o = offset_word && kind_q == WavePlane;
  assign cordic_angle_o = angle_q;
  assign cordic_done = cordic_wait_q && cordic_busy_q && !cordic_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q          <= '0;
      row_profile_q  <= '0;
      cordic_wait_q  <= 1'b0;
      cordic_busy_q  <= 1'b0;
      square_valid_q <= 1'b0;
      square_x_q     <= '0;
      square_z_q     <= '0;
      source_wait_q  <= 1'b0;
    end else begin
      cordic_busy_q  <= cordic_busy_i;
      square_valid_q <= offset_word && kind_q == WaveDiverging;
      if (offset_word) begin
        // Kind 3 fails on its own and adds no transmit term
        row_q.kind    <= (kind_q == 2'd3) ? 2'(WaveFocused) : kind_q;
        row_q.offset  <= szb_valid_pkg::offset_clamped(word_i);
        row_q.a       <= UnitWidth'(source_x_q);
        row_q.b       <= UnitWidth'(source_z_q);
        row_q.mag     <= '0;
        row_profile_q <= word_profile_i;
        square_x_q    <= 32'(source_x_q * source_x_q);
        square_z_q    <= 32'(source_z_q * source_z_q);
      end
      if (cordic_start_o) begin
        cordic_wait_q <= 1'b1;
      end else if (cordic_done) begin
        cordic_wait_q <= 1'b0;
        row_q.a       <= cordic_sin_i;
        row_q.b       <= cordic_cos_i;
      end
      if (square_valid_q) begin
        source_wait_q <= 1'b1;
      end else if (source_valid_i) begin
        source_wait_q <= 1'b0;
        row_q.mag     <= source_root_i;
      end
    end
  end

  // Source distance from the origin with 4 fraction bits
  assign source_valid_o   = square_valid_q;
  assign source_square_o  = (2 * MagWidth)'({square_x_q + square_z_q, (2 * SourceFrac)'(0)});
  assign source_profile_o = row_profile_q;

  // Write the row once its fields are final
  logic row_final_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_final_q <= 1'b0;
    end else begin
      row_final_q <= (offset_word && kind_q != WavePlane && kind_q != WaveDiverging) ||
          cordic_done || (source_wait_q && source_valid_i);
    end
  end

  // Wave table of the used profiles, read by the transmit-term walk
  szb_ram_1r1w #(
      .Depth(Cfg.NumTxProfiles),
      .Width($bits(szb_valid_pkg::szb_valid_wave_t)),
      .Macro(1'b1)
  ) u_table (
      .clk_i  (clk_i),
      .we_i   (row_final_q),
      .waddr_i(row_profile_q),
      .wdata_i(row_q),
      .re_i   (wave_re_i),
      .raddr_i(wave_raddr_i),
      .rdata_o(wave_rdata_o)
  );

  assign busy_o = cordic_start_o || cordic_wait_q || square_valid_q || source_wait_q || row_final_q;

`ifndef SYNTHESIS
  // Lint counts the disable condition as a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   offset_word |-> !(cordic_wait_q || square_valid_q || source_wait_q || row_final_q))
  else $error("szb_valid_txwave: wave words before the last row was written");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   source_valid_i |-> source_wait_q && source_profile_i == row_profile_q)
  else $error("szb_valid_txwave: source distance of another profile");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wave_re_i |-> !busy_o)
  else $error("szb_valid_txwave: wave table read before its last row was written");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cordic_start_o |-> !cordic_busy_i)
  else $error("szb_valid_txwave: plane wave while the direction unit is busy");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
