// Simulation model of the fakeram7_2048x39 macro

module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output reg  [38:0] rd_out
);

  reg [38:0] mem[0:2047];

  // Write a word, or read one into the output register, which holds
  // between reads. An unknown enable spoils the word and the output.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) begin
      if (^addr_in === 1'bx) $display("%m: write to an unknown address at %0t", $time);
      mem[addr_in] <= wd_in;
    end else if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0) begin
      if (we_in !== 1'b0) mem[addr_in] <= {39{1'bx}};
      rd_out <= {39{1'bx}};
    end
  end

endmodule
