// Steering CORDIC

module szb_dgen_cordic #(
    parameter int unsigned AngleWidth = 16,
    parameter int unsigned TrigWidth  = 32
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  logic signed [AngleWidth-1:0] angle_i,
    output logic                         done_o,
    output logic signed [ TrigWidth-1:0] cos_o,
    output logic signed [ TrigWidth-1:0] sin_o
);

  localparam int unsigned Iterations = 30;
  localparam int unsigned StepWidth = $clog2(Iterations + 1);
  localparam logic signed [TrigWidth-1:0] InitialX = 32'sd652032874;

  // Arctangent of 2^-i in turns times 2^32
  function automatic logic signed [31:0] arctangent(input logic [StepWidth-1:0] step);
    case (step)
      5'd0: return 32'sd536870912;
      5'd1: return 32'sd316933406;
      5'd2: return 32'sd167458907;
      5'd3: return 32'sd85004756;
      5'd4: return 32'sd42667331;
      5'd5: return 32'sd21354465;
      5'd6: return 32'sd10679838;
      5'd7: return 32'sd5340245;
      5'd8: return 32'sd2670163;
      5'd9: return 32'sd1335087;
      5'd10: return 32'sd667544;
      5'd11: return 32'sd333772;
      5'd12: return 32'sd166886;
      5'd13: return 32'sd83443;
      5'd14: return 32'sd41722;
      5'd15: return 32'sd20861;
      5'd16: return 32'sd10430;
      5'd17: return 32'sd5215;
      5'd18: return 32'sd2608;
      5'd19: return 32'sd1304;
      5'd20: return 32'sd652;
      5'd21: return 32'sd326;
      5'd22: return 32'sd163;
      5'd23: return 32'sd81;
      5'd24: return 32'sd41;
      5'd25: return 32'sd20;
      5'd26: return 32'sd10;
      5'd27: return 32'sd5;
      5'd28: return 32'sd3;
      5'd29: return 32'sd1;
      default: return 32'sd0;
    endcase
  endfunction

  logic signed [TrigWidth-1:0] x_q;
  logic signed [TrigWidth-1:0] y_q;
  logic signed [         31:0] z_q;
  logic        [StepWidth-1:0] step_q;
  logic                        busy_q;
  logic                        done_q;

  logic signed [TrigWidth-1:0] x_shifted;
  logic signed [TrigWidth-1:0] y_shifted;
  logic signed [         31:0] z_step;

  assign x_shifted = x_q >>> step_q;
  assign y_shifted = y_q >>> step_q;
  assign z_step    = arctangent(step_q);

  // Rotate toward zero residual angle, one iteration per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_q    <= '0;
      y_q    <= '0;
      z_q    <= '0;
      step_q <= '0;
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else if (start_i) begin
      x_q    <= InitialX;
      y_q    <= '0;
      z_q    <= {angle_i, 16'h0000};
      step_q <= '0;
      busy_q <= 1'b1;
      done_q <= 1'b0;
    end else if (busy_q) begin
      if (!z_q[31]) begin
        x_q <= x_q - y_shifted;
        y_q <= y_q + x_shifted;
        z_q <= z_q - z_step;
      end else begin
        x_q <= x_q + y_shifted;
        y_q <= y_q - x_shifted;
        z_q <= z_q + z_step;
      end
      step_q <= step_q + 1'b1;
      if (step_q == StepWidth'(Iterations - 1)) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
      end
    end
  end

  assign done_o = done_q;
  assign cos_o  = x_q;
  assign sin_o  = y_q;

`ifndef SYNTHESIS
  // Assertions sample the asynchronous reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (TrigWidth == 32 && AngleWidth == 16)
    else $fatal(1, "szb_dgen_cordic constants assume 16-bit angles and 32-bit results");
  end

  // Step counter stays inside the table
  property p_step_range;
    @(posedge clk_i) disable iff (!rst_ni) busy_q |-> step_q < StepWidth'(Iterations);
  endproperty
  a_step_range :
  assert property (p_step_range);

  // Start only while idle
  property p_start_idle;
    @(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q;
  endproperty
  a_start_idle :
  assert property (p_start_idle);
`endif

endmodule
