// Transmit wave words of the validator

module szb_valid_txwave #(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull,
    localparam int unsigned TxWidth = $clog2(Cfg.NumTxProfiles),
    localparam int unsigned UnitWidth = szb_valid_pkg::UnitWidth,
    localparam int unsigned LimitWidth = szb_valid_pkg::LimitWidth,
    localparam int unsigned MagWidth = szb_valid_pkg::SourceWidth
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                clear_i,
    input  logic                                                word_valid_i,
    input  logic        [                  6:0]                 word_index_i,
    input  logic        [          TxWidth-1:0]                 word_profile_i,
    input  logic        [                 31:0]                 word_i,
    output logic                                                busy_o,
    output logic                                                wave_bad_o,
    output logic        [Cfg.NumTxProfiles-1:0][           1:0] kind_o,
    output logic signed [Cfg.NumTxProfiles-1:0][ UnitWidth-1:0] a_o,
    output logic signed [Cfg.NumTxProfiles-1:0][ UnitWidth-1:0] b_o,
    output logic        [Cfg.NumTxProfiles-1:0][  MagWidth-1:0] mag_o,
    output logic signed [Cfg.NumTxProfiles-1:0][LimitWidth-1:0] offset_o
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

  // Plane-wave direction
  logic cordic_start;
  logic cordic_busy, cordic_busy_q;
  logic [TxWidth-1:0] cordic_profile_q;
  logic signed [UnitWidth-1:0] wave_sin, wave_cos;

  assign cordic_start = offset_word && kind_q == WavePlane;

  szb_valid_cordic u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(cordic_start),
      .angle_i(angle_q),
      .busy_o (cordic_busy),
      .sin_o  (wave_sin),
      .cos_o  (wave_cos)
  );

  // Source distance from the origin with 4 fraction bits
  logic square_valid_q;
  logic [TxWidth-1:0] square_profile_q;
  logic [31:0] square_x_q, square_z_q;
  logic root_busy;
  logic root_valid;
  logic [MagWidth-1:0] root;
  logic [TxWidth-1:0] root_profile;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_valid_q   <= 1'b0;
      square_profile_q <= '0;
      square_x_q       <= '0;
      square_z_q       <= '0;
      cordic_busy_q    <= 1'b0;
      cordic_profile_q <= '0;
    end else begin
      square_valid_q <= offset_word && kind_q == WaveDiverging;
      cordic_busy_q  <= cordic_busy;
      if (offset_word) begin
        square_profile_q <= word_profile_i;
        square_x_q       <= 32'(source_x_q * source_x_q);
        square_z_q       <= 32'(source_z_q * source_z_q);
      end
      if (cordic_start) begin
        cordic_profile_q <= word_profile_i;
      end
    end
  end

  szb_sqrt #(
      .RootWidth(MagWidth),
      .TagWidth (TxWidth)
  ) u_sqrt (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (square_valid_q),
      .busy_o    (root_busy),
      .radicand_i((2 * MagWidth)'({square_x_q + square_z_q, (2 * SourceFrac)'(0)})),
      .tag_i     (square_profile_q),
      .valid_o   (root_valid),
      .root_o    (root),
      .tag_o     (root_profile)
  );

  // Wave table of the used profiles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_o   <= '0;
      a_o      <= '0;
      b_o      <= '0;
      mag_o    <= '0;
      offset_o <= '0;
    end else begin
      if (offset_word) begin
        // Kind 3 fails on its own and adds no transmit term
        kind_o[word_profile_i]   <= (kind_q == 2'd3) ? 2'(WaveFocused) : kind_q;
        offset_o[word_profile_i] <= szb_valid_pkg::offset_clamped(word_i);
        a_o[word_profile_i]      <= UnitWidth'(source_x_q);
        b_o[word_profile_i]      <= UnitWidth'(source_z_q);
      end
      if (cordic_busy_q && !cordic_busy) begin
        a_o[cordic_profile_q] <= wave_sin;
        b_o[cordic_profile_q] <= wave_cos;
      end
      if (root_valid) begin
        mag_o[root_profile] <= root;
      end
    end
  end

  assign busy_o = cordic_busy || cordic_busy_q || cordic_start || square_valid_q || root_busy;

`ifndef SYNTHESIS
  // Lint counts the disable condition as a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni) cordic_start |-> !cordic_busy)
  else $error("szb_valid_txwave: plane wave before the last direction settled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) root_valid |-> !$isunknown(root))
  else $error("szb_valid_txwave: unknown source distance");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
