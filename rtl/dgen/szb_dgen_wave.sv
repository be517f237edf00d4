// Linear transmit term of one beam

module szb_dgen_wave #(
    parameter  int unsigned ScaleWidth    = 27,
    parameter  int unsigned PositionWidth = 16,
    parameter  int unsigned DepthWidth    = 16,
    parameter  int unsigned TrigWidth     = 32,
    parameter  int unsigned TermWidth     = 28,
    localparam int unsigned LineWidth     = TermWidth + 20
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            init_i,
    input  logic        [   ScaleWidth-1:0] scale_i,
    input  logic signed [PositionWidth-1:0] origin_x_i,
    input  logic signed [PositionWidth-1:0] origin_z_i,
    input  logic        [   DepthWidth-1:0] depth_i,
    input  logic signed [    TrigWidth-1:0] normal_x_i,
    input  logic signed [    TrigWidth-1:0] normal_z_i,
    input  logic signed [    TrigWidth-1:0] slope_i,
    input  logic                            step_i,
    output logic                            done_o,
    output logic        [    TermWidth-1:0] line_o
);

  // The origin term k o_b stays below 2^42 with 32 fraction bits, so
  // 24 bits hold it with 12 fraction bits
  localparam int unsigned ProductWidth = ScaleWidth + PositionWidth + 1;
  localparam int unsigned ProjWidth = 24;
  localparam int unsigned DotWidth = TrigWidth + ProjWidth + 2;
  localparam int unsigned Steps = PositionWidth + ProjWidth + 1;
  localparam int unsigned CountWidth = $clog2(Steps + 1);

  // Rounding half of 2^30 and the rounding 8 of the exact point, 30 fraction bits
  localparam logic [DotWidth-1:0] DotRound = DotWidth'(1) << 29;
  localparam logic [DotWidth-1:0] DotPoint = DotWidth'(8) << 30;

  // Rounding half of 2^20 for the depth term
  localparam logic [LineWidth-1:0] LineRound = LineWidth'(1) << 19;

  logic signed [ ProductWidth-1:0] origin_x_q;
  logic signed [ ProductWidth-1:0] origin_z_q;
  logic signed [ ProductWidth-1:0] scale_addend_q;
  logic        [PositionWidth-1:0] bits_x_q;
  logic        [PositionWidth-1:0] bits_z_q;
  logic        [   DepthWidth-1:0] bits_depth_q;
  logic signed [    LineWidth-1:0] line_addend_q;
  logic        [    LineWidth-1:0] line_q;
  logic signed [    ProjWidth-1:0] proj_x_q;
  logic signed [    ProjWidth-1:0] proj_z_q;
  logic signed [     DotWidth-1:0] dot_addend_x_q;
  logic signed [     DotWidth-1:0] dot_addend_z_q;
  logic signed [     DotWidth-1:0] dot_x_q;
  logic signed [     DotWidth-1:0] dot_z_q;
  logic        [    TermWidth-1:0] offset_q;
  logic        [   CountWidth-1:0] count_q;
  logic                            busy_q;
  logic                            done_q;

  logic                            origin_phase;
  logic                            origin_sign;
  logic                            dot_sign;
  logic                            dot_last;
  logic signed [ ProductWidth-1:0] origin_term_x;
  logic signed [ ProductWidth-1:0] origin_term_z;
  logic signed [ ProductWidth-1:0] origin_next_x;
  logic signed [ ProductWidth-1:0] origin_next_z;
  logic signed [     DotWidth-1:0] dot_term_x;
  logic signed [     DotWidth-1:0] dot_term_z;
  logic signed [     DotWidth-1:0] dot_sum;

  // Origin bits first, then the bits of k o_b; each sign bit has negative weight
  assign origin_phase  = count_q < CountWidth'(PositionWidth);
  assign origin_sign   = count_q == CountWidth'(PositionWidth - 1);
  assign dot_sign      = count_q == CountWidth'(PositionWidth + ProjWidth - 1);
  assign dot_last      = count_q == CountWidth'(Steps - 1);

  assign origin_term_x = bits_x_q[0] ? scale_addend_q : '0;
  assign origin_term_z = bits_z_q[0] ? scale_addend_q : '0;
  assign origin_next_x = origin_sign ? origin_x_q - origin_term_x : origin_x_q + origin_term_x;
  assign origin_next_z = origin_sign ? origin_z_q - origin_term_z : origin_z_q + origin_term_z;

  assign dot_term_x    = proj_x_q[0] ? dot_addend_x_q : '0;
  assign dot_term_z    = proj_z_q[0] ? dot_addend_z_q : '0;
  assign dot_sum       = dot_x_q + dot_z_q;

  // Multiply serially, then step the depth term per segment
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      origin_x_q     <= '0;
      origin_z_q     <= '0;
      scale_addend_q <= '0;
      bits_x_q       <= '0;
      bits_z_q       <= '0;
      bits_depth_q   <= '0;
      line_addend_q  <= '0;
      line_q         <= '0;
      proj_x_q       <= '0;
      proj_z_q       <= '0;
      dot_addend_x_q <= '0;
      dot_addend_z_q <= '0;
      dot_x_q        <= '0;
      dot_z_q        <= '0;
      offset_q       <= '0;
      count_q        <= '0;
      busy_q         <= 1'b0;
      done_q         <= 1'b0;
    end else if (init_i) begin
      origin_x_q     <= '0;
      origin_z_q     <= '0;
      scale_addend_q <= ProductWidth'(scale_i);
      bits_x_q       <= unsigned'(origin_x_i);
      bits_z_q       <= unsigned'(origin_z_i);
      bits_depth_q   <= depth_i;
      line_addend_q  <= LineWidth'(slope_i) <<< 1;
      line_q         <= LineRound;
      dot_addend_x_q <= DotWidth'(normal_x_i);
      dot_addend_z_q <= DotWidth'(normal_z_i);
      dot_x_q        <= DotRound;
      dot_z_q        <= DotPoint;
      count_q        <= '0;
      busy_q         <= 1'b1;
      done_q         <= 1'b0;
    end else if (busy_q) begin
      count_q <= count_q + 1'b1;

      // Form k o_b and the depth term together
      if (origin_phase) begin
        origin_x_q     <= origin_next_x;
        origin_z_q     <= origin_next_z;
        scale_addend_q <= scale_addend_q <<< 1;
        bits_x_q       <= bits_x_q >> 1;
        bits_z_q       <= bits_z_q >> 1;
        if (bits_depth_q[0]) begin
          line_q <= line_q + LineWidth'(line_addend_q);
        end
        line_addend_q <= line_addend_q <<< 1;
        bits_depth_q  <= bits_depth_q >> 1;
      end
      if (origin_sign) begin
        proj_x_q <= ProjWidth'(origin_next_x >>> 20);
        proj_z_q <= ProjWidth'(origin_next_z >>> 20);
      end

      // Project k o_b on the wave normal
      if (!origin_phase && !dot_last) begin
        dot_x_q        <= dot_sign ? dot_x_q - dot_term_x : dot_x_q + dot_term_x;
        dot_z_q        <= dot_sign ? dot_z_q - dot_term_z : dot_z_q + dot_term_z;
        dot_addend_x_q <= dot_addend_x_q <<< 1;
        dot_addend_z_q <= dot_addend_z_q <<< 1;
        proj_x_q       <= proj_x_q >>> 1;
        proj_z_q       <= proj_z_q >>> 1;
      end

      // Round the projection, with the exact point's rounding 8 folded in
      if (dot_last) begin
        offset_q <= TermWidth'(dot_sum >>> 30);
        busy_q   <= 1'b0;
        done_q   <= 1'b1;
      end
    end else if (step_i) begin
      line_q <= line_q + (LineWidth'(slope_i) <<< 5);
    end
  end

  assign done_o = done_q;
  assign line_o = line_q[LineWidth-1-:TermWidth] + offset_q;

`ifndef SYNTHESIS
  // Assertions sample the asynchronous reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (DepthWidth <= PositionWidth)
    else $fatal(1, "szb_dgen_wave forms the depth term during the origin bits");
  end

  // No segment step during the multiply
  property p_step_idle;
    @(posedge clk_i) disable iff (!rst_ni) step_i |-> !busy_q && !init_i;
  endproperty
  a_step_idle :
  assert property (p_step_idle);

  // The origin term fits the projection width
  logic signed [ProductWidth-1:0] proj_check_x;
  logic signed [ProductWidth-1:0] proj_check_z;
  assign proj_check_x = origin_next_x >>> 20;
  assign proj_check_z = origin_next_z >>> 20;

  property p_proj_range;
    @(posedge clk_i) disable iff (!rst_ni)
      busy_q && origin_sign |-> proj_check_x == ProductWidth'(ProjWidth'(proj_check_x))
                                && proj_check_z == ProductWidth'(ProjWidth'(proj_check_z));
  endproperty
  a_proj_range :
  assert property (p_proj_range);
`endif

endmodule
