// Ring range pipeline

module szb_valid_geom #(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull,
    localparam int unsigned BeamWidth = (Cfg.NumBeams > 1) ? $clog2(Cfg.NumBeams) : 1
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    output logic                                              accept_o,
    input  logic                                              valid_i,
    input  logic                           [   BeamWidth-1:0] beam_i,
    input  logic                           [            31:0] position_i,
    input  szb_valid_pkg::szb_valid_prof_t                    profile_i,
    input  szb_valid_pkg::szb_valid_beam_t [Cfg.NumBeams-1:0] beams_i,
    output logic                                              busy_o,
    output logic                                              oldest_fail_o,
    output logic                                              newest_fail_o
);

  import szb_valid_pkg::*;

  localparam int unsigned VFrac = SampleFrac + 4;
  localparam int unsigned VWidth = 26;
  localparam int unsigned PWidth = 24;
  localparam int unsigned PFineWidth = PWidth + VFrac - SampleFrac;
  localparam int unsigned AWidth = 26;
  localparam int unsigned MagWidth = 23;
  localparam int unsigned SquareWidth = 2 * MagWidth;
  localparam int unsigned SplitBits = 11;
  localparam int unsigned ScaleSplit = 13;
  localparam int unsigned VShift = ScaleFrac - VFrac;
  localparam int unsigned PShift = UnitFrac + VFrac - SampleFrac;
  localparam int unsigned PFineShift = UnitFrac;
  localparam int unsigned EntryShift = VFrac - SampleFrac + 3;
  localparam logic [RangeWidth-1:0] RangeMax = '1;
  localparam logic [26:0] EntryOffset = 27'(8 << SampleFrac);
  localparam logic [VWidth-1:0] MagMargin = VWidth'(1);
  localparam int unsigned PhaseBits = $clog2(GeomPhases);

  // Every stage holds its element for a round of phases, and an element enters only at the
  // end of a round, so its read is issued the read latency earlier
  logic [PhaseBits-1:0] phase_q;
  logic advance;

  assign advance  = phase_q == PhaseBits'(GeomPhases - 1);
  assign accept_o = phase_q == PhaseBits'((2 * GeomPhases - 1 - ReadLatency) % GeomPhases);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (advance) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  // Token valid and beam by stage
  logic valid_1_q, valid_3_q, valid_4_q, valid_6_q, valid_7_q;
  logic valid_8_q, valid_9_q, valid_11_q, valid_12_q;
  logic [BeamWidth-1:0] beam_1_q, beam_3_q, beam_4_q, beam_6_q, beam_7_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_1_q  <= 1'b0;
      valid_3_q  <= 1'b0;
      valid_4_q  <= 1'b0;
      valid_6_q  <= 1'b0;
      valid_7_q  <= 1'b0;
      valid_8_q  <= 1'b0;
      valid_9_q  <= 1'b0;
      valid_11_q <= 1'b0;
      valid_12_q <= 1'b0;
      beam_1_q   <= '0;
      beam_3_q   <= '0;
      beam_4_q   <= '0;
      beam_6_q   <= '0;
      beam_7_q   <= '0;
    end else if (advance) begin
      valid_1_q  <= valid_i;
      valid_3_q  <= valid_1_q;
      valid_4_q  <= valid_3_q;
      valid_6_q  <= valid_4_q;
      valid_7_q  <= valid_6_q;
      valid_8_q  <= valid_7_q;
      valid_9_q  <= valid_8_q;
      valid_11_q <= valid_9_q;
      valid_12_q <= valid_11_q;
      beam_1_q   <= beam_i;
      beam_3_q   <= beam_1_q;
      beam_4_q   <= beam_3_q;
      beam_6_q   <= beam_4_q;
      beam_7_q   <= beam_6_q;
    end
  end

  // Element offset from the beam origin
  logic signed [16:0] dx_1_q, dz_1_q;
  logic on_origin_1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dx_1_q        <= '0;
      dz_1_q        <= '0;
      on_origin_1_q <= 1'b0;
    end else if (advance && valid_i) begin
      dx_1_q        <= 17'(signed'(position_i[15:0])) - 17'(signed'(beams_i[beam_i].origin_x));
      dz_1_q        <= 17'(signed'(position_i[31:16])) - 17'(signed'(beams_i[beam_i].origin_z));
      on_origin_1_q <= position_i[15:0] == beams_i[beam_i].origin_x;
    end
  end

  // Scale partial products on one multiplier: x high, x low, z high, z low
  logic signed [13:0] scale_hi, scale_lo, scale_part;
  logic signed [16:0] offset_part;
  logic signed [30:0] k_product;
  logic signed [30:0] kx_hi_q, kx_lo_q, kz_hi_q, kz_lo_q;

  assign scale_hi    = signed'({1'b0, profile_i.scale[ScaleWidth-1:ScaleSplit]});
  assign scale_lo    = signed'({1'b0, profile_i.scale[ScaleSplit-1:0]});
  assign scale_part  = phase_q[0] ? scale_lo : scale_hi;
  assign offset_part = phase_q[1] ? dz_1_q : dx_1_q;
  assign k_product   = offset_part * scale_part;

  always_ff @(posedge clk_i) begin
    unique case (phase_q)
      PhaseBits'(0): kx_hi_q <= k_product;
      PhaseBits'(1): kx_lo_q <= k_product;
      PhaseBits'(2): kz_hi_q <= k_product;
      default: kz_lo_q <= k_product;
    endcase
  end

  // Offset in samples, rounded to 12 fraction bits
  localparam logic signed [43:0] VRound = 44'sd1 <<< (VShift - 1);
  logic signed [43:0] vx_full, vz_full;
  logic signed [VWidth-1:0] vx_3_q, vz_3_q;
  logic on_origin_3_q;

  assign vx_full = (44'(kx_hi_q) <<< ScaleSplit) + 44'(kx_lo_q) + VRound;
  assign vz_full = (44'(kz_hi_q) <<< ScaleSplit) + 44'(kz_lo_q) + VRound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vx_3_q        <= '0;
      on_origin_3_q <= 1'b0;
    end else if (advance && valid_1_q) begin
      vx_3_q        <= VWidth'(vx_full >>> VShift);
      on_origin_3_q <= on_origin_1_q;
    end
  end

  // The low z product is registered with the round's last phase, so the z offset is taken one
  // cycle into the next round, which is still before stage 4 reads it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vz_3_q <= '0;
    end else if (phase_q == PhaseBits'(0) && valid_3_q) begin
      vz_3_q <= VWidth'(vz_full >>> VShift);
    end
  end

  // Lower bound of the lateral offset
  logic signed [VWidth-1:0] vx_4_q, vz_4_q;
  logic [VWidth-1:0] lateral_4_q;
  logic on_origin_4_q;
  logic [VWidth-1:0] lateral_pos, lateral_neg;

  assign lateral_pos = vx_3_q - MagMargin;
  assign lateral_neg = ~vx_3_q - (MagMargin - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vx_4_q        <= '0;
      vz_4_q        <= '0;
      lateral_4_q   <= '0;
      on_origin_4_q <= 1'b0;
    end else if (advance && valid_3_q) begin
      vx_4_q        <= vx_3_q;
      vz_4_q        <= vz_3_q;
      on_origin_4_q <= on_origin_3_q;
      if (!vx_3_q[VWidth-1]) begin
        lateral_4_q <= (vx_3_q > signed'(MagMargin)) ? lateral_pos : '0;
      end else begin
        lateral_4_q <= (vx_3_q < -signed'(MagMargin)) ? lateral_neg : '0;
      end
    end
  end

  // Rotation partial products and entry product, three per multiplier
  localparam int unsigned RotWidth = VWidth + 12;
  localparam int unsigned RotA = VWidth + 1;
  localparam int unsigned RotP = RotA + 12;
  localparam int unsigned NumRot = 9;
  logic signed [11:0] sin_hi, sin_lo, cos_hi, cos_lo, fnumber;
  logic [UnitWidth-1:0] sin_4, cos_4;
  logic signed [RotA-1:0] vx_wide, vz_wide, lateral_wide;
  logic signed [RotA-1:0] rot_a[3];
  logic signed [11:0] rot_b[3];
  logic signed [RotP-1:0] rot_product[3];
  logic signed [RotP-1:0] rot_q[NumRot];

  assign sin_4 = beams_i[beam_4_q].sin;
  assign cos_4 = beams_i[beam_4_q].cos;
  assign sin_hi = 12'(signed'(sin_4[UnitWidth-1:SplitBits]));
  assign cos_hi = 12'(signed'(cos_4[UnitWidth-1:SplitBits]));
  assign sin_lo = 12'(signed'({1'b0, sin_4[SplitBits-1:0]}));
  assign cos_lo = 12'(signed'({1'b0, cos_4[SplitBits-1:0]}));
  assign fnumber = 12'(signed'({1'b0, profile_i.fnumber}));
  assign vx_wide = RotA'(vx_4_q);
  assign vz_wide = RotA'(vz_4_q);
  assign lateral_wide = signed'({1'b0, lateral_4_q});

  // Slot 3 m + phase: xs high, xs low, zc high, zc low, xc high, xc low, zs high, zs low, entry
  always_comb begin
    unique case (phase_q)
      PhaseBits'(0): begin
        rot_a[0] = vx_wide;
        rot_b[0] = sin_hi;
        rot_a[1] = vz_wide;
        rot_b[1] = cos_lo;
        rot_a[2] = vz_wide;
        rot_b[2] = sin_hi;
      end
      PhaseBits'(1): begin
        rot_a[0] = vx_wide;
        rot_b[0] = sin_lo;
        rot_a[1] = vx_wide;
        rot_b[1] = cos_hi;
        rot_a[2] = vz_wide;
        rot_b[2] = sin_lo;
      end
      default: begin
        rot_a[0] = vz_wide;
        rot_b[0] = cos_hi;
        rot_a[1] = vx_wide;
        rot_b[1] = cos_lo;
        rot_a[2] = lateral_wide;
        rot_b[2] = fnumber;
      end
    endcase
  end

  for (genvar m = 0; m < 3; m++) begin : g_rot
    assign rot_product[m] = rot_a[m] * rot_b[m];
  end

  always_ff @(posedge clk_i) begin
    if (phase_q < PhaseBits'(3)) begin
      for (int m = 0; m < 3; m++) begin
        rot_q[3*m+int'(phase_q)] <= rot_product[m];
      end
    end
  end

  // Rotation products and entry range
  localparam int unsigned ProdWidth = RotWidth + SplitBits + 1;
  logic signed [ProdWidth-1:0] xs_6_q, zc_6_q, xc_6_q, zs_6_q;
  logic [26:0] entry_6_q;
  logic [VWidth+7:0] entry_product;
  logic on_origin_6_q;

  assign entry_product = (VWidth + 8)'(rot_q[8]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xs_6_q        <= '0;
      zc_6_q        <= '0;
      xc_6_q        <= '0;
      zs_6_q        <= '0;
      entry_6_q     <= '0;
      on_origin_6_q <= 1'b0;
    end else if (advance && valid_4_q) begin
      xs_6_q        <= (ProdWidth'(rot_q[0]) <<< SplitBits) + ProdWidth'(rot_q[1]);
      zc_6_q        <= (ProdWidth'(rot_q[2]) <<< SplitBits) + ProdWidth'(rot_q[3]);
      xc_6_q        <= (ProdWidth'(rot_q[4]) <<< SplitBits) + ProdWidth'(rot_q[5]);
      zs_6_q        <= (ProdWidth'(rot_q[6]) <<< SplitBits) + ProdWidth'(rot_q[7]);
      // Take 2 F# |vx| to 8 fraction bits, rounding down
      entry_6_q     <= 27'(entry_product >> EntryShift) + EntryOffset;
      on_origin_6_q <= on_origin_4_q;
    end
  end

  // Along and across the beam, and the entry range
  localparam logic signed [ProdWidth-1:0] PRound = ProdWidth'(1) <<< (PShift - 1);
  logic signed [ProdWidth-1:0] along_sum, along_full, across_full;
  logic signed [PWidth-1:0] along_7_q, across_7_q;
  logic signed [PFineWidth-1:0] along_fine_7_q;
  logic [RangeWidth-1:0] range_7_q;
  logic [RangeWidth-1:0] entry_sat;

  assign along_sum   = xs_6_q + zc_6_q;
  assign along_full  = along_sum + PRound;
  assign across_full = xc_6_q - zs_6_q + PRound;
  assign entry_sat   = (entry_6_q > 27'(RangeMax)) ? RangeMax : entry_6_q[RangeWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      along_7_q      <= '0;
      along_fine_7_q <= '0;
      across_7_q     <= '0;
      range_7_q      <= '0;
    end else if (advance && valid_6_q) begin
      along_7_q <= PWidth'(along_full >>> PShift);
      // Keep the oldest-sample bound at 12 fraction bits, rounded down
      along_fine_7_q <= PFineWidth'(along_sum >>> PFineShift);
      across_7_q <= PWidth'(across_full >>> PShift);
      if (on_origin_6_q || entry_sat < profile_i.start_half) begin
        range_7_q <= profile_i.start_half;
      end else begin
        range_7_q <= entry_sat;
      end
    end
  end

  // Oldest-sample bound, focal offset and newest-sample allowance
  logic signed [AWidth-1:0] focal_8_q;
  logic signed [LimitWidth-1:0] allow_8_q;
  logic signed [PWidth-1:0] across_8_q;
  logic oldest_8_q, skip_8_q;
  logic signed [LimitWidth-1:0] oldest_limit_8, newest_base_8;

  assign oldest_limit_8 = beams_i[beam_7_q].oldest_limit;
  assign newest_base_8  = beams_i[beam_7_q].newest_base;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      focal_8_q  <= '0;
      allow_8_q  <= '0;
      across_8_q <= '0;
      oldest_8_q <= 1'b0;
      skip_8_q   <= 1'b0;
    end else if (advance && valid_7_q) begin
      focal_8_q  <= AWidth'(signed'({1'b0, range_7_q})) - AWidth'(along_7_q);
      allow_8_q  <= LimitWidth'(signed'({1'b0, range_7_q})) + newest_base_8;
      across_8_q <= across_7_q;
      oldest_8_q <= (LimitWidth + 4)'(along_fine_7_q) > ((LimitWidth + 4)'(oldest_limit_8) <<< 4);
      skip_8_q   <= LimitWidth'(range_7_q) > profile_i.skip_limit;
    end
  end

  // Magnitudes
  logic [MagWidth-1:0] focal_9_q, across_9_q, allow_9_q;
  logic big_9_q, negative_9_q, oldest_9_q, skip_9_q;
  logic [AWidth-1:0] focal_abs;
  logic [PWidth-1:0] across_abs;

  assign focal_abs  = focal_8_q[AWidth-1] ? AWidth'(-focal_8_q) : AWidth'(focal_8_q);
  assign across_abs = across_8_q[PWidth-1] ? PWidth'(-across_8_q) : PWidth'(across_8_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      focal_9_q    <= '0;
      across_9_q   <= '0;
      allow_9_q    <= '0;
      big_9_q      <= 1'b0;
      negative_9_q <= 1'b0;
      oldest_9_q   <= 1'b0;
      skip_9_q     <= 1'b0;
    end else if (advance && valid_8_q) begin
      focal_9_q <= focal_abs[MagWidth-1:0];
      across_9_q <= across_abs[MagWidth-1:0];
      // Saturate the allowance down, which only tightens the check
      allow_9_q <= (allow_8_q >= LimitWidth'(1 << MagWidth)) ? '1 : allow_8_q[MagWidth-1:0];
      big_9_q <= (focal_abs >= AWidth'(1 << MagWidth)) || (across_abs >= PWidth'(1 << MagWidth));
      negative_9_q <= allow_8_q[LimitWidth-1];
      oldest_9_q <= oldest_8_q;
      skip_9_q <= skip_8_q;
    end
  end

  // Square partials, one magnitude per multiplier: high by high, high by low, low by low
  localparam int unsigned HiWidth = MagWidth - SplitBits;
  logic [2:0][MagWidth-1:0] square_in;
  logic [HiWidth-1:0] square_a[3];
  logic [HiWidth-1:0] square_b[3];
  logic [2*HiWidth-1:0] square_product[3];
  logic [2:0][2*HiWidth-1:0] square_hh_q, square_hl_q, square_ll_q;

  assign square_in = {allow_9_q, across_9_q, focal_9_q};

  for (genvar m = 0; m < 3; m++) begin : g_square
    assign square_a[m] = (phase_q == PhaseBits'(2)) ? HiWidth'(square_in[m][SplitBits-1:0]) :
        square_in[m][MagWidth-1:SplitBits];
    assign square_b[m] = (phase_q == PhaseBits'(0)) ? square_in[m][MagWidth-1:SplitBits] :
        HiWidth'(square_in[m][SplitBits-1:0]);
    assign square_product[m] = square_a[m] * square_b[m];

    always_ff @(posedge clk_i) begin
      unique case (phase_q)
        PhaseBits'(0): square_hh_q[m] <= square_product[m];
        PhaseBits'(1): square_hl_q[m] <= square_product[m];
        PhaseBits'(2): square_ll_q[m] <= square_product[m];
        default: ;
      endcase
    end
  end

  // Squares
  logic [SquareWidth-1:0] focal_sq_11_q, across_sq_11_q, allow_sq_11_q;
  logic big_11_q, negative_11_q, oldest_11_q, skip_11_q;

  function automatic logic [SquareWidth-1:0] square_sum(
      logic [2*HiWidth-1:0] high, logic [2*HiWidth-1:0] middle, logic [2*HiWidth-1:0] low);
    return (SquareWidth'(high) << (2 * SplitBits)) + (SquareWidth'(middle) << (SplitBits + 1)) +
        SquareWidth'(low);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      focal_sq_11_q  <= '0;
      across_sq_11_q <= '0;
      allow_sq_11_q  <= '0;
      big_11_q       <= 1'b0;
      negative_11_q  <= 1'b0;
      oldest_11_q    <= 1'b0;
      skip_11_q      <= 1'b0;
    end else if (advance && valid_9_q) begin
      focal_sq_11_q  <= square_sum(square_hh_q[0], square_hl_q[0], square_ll_q[0]);
      across_sq_11_q <= square_sum(square_hh_q[1], square_hl_q[1], square_ll_q[1]);
      allow_sq_11_q  <= square_sum(square_hh_q[2], square_hl_q[2], square_ll_q[2]);
      big_11_q       <= big_9_q;
      negative_11_q  <= negative_9_q;
      oldest_11_q    <= oldest_9_q;
      skip_11_q      <= skip_9_q;
    end
  end

  // Distance squared
  logic [  SquareWidth:0] distance_sq_12_q;
  logic [SquareWidth-1:0] allow_sq_12_q;
  logic big_12_q, negative_12_q, oldest_12_q, skip_12_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      distance_sq_12_q <= '0;
      allow_sq_12_q    <= '0;
      big_12_q         <= 1'b0;
      negative_12_q    <= 1'b0;
      oldest_12_q      <= 1'b0;
      skip_12_q        <= 1'b0;
    end else if (advance && valid_11_q) begin
      distance_sq_12_q <= (SquareWidth + 1)'(focal_sq_11_q) + (SquareWidth + 1)'(across_sq_11_q);
      allow_sq_12_q    <= allow_sq_11_q;
      big_12_q         <= big_11_q;
      negative_12_q    <= negative_11_q;
      oldest_12_q      <= oldest_11_q;
      skip_12_q        <= skip_11_q;
    end
  end

  // Results, one pulse per element and beam
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_fail_o <= 1'b0;
      newest_fail_o <= 1'b0;
    end else begin
      oldest_fail_o <= advance && valid_12_q && oldest_12_q;
      newest_fail_o <= advance && valid_12_q && !skip_12_q &&
          (negative_12_q || big_12_q || distance_sq_12_q > (SquareWidth + 1)'(allow_sq_12_q));
    end
  end

  assign busy_o = valid_1_q || valid_3_q || valid_4_q || valid_6_q || valid_7_q || valid_8_q ||
      valid_9_q || valid_11_q || valid_12_q;

`ifndef SYNTHESIS
  // Lint counts the disable condition as a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> advance)
  else $error("szb_valid_geom: element outside its phase");
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(position_i))
  else $error("szb_valid_geom: unknown position");
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> 32'(beam_i) < Cfg.NumBeams)
  else $error("szb_valid_geom: beam out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) oldest_fail_o || newest_fail_o |-> $past(
      valid_12_q && advance
  ))
  else $error("szb_valid_geom: result without token");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
