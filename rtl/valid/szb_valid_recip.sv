// Sound speed scale

module szb_valid_recip (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 start_i,
    input  logic [                         15:0] speed_i,
    output logic                                 busy_o,
    output logic [szb_valid_pkg::ScaleWidth-1:0] scale_o
);

  // 1360 * 2^31 / speed, taken from the dividend's top bits down
  localparam int unsigned QuotientWidth = szb_valid_pkg::ScaleWidth + 1;
  localparam logic [16:0] RemainderInit = 17'd21760;

  typedef enum logic [1:0] {
    StIdle,
    StDivide,
    StRound
  } state_e;

  state_e                     state_q;
  logic   [             16:0] remainder_q;
  logic   [QuotientWidth-1:0] quotient_q;
  logic   [              4:0] step_q;
  logic   [             15:0] divisor_q;
  logic   [             17:0] shifted;
  logic                       fits;

  assign shifted = {remainder_q, 1'b0};
  assign fits = shifted >= {2'b00, divisor_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      remainder_q <= '0;
      quotient_q  <= '0;
      step_q      <= '0;
      divisor_q   <= '0;
      scale_o     <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q     <= StDivide;
            remainder_q <= RemainderInit;
            quotient_q  <= '0;
            step_q      <= 5'(QuotientWidth - 1);
            divisor_q   <= speed_i;
          end
        end
        StDivide: begin
          // Subtract when the shifted remainder fits
          remainder_q <= fits ? 17'(shifted - {2'b00, divisor_q}) : shifted[16:0];
          quotient_q  <= {quotient_q[QuotientWidth-2:0], fits};
          step_q      <= step_q - 5'd1;
          if (step_q == '0) begin
            state_q <= StRound;
          end
        end
        StRound: begin
          // Round half up to 30 fraction bits
          scale_o <= szb_valid_pkg::ScaleWidth'((quotient_q + 1'b1) >> 1);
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == StIdle)
  else $error("szb_valid_recip: start while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == StDivide |->
                   remainder_q < {1'b0, divisor_q} || divisor_q <= 16'(RemainderInit))
  else $error("szb_valid_recip: remainder not below divisor");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
