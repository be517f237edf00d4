// Steering direction CORDIC

module szb_valid_cordic (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       start_i,
    input  logic signed [                        15:0] angle_i,
    output logic                                       busy_o,
    output logic signed [szb_valid_pkg::UnitWidth-1:0] sin_o,
    output logic signed [szb_valid_pkg::UnitWidth-1:0] cos_o
);

  localparam int unsigned Iterations = 24;
  localparam int unsigned Frac = 26;
  localparam int unsigned Width = Frac + 3;
  localparam int unsigned OutShift = Frac - szb_valid_pkg::UnitFrac;
  localparam logic signed [Width-1:0] Gain = Width'(40752055);
  localparam logic signed [Width-1:0] OutRound = Width'(1 << (OutShift - 1));

  // atan(2^-i) in turns x 2^32
  localparam logic [Iterations-1:0][31:0] Atan = '{
      32'd81,
      32'd163,
      32'd326,
      32'd652,
      32'd1304,
      32'd2608,
      32'd5215,
      32'd10430,
      32'd20861,
      32'd41722,
      32'd83443,
      32'd166886,
      32'd333772,
      32'd667544,
      32'd1335087,
      32'd2670163,
      32'd5340245,
      32'd10679838,
      32'd21354465,
      32'd42667331,
      32'd85004756,
      32'd167458907,
      32'd316933406,
      32'd536870912
  };

  typedef enum logic [1:0] {
    StIdle,
    StRotate,
    StOutput
  } state_e;

  state_e                                     state_q;
  logic signed [                   Width-1:0] x_q;
  logic signed [                   Width-1:0] y_q;
  logic signed [                        31:0] z_q;
  logic        [                         4:0] step_q;
  logic                                       flip_q;
  logic signed [                   Width-1:0] x_shifted;
  logic signed [                   Width-1:0] y_shifted;
  logic signed [szb_valid_pkg::UnitWidth-1:0] x_rounded;
  logic signed [szb_valid_pkg::UnitWidth-1:0] y_rounded;
  logic                                       fold;

  assign x_shifted = x_q >>> step_q;
  assign y_shifted = y_q >>> step_q;
  assign x_rounded = szb_valid_pkg::UnitWidth'((x_q + OutRound) >>> OutShift);
  assign y_rounded = szb_valid_pkg::UnitWidth'((y_q + OutRound) >>> OutShift);
  assign fold = angle_i > 16'sd16384 || angle_i < -16'sd16384;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      x_q     <= '0;
      y_q     <= '0;
      z_q     <= '0;
      step_q  <= '0;
      flip_q  <= 1'b0;
      sin_o   <= '0;
      cos_o   <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            // Fold into the right half-plane and negate at the end
            state_q <= StRotate;
            x_q     <= Gain;
            y_q     <= '0;
            z_q     <= {angle_i[15] ^ fold, angle_i[14:0], 16'h0000};
            step_q  <= '0;
            flip_q  <= fold;
          end
        end
        StRotate: begin
          if (!z_q[31]) begin
            x_q <= x_q - y_shifted;
            y_q <= y_q + x_shifted;
            z_q <= z_q - $signed(Atan[step_q]);
          end else begin
            x_q <= x_q + y_shifted;
            y_q <= y_q - x_shifted;
            z_q <= z_q + $signed(Atan[step_q]);
          end
          step_q <= step_q + 5'd1;
          if (step_q == 5'(Iterations - 1)) begin
            state_q <= StOutput;
          end
        end
        StOutput: begin
          cos_o   <= flip_q ? -x_rounded : x_rounded;
          sin_o   <= flip_q ? -y_rounded : y_rounded;
          state_q <= StIdle;
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  assign busy_o = state_q != StIdle;

`ifndef SYNTHESIS
  // Lint counts the disable condition as a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  localparam logic signed [Width-1:0] Bound = Width'((1 << Frac) + 1024);

  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == StIdle)
  else $error("szb_valid_cordic: start while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == StOutput |->
                   x_q <= Bound && y_q <= Bound && x_q >= -Bound && y_q >= -Bound)
  else $error("szb_valid_cordic: result out of range");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
