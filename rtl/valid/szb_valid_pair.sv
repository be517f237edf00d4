// Transmit terms of the ring bounds

module szb_valid_pair #(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull,
    localparam int unsigned TxWidth = $clog2(Cfg.NumTxProfiles),
    localparam int unsigned BeamWidth = (Cfg.NumBeams > 1) ? $clog2(Cfg.NumBeams) : 1,
    localparam int unsigned UnitWidth = szb_valid_pkg::UnitWidth,
    localparam int unsigned LimitWidth = szb_valid_pkg::LimitWidth,
    localparam int unsigned MagWidth = szb_valid_pkg::SourceWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic start_i,
    input logic [2:0] beam_count_i,
    input logic [Cfg.NumTxProfiles-1:0] pairs_i,
    input logic [Cfg.NumTxProfiles-1:0][1:0] kind_i,
    input logic signed [Cfg.NumTxProfiles-1:0][UnitWidth-1:0] a_i,
    input logic signed [Cfg.NumTxProfiles-1:0][UnitWidth-1:0] b_i,
    input logic [Cfg.NumTxProfiles-1:0][MagWidth-1:0] mag_i,
    input logic signed [Cfg.NumTxProfiles-1:0][LimitWidth-1:0] offset_i,
    input logic [szb_valid_pkg::ScaleWidth-1:0] scale_i,
    input logic [15:0] speed_i,
    input logic [15:0] depth_start_i,
    input logic [15:0] depth_count_i,
    input szb_valid_pkg::szb_valid_beam_t [Cfg.NumBeams-1:0] beams_i,
    output logic busy_o,
    output logic [2:0] beams_done_o,
    output logic signed [Cfg.NumBeams-1:0][LimitWidth-1:0] oldest_o,
    output logic signed [Cfg.NumBeams-1:0][LimitWidth-1:0] newest_o,
    output logic source_bad_o
);

  import szb_pkg::*;

  localparam int unsigned DepthMax = 16383;
  localparam int unsigned LineDepthWidth = 14;
  localparam int unsigned WWidth = 22;
  localparam int unsigned CosWidth = 23;
  localparam int unsigned GWidth = 23;
  localparam int unsigned GMagWidth = GWidth - 1;
  localparam int unsigned RootWidth = GWidth;
  localparam int unsigned Split = 11;
  localparam int unsigned ScaleSplit = 13;
  localparam logic signed [21:0] SourceFactor = 22'sd17;
  // Margin on the plane and diverging terms, in 1/256 sample, above their arithmetic error
  localparam int unsigned TermMargin = 8;

  // Token fields that travel the whole pipeline
  typedef struct packed {
    logic                         valid;
    logic                         used;
    logic                         last;
    logic [BeamWidth-1:0]         beam;
    logic [1:0]                   kind;
    logic signed [LimitWidth-1:0] offset;
    logic [LineDepthWidth-1:0]    first;
    logic [LineDepthWidth-1:0]    final_depth;
  } token_t;

  // Walk every transmit profile for each beam
  logic walking_q;
  logic [BeamWidth-1:0] walk_beam_q;
  logic [TxWidth-1:0] walk_tx_q;
  logic walk_last;

  assign walk_last = walk_tx_q == TxWidth'(Cfg.NumTxProfiles - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q   <= 1'b0;
      walk_beam_q <= '0;
      walk_tx_q   <= '0;
    end else if (start_i) begin
      walking_q   <= beam_count_i != '0;
      walk_beam_q <= '0;
      walk_tx_q   <= '0;
    end else if (walking_q) begin
      walk_tx_q <= walk_tx_q + 1'b1;
      if (walk_last) begin
        walk_beam_q <= walk_beam_q + 1'b1;
        if (32'(walk_beam_q) + 1 >= 32'(beam_count_i)) begin
          walking_q <= 1'b0;
        end
      end
    end
  end

  // Depths of the line's first and last samples
  logic [16:0] depth_end;
  logic [LineDepthWidth-1:0] depth_first, depth_final;

  assign depth_end = 17'(depth_start_i) + 17'(depth_count_i) - 17'd1;
  assign depth_first = (32'(depth_start_i) > DepthMax) ? LineDepthWidth'(DepthMax) :
      LineDepthWidth'(depth_start_i);
  assign depth_final = (depth_count_i == '0) ? depth_first :
      (32'(depth_end) > DepthMax) ? LineDepthWidth'(DepthMax) : LineDepthWidth'(depth_end);

  // Stage 1: select the profile and beam, offsets from the source
  token_t t1_q;
  logic signed [16:0] dx_1_q, dz_1_q;
  logic [MagWidth-1:0] mag_1_q;
  logic signed [UnitWidth-1:0] sin_1_q, cos_1_q, wave_sin_1_q, wave_cos_1_q;
  logic signed [21:0] source_gap_1_q;
  logic diverging;

  assign diverging = kind_i[walk_tx_q] == WaveDiverging;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_q <= '0;
    end else begin
      t1_q.valid       <= walking_q;
      t1_q.used        <= walking_q && pairs_i[walk_tx_q];
      t1_q.last        <= walk_last;
      t1_q.beam        <= walk_beam_q;
      t1_q.kind        <= kind_i[walk_tx_q];
      t1_q.offset      <= offset_i[walk_tx_q];
      t1_q.first       <= depth_first;
      t1_q.final_depth <= depth_final;
    end
  end

  // Datapath registers follow the token and need no reset
  always_ff @(posedge clk_i) begin
    dx_1_q <= 17'(beams_i[walk_beam_q].origin_x) - (diverging ? 17'(a_i[walk_tx_q]) : 17'sd0);
    dz_1_q <= 17'(beams_i[walk_beam_q].origin_z) - (diverging ? 17'(b_i[walk_tx_q]) : 17'sd0);
    source_gap_1_q <= 22'(beams_i[walk_beam_q].origin_z) - 22'(b_i[walk_tx_q]);
    mag_1_q <= diverging ? mag_i[walk_tx_q] : '0;
    sin_1_q <= beams_i[walk_beam_q].sin;
    cos_1_q <= beams_i[walk_beam_q].cos;
    wave_sin_1_q <= a_i[walk_tx_q];
    wave_cos_1_q <= b_i[walk_tx_q];
  end

  // Stage 2: partial products
  token_t t2_q;
  logic signed [13:0] scale_hi, scale_lo;
  logic signed [Split:0] wave_cos_hi, wave_cos_lo, sin_hi, sin_lo, cos_hi, cos_lo;
  logic signed [30:0] kx_hi_2_q, kx_lo_2_q, kz_hi_2_q, kz_lo_2_q;
  logic signed [34:0] kv_hi_2_q, kv_lo_2_q;
  logic signed [34:0] cc_hi_2_q, cc_lo_2_q, ss_hi_2_q, ss_lo_2_q;
  logic signed [27:0] fs_hi_2_q, fs_lo_2_q, fc_hi_2_q, fc_lo_2_q;
  logic signed [27:0] ls_hi_2_q, ls_lo_2_q, lc_hi_2_q, lc_lo_2_q;
  logic signed [UnitWidth-1:0] wave_sin_2_q, wave_cos_2_q;
  logic source_near_2_q;
  logic signed [LineDepthWidth:0] first_1, final_1;

  assign scale_hi = signed'({1'b0, scale_i[szb_valid_pkg::ScaleWidth-1:ScaleSplit]});
  assign scale_lo = signed'({1'b0, scale_i[ScaleSplit-1:0]});
  assign wave_cos_hi = (Split + 1)'(wave_cos_1_q >>> Split);
  assign wave_cos_lo = signed'({1'b0, wave_cos_1_q[Split-1:0]});
  assign sin_hi = (Split + 1)'(sin_1_q >>> Split);
  assign sin_lo = signed'({1'b0, sin_1_q[Split-1:0]});
  assign cos_hi = (Split + 1)'(cos_1_q >>> Split);
  assign cos_lo = signed'({1'b0, cos_1_q[Split-1:0]});
  assign first_1 = signed'({1'b0, t1_q.first});
  assign final_1 = signed'({1'b0, t1_q.final_depth});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_q            <= '0;
      source_near_2_q <= 1'b0;
    end else begin
      t2_q <= t1_q;
      // The virtual-source bound, 17 (oz - zv) >= 4 c
      source_near_2_q <= t1_q.kind == WaveDiverging &&
          source_gap_1_q * SourceFactor < 22'(signed'({4'b0, speed_i, 2'b0}));
    end
  end

  always_ff @(posedge clk_i) begin
    kx_hi_2_q    <= dx_1_q * scale_hi;
    kx_lo_2_q    <= dx_1_q * scale_lo;
    kz_hi_2_q    <= dz_1_q * scale_hi;
    kz_lo_2_q    <= dz_1_q * scale_lo;
    kv_hi_2_q    <= signed'({1'b0, mag_1_q}) * scale_hi;
    kv_lo_2_q    <= signed'({1'b0, mag_1_q}) * scale_lo;
    cc_hi_2_q    <= cos_1_q * wave_cos_hi;
    cc_lo_2_q    <= cos_1_q * wave_cos_lo;
    ss_hi_2_q    <= sin_1_q * (Split + 1)'(wave_sin_1_q >>> Split);
    ss_lo_2_q    <= sin_1_q * signed'({1'b0, wave_sin_1_q[Split-1:0]});
    fs_hi_2_q    <= first_1 * sin_hi;
    fs_lo_2_q    <= first_1 * sin_lo;
    fc_hi_2_q    <= first_1 * cos_hi;
    fc_lo_2_q    <= first_1 * cos_lo;
    ls_hi_2_q    <= final_1 * sin_hi;
    ls_lo_2_q    <= final_1 * sin_lo;
    lc_hi_2_q    <= final_1 * cos_hi;
    lc_lo_2_q    <= final_1 * cos_lo;
    wave_sin_2_q <= wave_sin_1_q;
    wave_cos_2_q <= wave_cos_1_q;
  end

  // Stage 3: scaled offsets, source distance, direction products, range along the beam
  localparam logic signed [43:0] WRound = 44'sd1 <<< 21;
  localparam logic signed [47:0] VRound = 48'sd1 <<< 25;
  localparam logic signed [39:0] RRound = 40'sd1 <<< 12;
  token_t t3_q;
  logic signed [WWidth-1:0] wx_3_q, wz_3_q, v_3_q;
  logic signed [46:0] cc_3_q, ss_3_q;
  logic signed [WWidth-1:0] fs_3_q, fc_3_q, ls_3_q, lc_3_q;
  logic signed [UnitWidth-1:0] wave_sin_3_q, wave_cos_3_q;

  function automatic logic signed [WWidth-1:0] range_term(logic signed [27:0] high,
                                                          logic signed [27:0] low);
    return WWidth'(((40'(high) <<< Split) + 40'(low) + RRound) >>> 13);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t3_q <= '0;
    end else begin
      t3_q <= t2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    wx_3_q       <= WWidth'(((44'(kx_hi_2_q) <<< ScaleSplit) + 44'(kx_lo_2_q) + WRound) >>> 22);
    wz_3_q       <= WWidth'(((44'(kz_hi_2_q) <<< ScaleSplit) + 44'(kz_lo_2_q) + WRound) >>> 22);
    v_3_q        <= WWidth'(((48'(kv_hi_2_q) <<< ScaleSplit) + 48'(kv_lo_2_q) + VRound) >>> 26);
    cc_3_q       <= (47'(cc_hi_2_q) <<< Split) + 47'(cc_lo_2_q);
    ss_3_q       <= (47'(ss_hi_2_q) <<< Split) + 47'(ss_lo_2_q);
    fs_3_q       <= range_term(fs_hi_2_q, fs_lo_2_q);
    fc_3_q       <= range_term(fc_hi_2_q, fc_lo_2_q);
    ls_3_q       <= range_term(ls_hi_2_q, ls_lo_2_q);
    lc_3_q       <= range_term(lc_hi_2_q, lc_lo_2_q);
    wave_sin_3_q <= wave_sin_2_q;
    wave_cos_3_q <= wave_cos_2_q;
  end

  // Stage 4: cosine of the angle difference, focal offsets from the source, and the
  // diverging constants, less the source distance and the range
  localparam logic signed [46:0] CosRound = 47'sd1 <<< 19;
  token_t t4_q;
  logic signed [CosWidth-1:0] cd_4_q;
  logic signed [GWidth-1:0] gxf_4_q, gzf_4_q, gxl_4_q, gzl_4_q;
  logic signed [34:0] xs_hi_4_q, xs_lo_4_q, zc_hi_4_q, zc_lo_4_q;
  logic signed [LimitWidth-1:0] const_first_4_q, const_final_4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t4_q <= '0;
    end else begin
      t4_q <= t3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    cd_4_q <= CosWidth'((cc_3_q + ss_3_q + CosRound) >>> 20);
    gxf_4_q <= GWidth'(wx_3_q) + GWidth'(fs_3_q);
    gzf_4_q <= GWidth'(wz_3_q) + GWidth'(fc_3_q);
    gxl_4_q <= GWidth'(wx_3_q) + GWidth'(ls_3_q);
    gzl_4_q <= GWidth'(wz_3_q) + GWidth'(lc_3_q);
    xs_hi_4_q <= wx_3_q * (Split + 1)'(wave_sin_3_q >>> Split);
    xs_lo_4_q <= wx_3_q * signed'({1'b0, wave_sin_3_q[Split-1:0]});
    zc_hi_4_q <= wz_3_q * (Split + 1)'(wave_cos_3_q >>> Split);
    zc_lo_4_q <= wz_3_q * signed'({1'b0, wave_cos_3_q[Split-1:0]});
    const_first_4_q <= t3_q.offset - LimitWidth'(v_3_q) -
        LimitWidth'({t3_q.first, 7'b0}) + LimitWidth'(TermMargin);
    const_final_4_q <= LimitWidth'(v_3_q) + LimitWidth'({t3_q.final_depth, 7'b0}) - t3_q.offset +
        LimitWidth'(TermMargin);
  end

  // Stage 5: plane products along the wave, slope partials, magnitudes
  token_t t5_q;
  logic signed [46:0] xs_5_q, zc_5_q;
  logic signed [CosWidth-1:0] slope;
  logic signed [27:0] sf_hi_5_q, sf_lo_5_q, sl_hi_5_q, sl_lo_5_q;
  logic [GMagWidth-1:0] mxf_5_q, mzf_5_q, mxl_5_q, mzl_5_q;
  logic signed [LimitWidth-1:0] const_first_5_q, const_final_5_q;

  function automatic logic [GMagWidth-1:0] magnitude(logic signed [GWidth-1:0] value);
    return value[GWidth-1] ? GMagWidth'(-value) : GMagWidth'(value);
  endfunction

  // cos(theta - alpha) - 1 in 20 fraction bits
  assign slope = cd_4_q - CosWidth'(1 << 20);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t5_q <= '0;
    end else begin
      t5_q <= t4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    xs_5_q          <= (47'(xs_hi_4_q) <<< Split) + 47'(xs_lo_4_q);
    zc_5_q          <= (47'(zc_hi_4_q) <<< Split) + 47'(zc_lo_4_q);
    sf_hi_5_q       <= signed'({1'b0, t4_q.first}) * (Split + 1)'(slope >>> Split);
    sf_lo_5_q       <= signed'({1'b0, t4_q.first}) * signed'({1'b0, slope[Split-1:0]});
    sl_hi_5_q       <= signed'({1'b0, t4_q.final_depth}) * (Split + 1)'(slope >>> Split);
    sl_lo_5_q       <= signed'({1'b0, t4_q.final_depth}) * signed'({1'b0, slope[Split-1:0]});
    mxf_5_q         <= magnitude(gxf_4_q);
    mzf_5_q         <= magnitude(gzf_4_q);
    mxl_5_q         <= magnitude(gxl_4_q);
    mzl_5_q         <= magnitude(gzl_4_q);
    const_first_5_q <= const_first_4_q;
    const_final_5_q <= const_final_4_q;
  end

  // Stage 6: plane offset along the wave and slope terms, square partials
  localparam logic signed [46:0] PlaneRound = 47'sd1 <<< 19;
  localparam int unsigned HiWidth = GMagWidth - Split;
  token_t t6_q;
  logic signed [WWidth-1:0] slope_first_6_q, slope_final_6_q;
  logic signed [LimitWidth-1:0] along_6_q;
  logic [3:0][2*HiWidth-1:0] square_hh_6_q;
  logic [3:0][HiWidth+Split-1:0] square_hl_6_q;
  logic [3:0][2*Split-1:0] square_ll_6_q;
  logic [3:0][GMagWidth-1:0] mags_5;
  logic signed [LimitWidth-1:0] const_first_6_q, const_final_6_q;

  assign mags_5 = {mzl_5_q, mxl_5_q, mzf_5_q, mxf_5_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t6_q <= '0;
    end else begin
      t6_q <= t5_q;
    end
  end

  always_ff @(posedge clk_i) begin
    along_6_q       <= LimitWidth'((xs_5_q + zc_5_q + PlaneRound) >>> 20);
    slope_first_6_q <= range_term(sf_hi_5_q, sf_lo_5_q);
    slope_final_6_q <= range_term(sl_hi_5_q, sl_lo_5_q);
    for (int i = 0; i < 4; i++) begin
      square_hh_6_q[i] <= mags_5[i][GMagWidth-1:Split] * mags_5[i][GMagWidth-1:Split];
      square_hl_6_q[i] <= mags_5[i][GMagWidth-1:Split] * mags_5[i][Split-1:0];
      square_ll_6_q[i] <= mags_5[i][Split-1:0] * mags_5[i][Split-1:0];
    end
    const_first_6_q <= const_first_5_q;
    const_final_6_q <= const_final_5_q;
  end

  // Stage 7: plane terms with the offset, squares
  localparam int unsigned SquareWidth = 2 * GMagWidth;
  token_t t7_q;
  logic signed [LimitWidth-1:0] newest_7_q, oldest_7_q;
  logic [3:0][SquareWidth-1:0] square_7_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t7_q <= '0;
    end else begin
      t7_q <= t6_q;
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (t6_q.kind)
      WavePlane: begin
        newest_7_q <= t6_q.offset + along_6_q + LimitWidth'(slope_first_6_q) +
            LimitWidth'(TermMargin);
        oldest_7_q <= LimitWidth'(TermMargin) - t6_q.offset - along_6_q -
            LimitWidth'(slope_final_6_q);
      end
      WaveDiverging: begin
        newest_7_q <= const_first_6_q;
        oldest_7_q <= const_final_6_q;
      end
      default: begin
        newest_7_q <= t6_q.offset;
        oldest_7_q <= -t6_q.offset;
      end
    endcase
    for (int i = 0; i < 4; i++) begin
      square_7_q[i] <= (SquareWidth'(square_hh_6_q[i]) << (2 * Split)) +
          (SquareWidth'(square_hl_6_q[i]) << (Split + 1)) + SquareWidth'(square_ll_6_q[i]);
    end
  end

  // Stage 8: distances squared, then the square roots
  localparam int unsigned TagWidth = 2 * LimitWidth + BeamWidth + 3;
  // The offset and depths are spent by stage 7
  /* verilator lint_off UNUSEDSIGNAL */
  token_t t8_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2*RootWidth-1:0] radicand_first_8_q, radicand_final_8_q;
  logic signed [LimitWidth-1:0] newest_8_q, oldest_8_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t8_q <= '0;
    end else begin
      t8_q <= t7_q;
    end
  end

  always_ff @(posedge clk_i) begin
    radicand_first_8_q <= (t7_q.kind == WaveDiverging) ?
        (2 * RootWidth)'(square_7_q[0]) + (2 * RootWidth)'(square_7_q[1]) : '0;
    radicand_final_8_q <= (t7_q.kind == WaveDiverging) ?
        (2 * RootWidth)'(square_7_q[2]) + (2 * RootWidth)'(square_7_q[3]) : '0;
    newest_8_q <= newest_7_q;
    oldest_8_q <= oldest_7_q;
  end

  logic root_busy;
  logic root_valid;
  logic [RootWidth-1:0] root_first, root_final;
  logic [TagWidth-1:0] root_tag;
  logic final_busy, final_valid;
  logic unused_final_tag;

  szb_sqrt #(
      .RootWidth(RootWidth),
      .TagWidth (TagWidth)
  ) u_sqrt_first (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(t8_q.valid),
      .radicand_i(radicand_first_8_q),
      .tag_i({newest_8_q, oldest_8_q, t8_q.beam, t8_q.used, t8_q.last, t8_q.kind == WaveDiverging}),
      .busy_o(root_busy),
      .valid_o(root_valid),
      .root_o(root_first),
      .tag_o(root_tag)
  );

  szb_sqrt #(
      .RootWidth(RootWidth),
      .TagWidth (1)
  ) u_sqrt_final (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (t8_q.valid),
      .radicand_i(radicand_final_8_q),
      .tag_i     (1'b0),
      .busy_o    (final_busy),
      .valid_o   (final_valid),
      .root_o    (root_final),
      .tag_o     (unused_final_tag)
  );

  // Stage after the roots: the pair's terms
  logic signed [LimitWidth-1:0] tag_newest, tag_oldest;
  logic [BeamWidth-1:0] tag_beam;
  logic tag_used, tag_last, tag_diverging;
  logic term_valid_q, term_used_q, term_last_q;
  logic [BeamWidth-1:0] term_beam_q;
  logic signed [LimitWidth-1:0] term_newest_q, term_oldest_q;

  assign {tag_newest, tag_oldest, tag_beam, tag_used, tag_last, tag_diverging} = root_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q  <= 1'b0;
      term_used_q   <= 1'b0;
      term_last_q   <= 1'b0;
      term_beam_q   <= '0;
      term_newest_q <= '0;
      term_oldest_q <= '0;
    end else begin
      term_valid_q <= root_valid;
      if (root_valid) begin
        term_used_q   <= tag_used;
        term_last_q   <= tag_last;
        term_beam_q   <= tag_beam;
        term_newest_q <= tag_newest + (tag_diverging ? LimitWidth'(root_first) : '0);
        term_oldest_q <= tag_oldest - (tag_diverging ? LimitWidth'(root_final) : '0);
      end
    end
  end

  // Largest terms per beam over the used pairs
  logic [Cfg.NumBeams-1:0] seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q       <= '0;
      beams_done_o <= '0;
      oldest_o     <= '0;
      newest_o     <= '0;
    end else if (start_i) begin
      seen_q       <= '0;
      beams_done_o <= '0;
      oldest_o     <= '0;
      newest_o     <= '0;
    end else if (term_valid_q) begin
      if (term_used_q) begin
        seen_q[term_beam_q] <= 1'b1;
        if (!seen_q[term_beam_q] || term_newest_q > newest_o[term_beam_q]) begin
          newest_o[term_beam_q] <= term_newest_q;
        end
        if (!seen_q[term_beam_q] || term_oldest_q > oldest_o[term_beam_q]) begin
          oldest_o[term_beam_q] <= term_oldest_q;
        end
      end
      if (term_last_q) begin
        beams_done_o <= 3'(term_beam_q) + 3'd1;
      end
    end
  end

  // Virtual sources too close to a beam origin
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_bad_o <= 1'b0;
    end else if (clear_i) begin
      source_bad_o <= 1'b0;
    end else if (t2_q.used && source_near_2_q) begin
      source_bad_o <= 1'b1;
    end
  end

  assign busy_o = walking_q || t1_q.valid || t2_q.valid || t3_q.valid || t4_q.valid ||
      t5_q.valid || t6_q.valid || t7_q.valid || t8_q.valid || root_busy || term_valid_q;

  logic unused_final;
  assign unused_final = ^{final_busy, final_valid, unused_final_tag};

`ifndef SYNTHESIS
  // Lint counts the disable condition as a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o)
  else $error("szb_valid_pair: start while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) root_valid == final_valid)
  else $error("szb_valid_pair: square roots out of step");
  assert property (@(posedge clk_i) disable iff (!rst_ni) t1_q.valid |-> 32'(t1_q.beam) < Cfg.NumBeams)
  else $error("szb_valid_pair: beam out of range");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
