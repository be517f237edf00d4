// Sound speed reciprocal

module szb_dgen_recip #(
    parameter int unsigned SpeedWidth = 16,
    parameter int unsigned ScaleWidth = 27
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  start_i,
    input  logic [SpeedWidth-1:0] speed_i,
    output logic                  done_o,
    output logic [ScaleWidth-1:0] scale_o
);

  // The dividend is 1360 * 2^32. Its bits below 2^32 are zero, so the
  // remainder starts from 1360 * 2^(32 - ScaleWidth) and only doubles.
  localparam int unsigned FirstRemainder = 1360 * (2 ** (32 - ScaleWidth));
  localparam int unsigned CountWidth = $clog2(ScaleWidth + 1);

  logic [SpeedWidth-1:0] divisor_q;
  logic [  SpeedWidth:0] remainder_q;
  logic [ScaleWidth-1:0] quotient_q;
  logic [CountWidth-1:0] count_q;
  logic                  busy_q;
  logic                  done_q;

  logic [  SpeedWidth:0] doubled;
  logic [SpeedWidth+1:0] difference;

  assign doubled    = {remainder_q[SpeedWidth-1:0], 1'b0};
  assign difference = {1'b0, doubled} - {2'b00, divisor_q};

  // Restore or subtract, one quotient bit per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      divisor_q   <= '0;
      remainder_q <= '0;
      quotient_q  <= '0;
      count_q     <= '0;
      busy_q      <= 1'b0;
      done_q      <= 1'b0;
    end else if (start_i) begin
      divisor_q   <= speed_i;
      remainder_q <= (SpeedWidth + 1)'(FirstRemainder);
      quotient_q  <= '0;
      count_q     <= CountWidth'(ScaleWidth);
      busy_q      <= 1'b1;
      done_q      <= 1'b0;
    end else if (busy_q) begin
      if (!difference[SpeedWidth+1]) begin
        remainder_q <= difference[SpeedWidth:0];
        quotient_q  <= {quotient_q[ScaleWidth-2:0], 1'b1};
      end else begin
        remainder_q <= doubled;
        quotient_q  <= {quotient_q[ScaleWidth-2:0], 1'b0};
      end
      count_q <= count_q - 1'b1;
      if (count_q == CountWidth'(1)) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
      end
    end
  end

  assign done_o  = done_q;
  assign scale_o = quotient_q;

`ifndef SYNTHESIS
  // Assertions sample the asynchronous reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  // Remainder stays below the divisor
  property p_remainder_bound;
    @(posedge clk_i) disable iff (!rst_ni) busy_q |-> remainder_q < {1'b0, divisor_q};
  endproperty
  a_remainder_bound :
  assert property (p_remainder_bound);

  // Quotient fits only above 1360 * 2^(32 - ScaleWidth)
  property p_speed_range;
    @(posedge clk_i) disable iff (!rst_ni) start_i |-> speed_i > SpeedWidth'(FirstRemainder);
  endproperty
  a_speed_range :
  assert property (p_speed_range);
`endif

endmodule
