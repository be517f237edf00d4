// Simulation model of the fakeram_512x8 macro

module fakeram_512x8 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 8:0] addr_in,
    input  wire [7:0] wd_in,
    output reg  [7:0] rd_out
);

  reg [7:0] mem[0:511];

  // Write a word, or read one into the output register, which holds
  // between reads. An unknown enable spoils the word and the output.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) begin
      if (^addr_in === 1'bx) $display("%m: write to an unknown address at %0t", $time);
      mem[addr_in] <= wd_in;
    end else if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0) begin
      if (we_in !== 1'b0) mem[addr_in] <= {8{1'bx}};
      rd_out <= {8{1'bx}};
    end
  end

endmodule
