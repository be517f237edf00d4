// Simulation model of the ASAP7 RAM macros

module szb_gls_ram #(
    parameter integer Depth = 128,
    parameter integer AddrWidth = 7,
    parameter integer Width = 64
) (
    input  wire                 wclk,
    input  wire                 wen,
    input  wire [AddrWidth-1:0] waddr,
    input  wire [    Width-1:0] wdata,
    input  wire [    Width-1:0] wmask,
    input  wire                 rclk,
    input  wire                 ren,
    input  wire [AddrWidth-1:0] raddr,
    output reg  [    Width-1:0] rdata
);

  reg [Width-1:0] mem[0:Depth-1];

  // Write the unmasked bits of a word, and spoil the word on an unknown enable
  always @(posedge wclk) begin
    if (wen === 1'b1) begin
      if (^waddr === 1'bx) $display("%m: write to an unknown address at %0t", $time);
      mem[waddr] <= (mem[waddr] & ~wmask) | (wdata & wmask);
    end else if (wen !== 1'b0) begin
      mem[waddr] <= {Width{1'bx}};
    end
  end

  // Read a word into the output register, which holds between reads
  always @(posedge rclk) begin
    if (ren === 1'b1) begin
      rdata <= mem[raddr];
    end else if (ren !== 1'b0) begin
      rdata <= {Width{1'bx}};
    end
  end

endmodule
