// Focal point of one beam

module szb_dgen_focus #(
    parameter int unsigned ScaleWidth    = 27,
    parameter int unsigned PositionWidth = 16,
    parameter int unsigned DepthWidth    = 16,
    parameter int unsigned TrigWidth     = 32,
    parameter int unsigned FocusWidth    = 48
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            init_i,
    input  logic        [   ScaleWidth-1:0] scale_i,
    input  logic signed [PositionWidth-1:0] origin_x_i,
    input  logic signed [PositionWidth-1:0] origin_z_i,
    input  logic        [   DepthWidth-1:0] depth_i,
    input  logic signed [    TrigWidth-1:0] sin_i,
    input  logic signed [    TrigWidth-1:0] cos_i,
    input  logic                            step_i,
    output logic                            done_o,
    output logic signed [   FocusWidth-1:0] focus_x_o,
    output logic signed [   FocusWidth-1:0] focus_z_o
);

  localparam int unsigned Steps = PositionWidth + DepthWidth;
  localparam int unsigned CountWidth = $clog2(Steps + 1);
  localparam int unsigned MultWidth = PositionWidth > DepthWidth ? PositionWidth : DepthWidth;

  logic signed [FocusWidth-1:0] focus_x_q;
  logic signed [FocusWidth-1:0] focus_z_q;
  logic signed [FocusWidth-1:0] addend_x_q;
  logic signed [FocusWidth-1:0] addend_z_q;
  logic        [ MultWidth-1:0] bits_x_q;
  logic        [ MultWidth-1:0] bits_z_q;
  logic        [CountWidth-1:0] count_q;
  logic                         busy_q;
  logic                         done_q;

  logic                         sign_step;
  logic signed [FocusWidth-1:0] term_x;
  logic signed [FocusWidth-1:0] term_z;
  logic signed [FocusWidth-1:0] segment_x;
  logic signed [FocusWidth-1:0] segment_z;

  // Origin bits come first, and the origin's sign bit has negative weight
  assign sign_step = count_q == CountWidth'(PositionWidth - 1);
  assign term_x    = bits_x_q[0] ? addend_x_q : '0;
  assign term_z    = bits_z_q[0] ? addend_z_q : '0;

  // Advance by 16 depth samples, r by 8
  assign segment_x = FocusWidth'(sin_i) <<< 5;
  assign segment_z = FocusWidth'(cos_i) <<< 5;

  // Multiply serially, then step per segment
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      focus_x_q  <= '0;
      focus_z_q  <= '0;
      addend_x_q <= '0;
      addend_z_q <= '0;
      bits_x_q   <= '0;
      bits_z_q   <= '0;
      count_q    <= '0;
      busy_q     <= 1'b0;
      done_q     <= 1'b0;
    end else if (init_i) begin
      focus_x_q  <= '0;
      focus_z_q  <= '0;
      addend_x_q <= FocusWidth'(scale_i);
      addend_z_q <= FocusWidth'(scale_i);
      bits_x_q   <= MultWidth'(unsigned'(origin_x_i));
      bits_z_q   <= MultWidth'(unsigned'(origin_z_i));
      count_q    <= '0;
      busy_q     <= 1'b1;
      done_q     <= 1'b0;
    end else if (busy_q) begin
      if (sign_step) begin
        focus_x_q <= focus_x_q - term_x;
        focus_z_q <= focus_z_q - term_z;
      end else begin
        focus_x_q <= focus_x_q + term_x;
        focus_z_q <= focus_z_q + term_z;
      end
      if (sign_step) begin
        addend_x_q <= FocusWidth'(sin_i) <<< 1;
        addend_z_q <= FocusWidth'(cos_i) <<< 1;
        bits_x_q   <= MultWidth'(depth_i);
        bits_z_q   <= MultWidth'(depth_i);
      end else begin
        addend_x_q <= addend_x_q <<< 1;
        addend_z_q <= addend_z_q <<< 1;
        bits_x_q   <= bits_x_q >> 1;
        bits_z_q   <= bits_z_q >> 1;
      end
      count_q <= count_q + 1'b1;
      if (count_q == CountWidth'(Steps - 1)) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
      end
    end else if (step_i) begin
      focus_x_q <= focus_x_q + segment_x;
      focus_z_q <= focus_z_q + segment_z;
    end
  end

  assign done_o    = done_q;
  assign focus_x_o = focus_x_q;
  assign focus_z_o = focus_z_q;

`ifndef SYNTHESIS
  // Assertions sample the asynchronous reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  // No segment step during the multiply
  property p_step_idle;
    @(posedge clk_i) disable iff (!rst_ni) step_i |-> !busy_q && !init_i;
  endproperty
  a_step_idle :
  assert property (p_step_idle);
`endif

endmodule
