// Flops of the reduced netlist for the Verilator run

// The sequential primitives of the ASAP7 cell models race in Verilator: in a
// chain of flops, one can take the new output of the flop before it in the
// same edge. These models update with nonblocking assignments and follow the
// cell functions. A netlist with any other sequential cell fails to build.
module DFFHQx4_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);

  always @(posedge CLK) Q <= D;

endmodule

// Set wins when both are asserted, as in the cell model
module DFFASRHQNx1_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire RESETN,
    input  wire SETN,
    input  wire CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end

endmodule
