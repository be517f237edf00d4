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
    output logic wave_re_o,
    output logic [TxWidth-1:0] wave_raddr_o,
    input szb_valid_pkg::szb_valid_wave_t wave_i,
    input logic source_valid_i,
    input logic [2*MagWidth-1:0] source_square_i,
    input logic [TxWidth-1:0] source_profile_i,
    output logic source_valid_o,
    output logic [MagWidth-1:0] source_root_o,
    output logic [TxWidth-1:0] source_profile_o,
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
  import szb_valid_pkg::PairPhases;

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

  // Shared multipliers: three wide ones for the scale and direction products, one each for the
  // plane and slope products, two for the squares
  localparam int unsigned WideA = 22;
  localparam int unsigned WideB = 14;
  localparam int unsigned WideP = WideA + WideB;
  localparam int unsigned NumWide = 3;
  localparam int unsigned WideProducts = 18;
  localparam int unsigned SquareProducts = 12;
  localparam int unsigned PhaseBits = $clog2(PairPhases);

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

  // Every stage holds its token for a whole round of phases, and the multipliers of a stage
  // take one operand pair per phase
  logic [PhaseBits-1:0] phase_q;
  logic advance;

  assign advance = phase_q == PhaseBits'(PairPhases - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (start_i || advance) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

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
    end else if (walking_q && advance) begin
      walk_tx_q <= walk_tx_q + 1'b1;
      if (walk_last) begin
        walk_beam_q <= walk_beam_q + 1'b1;
        if (32'(walk_beam_q) + 1 >= 32'(beam_count_i)) begin
          walking_q <= 1'b0;
        end
      end
    end
  end

  // Wave table row, read one cycle before the stage 1 load
  szb_valid_pkg::szb_valid_wave_t wave;

  assign wave_re_o = walking_q && phase_q == PhaseBits'(PairPhases - 2);
  assign wave_raddr_o = walk_tx_q;
  assign wave = wave_i;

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

  assign diverging = wave.kind == WaveDiverging;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_q <= '0;
    end else if (start_i) begin
      t1_q <= '0;
    end else if (advance) begin
      t1_q.valid       <= walking_q;
      t1_q.used        <= walking_q && pairs_i[walk_tx_q];
      t1_q.last        <= walk_last;
      t1_q.beam        <= walk_beam_q;
      t1_q.kind        <= wave.kind;
      t1_q.offset      <= wave.offset;
      t1_q.first       <= depth_first;
      t1_q.final_depth <= depth_final;
    end
  end

  // Datapath registers follow the token and need no reset
  always_ff @(posedge clk_i) begin
    if (advance) begin
      dx_1_q <= 17'(beams_i[walk_beam_q].origin_x) - (diverging ? 17'(wave.a) : 17'sd0);
      dz_1_q <= 17'(beams_i[walk_beam_q].origin_z) - (diverging ? 17'(wave.b) : 17'sd0);
      source_gap_1_q <= 22'(beams_i[walk_beam_q].origin_z) - 22'(wave.b);
      mag_1_q <= diverging ? wave.mag : '0;
      sin_1_q <= beams_i[walk_beam_q].sin;
      cos_1_q <= beams_i[walk_beam_q].cos;
      wave_sin_1_q <= wave.a;
      wave_cos_1_q <= wave.b;
    end
  end

  // Stage 2 operands: scale, direction and range products, six per wide multiplier
  logic signed [WideB-1:0] scale_hi, scale_lo;
  logic signed [WideB-1:0] wave_cos_hi, wave_cos_lo, wave_sin_hi, wave_sin_lo;
  logic signed [WideB-1:0] sin_hi, sin_lo, cos_hi, cos_lo;
  logic signed [WideA-1:0] first_1, final_1;
  logic signed [WideA-1:0] wide_a[NumWide];
  logic signed [WideB-1:0] wide_b[NumWide];
  logic signed [WideP-1:0] wide_product[NumWide];
  logic signed [WideP-1:0] product_2_q[WideProducts];

  assign scale_hi = signed'({1'b0, scale_i[szb_valid_pkg::ScaleWidth-1:ScaleSplit]});
  assign scale_lo = signed'({1'b0, scale_i[ScaleSplit-1:0]});
  assign wave_cos_hi = WideB'(wave_cos_1_q >>> Split);
  assign wave_cos_lo = WideB'(signed'({1'b0, wave_cos_1_q[Split-1:0]}));
  assign wave_sin_hi = WideB'(wave_sin_1_q >>> Split);
  assign wave_sin_lo = WideB'(signed'({1'b0, wave_sin_1_q[Split-1:0]}));
  assign sin_hi = WideB'(sin_1_q >>> Split);
  assign sin_lo = WideB'(signed'({1'b0, sin_1_q[Split-1:0]}));
  assign cos_hi = WideB'(cos_1_q >>> Split);
  assign cos_lo = WideB'(signed'({1'b0, cos_1_q[Split-1:0]}));
  assign first_1 = WideA'(signed'({1'b0, t1_q.first}));
  assign final_1 = WideA'(signed'({1'b0, t1_q.final_depth}));

  always_comb begin
    for (int m = 0; m < NumWide; m++) begin
      wide_a[m] = '0;
      wide_b[m] = '0;
    end
    unique case (phase_q)
      PhaseBits'(0): begin
        wide_a[0] = WideA'(dx_1_q);
        wide_b[0] = scale_hi;
        wide_a[1] = cos_1_q;
        wide_b[1] = wave_cos_hi;
        wide_a[2] = first_1;
        wide_b[2] = sin_hi;
      end
      PhaseBits'(1): begin
        wide_a[0] = WideA'(dx_1_q);
        wide_b[0] = scale_lo;
        wide_a[1] = cos_1_q;
        wide_b[1] = wave_cos_lo;
        wide_a[2] = first_1;
        wide_b[2] = sin_lo;
      end
      PhaseBits'(2): begin
        wide_a[0] = WideA'(dz_1_q);
        wide_b[0] = scale_hi;
        wide_a[1] = sin_1_q;
        wide_b[1] = wave_sin_hi;
        wide_a[2] = first_1;
        wide_b[2] = cos_hi;
      end
      PhaseBits'(3): begin
        wide_a[0] = WideA'(dz_1_q);
        wide_b[0] = scale_lo;
        wide_a[1] = sin_1_q;
        wide_b[1] = wave_sin_lo;
        wide_a[2] = first_1;
        wide_b[2] = cos_lo;
      end
      PhaseBits'(4): begin
        wide_a[0] = WideA'(signed'({1'b0, mag_1_q}));
        wide_b[0] = scale_hi;
        wide_a[1] = final_1;
        wide_b[1] = sin_hi;
        wide_a[2] = final_1;
        wide_b[2] = cos_hi;
      end
      PhaseBits'(5): begin
        wide_a[0] = WideA'(signed'({1'b0, mag_1_q}));
        wide_b[0] = scale_lo;
        wide_a[1] = final_1;
        wide_b[1] = sin_lo;
        wide_a[2] = final_1;
        wide_b[2] = cos_lo;
      end
      default: ;
    endcase
  end

  for (genvar m = 0; m < NumWide; m++) begin : g_wide
    assign wide_product[m] = wide_a[m] * wide_b[m];
  end

  // Products land in slot 6 m + phase, read at the advance
  always_ff @(posedge clk_i) begin
    if (phase_q < PhaseBits'(6)) begin
      for (int m = 0; m < NumWide; m++) begin
        product_2_q[6*m+int'(phase_q)] <= wide_product[m];
      end
    end
  end

  // Stage 3: scaled offsets, source distance, direction products, range along the beam
  localparam logic signed [43:0] WRound = 44'sd1 <<< 21;
  localparam logic signed [47:0] VRound = 48'sd1 <<< 25;
  localparam logic signed [39:0] RRound = 40'sd1 <<< 12;
  token_t t3_q;
  logic   source_near_3_q;
  logic signed [WWidth-1:0] wx_3_q, wz_3_q, v_3_q;
  logic signed [46:0] cc_3_q, ss_3_q;
  logic signed [WWidth-1:0] fs_3_q, fc_3_q, ls_3_q, lc_3_q;
  logic signed [UnitWidth-1:0] wave_sin_3_q, wave_cos_3_q;

  function automatic logic signed [WWidth-1:0] range_term(logic signed [WideP-1:0] high,
                                                          logic signed [WideP-1:0] low);
    return WWidth'(((40'(high) <<< Split) + 40'(low) + RRound) >>> 13);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t3_q            <= '0;
      source_near_3_q <= 1'b0;
    end else if (start_i) begin
      t3_q            <= '0;
      source_near_3_q <= 1'b0;
    end else if (advance) begin
      t3_q <= t1_q;
      // The virtual-source bound, 17 (oz - zv) >= 4 c
      source_near_3_q <= t1_q.kind == WaveDiverging &&
          source_gap_1_q * SourceFactor < 22'(signed'({4'b0, speed_i, 2'b0}));
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      wx_3_q <= WWidth'(((44'(product_2_q[0]) <<< ScaleSplit) + 44'(product_2_q[1]) + WRound) >>> 22);
      wz_3_q <= WWidth'(((44'(product_2_q[2]) <<< ScaleSplit) + 44'(product_2_q[3]) + WRound) >>> 22);
      v_3_q <= WWidth'(((48'(product_2_q[4]) <<< ScaleSplit) + 48'(product_2_q[5]) + VRound) >>> 26);
      cc_3_q <= (47'(product_2_q[6]) <<< Split) + 47'(product_2_q[7]);
      ss_3_q <= (47'(product_2_q[8]) <<< Split) + 47'(product_2_q[9]);
      ls_3_q <= range_term(product_2_q[10], product_2_q[11]);
      lc_3_q <= range_term(product_2_q[16], product_2_q[17]);
      fs_3_q <= range_term(product_2_q[12], product_2_q[13]);
      fc_3_q <= range_term(product_2_q[14], product_2_q[15]);
      wave_sin_3_q <= wave_sin_1_q;
      wave_cos_3_q <= wave_cos_1_q;
    end
  end

  // Stage 4 products along the wave, one per phase
  localparam int unsigned PlaneA = WWidth;
  localparam int unsigned PlaneB = Split + 1;
  logic signed [PlaneA-1:0] plane_a;
  logic signed [PlaneB-1:0] plane_b;
  logic signed [PlaneA+PlaneB-1:0] plane_product;
  logic signed [PlaneA+PlaneB-1:0] plane_4_q[4];

  always_comb begin
    unique case (phase_q)
      PhaseBits'(0): begin
        plane_a = wx_3_q;
        plane_b = PlaneB'(wave_sin_3_q >>> Split);
      end
      PhaseBits'(1): begin
        plane_a = wx_3_q;
        plane_b = signed'({1'b0, wave_sin_3_q[Split-1:0]});
      end
      PhaseBits'(2): begin
        plane_a = wz_3_q;
        plane_b = PlaneB'(wave_cos_3_q >>> Split);
      end
      default: begin
        plane_a = wz_3_q;
        plane_b = signed'({1'b0, wave_cos_3_q[Split-1:0]});
      end
    endcase
  end

  assign plane_product = plane_a * plane_b;

  always_ff @(posedge clk_i) begin
    if (phase_q < PhaseBits'(4)) begin
      plane_4_q[phase_q[1:0]] <= plane_product;
    end
  end

  // Stage 4: cosine of the angle difference, focal offsets from the source, the diverging
  // constants less the source distance and the range, and the plane products
  localparam logic signed [46:0] CosRound = 47'sd1 <<< 19;
  token_t t4_q;
  logic signed [CosWidth-1:0] cd_4_q;
  logic signed [GWidth-1:0] gxf_4_q, gzf_4_q, gxl_4_q, gzl_4_q;
  logic signed [46:0] xs_4_q, zc_4_q;
  logic signed [LimitWidth-1:0] const_first_4_q, const_final_4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t4_q <= '0;
    end else if (start_i) begin
      t4_q <= '0;
    end else if (advance) begin
      t4_q <= t3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      cd_4_q <= CosWidth'((cc_3_q + ss_3_q + CosRound) >>> 20);
      gxf_4_q <= GWidth'(wx_3_q) + GWidth'(fs_3_q);
      gzf_4_q <= GWidth'(wz_3_q) + GWidth'(fc_3_q);
      gxl_4_q <= GWidth'(wx_3_q) + GWidth'(ls_3_q);
      gzl_4_q <= GWidth'(wz_3_q) + GWidth'(lc_3_q);
      xs_4_q <= (47'(plane_4_q[0]) <<< Split) + 47'(plane_4_q[1]);
      zc_4_q <= (47'(plane_4_q[2]) <<< Split) + 47'(plane_4_q[3]);
      const_first_4_q <= t3_q.offset - LimitWidth'(v_3_q) -
          LimitWidth'({t3_q.first, 7'b0}) + LimitWidth'(TermMargin);
      const_final_4_q <= LimitWidth'(v_3_q) + LimitWidth'({t3_q.final_depth, 7'b0}) -
          t3_q.offset + LimitWidth'(TermMargin);
    end
  end

  // Stage 5 slope products, one per phase, of cos(theta - alpha) - 1 in 20 fraction bits
  localparam int unsigned SlopeA = LineDepthWidth + 1;
  logic signed [CosWidth-1:0] slope;
  logic signed [SlopeA-1:0] slope_a;
  logic signed [Split:0] slope_b;
  logic signed [SlopeA+Split:0] slope_product;
  logic signed [SlopeA+Split:0] slope_5_q[4];

  assign slope = cd_4_q - CosWidth'(1 << 20);

  always_comb begin
    slope_a = phase_q[1] ? signed'({1'b0, t4_q.final_depth}) : signed'({1'b0, t4_q.first});
    slope_b = phase_q[0] ? signed'({1'b0, slope[Split-1:0]}) : (Split + 1)'(slope >>> Split);
  end

  assign slope_product = slope_a * slope_b;

  always_ff @(posedge clk_i) begin
    if (phase_q < PhaseBits'(4)) begin
      slope_5_q[phase_q[1:0]] <= slope_product;
    end
  end

  // Stage 5: plane offset along the wave, slope terms, magnitudes
  localparam logic signed [46:0] PlaneRound = 47'sd1 <<< 19;
  token_t t5_q;
  logic signed [LimitWidth-1:0] along_5_q;
  logic signed [WWidth-1:0] slope_first_5_q, slope_final_5_q;
  logic [3:0][GMagWidth-1:0] mag_5_q;
  logic signed [LimitWidth-1:0] const_first_5_q, const_final_5_q;

  function automatic logic [GMagWidth-1:0] magnitude(logic signed [GWidth-1:0] value);
    return value[GWidth-1] ? GMagWidth'(-value) : GMagWidth'(value);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t5_q <= '0;
    end else if (start_i) begin
      t5_q <= '0;
    end else if (advance) begin
      t5_q <= t4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      along_5_q <= LimitWidth'((xs_4_q + zc_4_q + PlaneRound) >>> 20);
      slope_first_5_q <= WWidth'(((40'(slope_5_q[0]) <<< Split) + 40'(slope_5_q[1]) + RRound) >>> 13);
      slope_final_5_q <= WWidth'(((40'(slope_5_q[2]) <<< Split) + 40'(slope_5_q[3]) + RRound) >>> 13);
      mag_5_q <= {magnitude(gzl_4_q), magnitude(gxl_4_q), magnitude(gzf_4_q), magnitude(gxf_4_q)};
      const_first_5_q <= const_first_4_q;
      const_final_5_q <= const_final_4_q;
    end
  end

  // Stage 6 square partials, high by high, high by low and low by low of each magnitude
  localparam int unsigned SquareWidth = 2 * GMagWidth;
  localparam int unsigned PartWidth = 2 * Split;
  logic [Split-1:0] part_a[2];
  logic [Split-1:0] part_b[2];
  logic [PartWidth-1:0] part_product[2];
  logic [PartWidth-1:0] part_6_q[SquareProducts];

  // Slot 6 m + phase holds partial phase % 3 of magnitude 2 m + phase / 3
  always_comb begin
    for (int m = 0; m < 2; m++) begin
      logic [GMagWidth-1:0] value;
      value = mag_5_q[2*m+((phase_q>=PhaseBits'(3))?1 : 0)];
      unique case (phase_q)
        PhaseBits'(0), PhaseBits'(3): begin
          part_a[m] = value[GMagWidth-1:Split];
          part_b[m] = value[GMagWidth-1:Split];
        end
        PhaseBits'(1), PhaseBits'(4): begin
          part_a[m] = value[GMagWidth-1:Split];
          part_b[m] = value[Split-1:0];
        end
        default: begin
          part_a[m] = value[Split-1:0];
          part_b[m] = value[Split-1:0];
        end
      endcase
    end
  end

  for (genvar m = 0; m < 2; m++) begin : g_part
    assign part_product[m] = part_a[m] * part_b[m];
  end

  always_ff @(posedge clk_i) begin
    if (phase_q < PhaseBits'(6)) begin
      for (int m = 0; m < 2; m++) begin
        part_6_q[6*m+int'(phase_q)] <= part_product[m];
      end
    end
  end

  // Stage 6: terms by kind and squares
  token_t t6_q;
  logic signed [LimitWidth-1:0] newest_6_q, oldest_6_q;
  logic [3:0][SquareWidth-1:0] square_6_q;

  function automatic logic [SquareWidth-1:0] square_sum(
      logic [PartWidth-1:0] high, logic [PartWidth-1:0] middle, logic [PartWidth-1:0] low);
    return (SquareWidth'(high) << (2 * Split)) + (SquareWidth'(middle) << (Split + 1)) +
        SquareWidth'(low);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t6_q <= '0;
    end else if (start_i) begin
      t6_q <= '0;
    end else if (advance) begin
      t6_q <= t5_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      unique case (t5_q.kind)
        WavePlane: begin
          newest_6_q <= t5_q.offset + along_5_q + LimitWidth'(slope_first_5_q) +
              LimitWidth'(TermMargin);
          oldest_6_q <= LimitWidth'(TermMargin) - t5_q.offset - along_5_q -
              LimitWidth'(slope_final_5_q);
        end
        WaveDiverging: begin
          newest_6_q <= const_first_5_q;
          oldest_6_q <= const_final_5_q;
        end
        default: begin
          newest_6_q <= t5_q.offset;
          oldest_6_q <= -t5_q.offset;
        end
      endcase
      for (int i = 0; i < 4; i++) begin
        square_6_q[i] <= square_sum(part_6_q[3*i], part_6_q[3*i+1], part_6_q[3*i+2]);
      end
    end
  end

  // Stage 7: distances squared
  localparam int unsigned HeldWidth = 2 * LimitWidth + BeamWidth + 3;
  // Tokens in the square root at once, its latency over the token spacing rounded up
  localparam int unsigned HeldTokens = 4;
  localparam int unsigned HeldIndexWidth = $clog2(HeldTokens);
  localparam int unsigned TagWidth = (HeldIndexWidth + 1 > TxWidth) ? HeldIndexWidth + 1 : TxWidth;
  // The offset and depths are spent by stage 6
  /* verilator lint_off UNUSEDSIGNAL */
  token_t t7_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2*RootWidth-1:0] radicand_first_7_q, radicand_final_7_q;
  logic signed [LimitWidth-1:0] newest_7_q, oldest_7_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t7_q <= '0;
    end else if (start_i) begin
      t7_q <= '0;
    end else if (advance) begin
      t7_q <= t6_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      radicand_first_7_q <= (t6_q.kind == WaveDiverging) ?
          (2 * RootWidth)'(square_6_q[0]) + (2 * RootWidth)'(square_6_q[1]) : '0;
      radicand_final_7_q <= (t6_q.kind == WaveDiverging) ?
          (2 * RootWidth)'(square_6_q[2]) + (2 * RootWidth)'(square_6_q[3]) : '0;
      newest_7_q <= newest_6_q;
      oldest_7_q <= oldest_6_q;
    end
  end

  // One square root takes the first distance in phase 0 and the last in phase 1. Between
  // walks it also takes the source distances of the wave table.
  logic root_issue;
  logic root_busy;
  logic root_out;
  logic root_valid;
  logic [RootWidth-1:0] root;
  logic [TagWidth:0] root_tag_in, root_tag_out;
  logic [TagWidth-1:0] root_tag;
  logic root_source;

  // The token's terms wait in a slot while its distances are in the square root
  logic [HeldIndexWidth-1:0] held_index_q;
  logic [HeldWidth-1:0] held_q[HeldTokens];

  assign root_issue = t7_q.valid && phase_q < PhaseBits'(2);
  assign root_tag_in = root_issue ? {1'b0, TagWidth'({held_index_q, phase_q[0]})} :
      {1'b1, TagWidth'(source_profile_i)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_index_q <= '0;
    end else if (root_issue && phase_q[0]) begin
      held_index_q <= held_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (root_issue && !phase_q[0]) begin
      held_q[held_index_q] <= {
        newest_7_q, oldest_7_q, t7_q.beam, t7_q.used, t7_q.last, t7_q.kind == WaveDiverging
      };
    end
  end

  szb_sqrt #(
      .RootWidth(RootWidth),
      .TagWidth (TagWidth + 1)
  ) u_sqrt (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(root_issue || source_valid_i),
      .radicand_i(!root_issue ? (2 * RootWidth)'(source_square_i) :
                  phase_q[0] ? radicand_final_7_q : radicand_first_7_q),
      .tag_i(root_tag_in),
      .busy_o(root_busy),
      .valid_o(root_out),
      .root_o(root),
      .tag_o(root_tag_out)
  );

  assign {root_source, root_tag} = root_tag_out;
  assign root_valid = root_out && !root_source;
  assign source_valid_o = root_out && root_source;
  assign source_root_o = MagWidth'(root);
  assign source_profile_o = TxWidth'(root_tag);

  // Stage after the root of the last distance: the pair's terms
  logic signed [LimitWidth-1:0] tag_newest, tag_oldest;
  logic [BeamWidth-1:0] tag_beam;
  logic tag_used, tag_last, tag_diverging, tag_final;
  logic [RootWidth-1:0] root_first_q;
  logic term_valid_q, term_used_q, term_last_q;
  logic [BeamWidth-1:0] term_beam_q;
  logic signed [LimitWidth-1:0] term_newest_q, term_oldest_q;

  logic [HeldIndexWidth-1:0] tag_index;

  assign {tag_index, tag_final} = (HeldIndexWidth + 1)'(root_tag);
  assign {tag_newest, tag_oldest, tag_beam, tag_used, tag_last, tag_diverging} = held_q[tag_index];

  always_ff @(posedge clk_i) begin
    if (root_valid && !tag_final) begin
      root_first_q <= root;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q  <= 1'b0;
      term_used_q   <= 1'b0;
      term_last_q   <= 1'b0;
      term_beam_q   <= '0;
      term_newest_q <= '0;
      term_oldest_q <= '0;
    end else begin
      term_valid_q <= root_valid && tag_final;
      if (root_valid && tag_final) begin
        term_used_q   <= tag_used;
        term_last_q   <= tag_last;
        term_beam_q   <= tag_beam;
        term_newest_q <= tag_newest + (tag_diverging ? LimitWidth'(root_first_q) : '0);
        term_oldest_q <= tag_oldest - (tag_diverging ? LimitWidth'(root) : '0);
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
    end else if (advance && t3_q.used && source_near_3_q) begin
      source_bad_o <= 1'b1;
    end
  end

  assign busy_o = walking_q || t1_q.valid || t3_q.valid || t4_q.valid || t5_q.valid ||
      t6_q.valid || t7_q.valid || root_busy || root_valid || term_valid_q;

`ifndef SYNTHESIS
  // Lint counts the disable condition as a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o)
  else $error("szb_valid_pair: start while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) root_valid && tag_final |-> $past(
      root_valid && !tag_final
  ))
  else $error("szb_valid_pair: last distance without the first");
  assert property (@(posedge clk_i) disable iff (!rst_ni) root_issue |-> !root_valid || phase_q != '0)
  else $error("szb_valid_pair: square root shared out of phase");
  assert property (@(posedge clk_i) disable iff (!rst_ni) t1_q.valid |-> 32'(t1_q.beam) < Cfg.NumBeams)
  else $error("szb_valid_pair: beam out of range");
  // A held token is overwritten only after it left the square root
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   root_issue && !phase_q[0] |-> HeldTokens * PairPhases > RootWidth + 2)
  else $error("szb_valid_pair: too few held tokens for the square root latency");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(root_issue && source_valid_i))
  else $error("szb_valid_pair: source distance during a walk");
  assert property (@(posedge clk_i) disable iff (!rst_ni) source_valid_o |-> root < (1 << MagWidth))
  else $error("szb_valid_pair: source distance out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_q < PhaseBits'(PairPhases))
  else $error("szb_valid_pair: phase out of range");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
