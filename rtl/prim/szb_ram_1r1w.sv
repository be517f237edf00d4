// Two-port RAM wrapper, one read and one write port

module szb_ram_1r1w #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 128,
    // Read only by the macro mapping of the flow
    /* verilator lint_off UNUSEDPARAM */
    parameter bit Macro = 1'b0,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o
);

`ifdef SZB_ASAP7_MACROS
  localparam int unsigned Bits = Depth * Width;

  // Keep a small array in the small register file when asked to
  if (Bits > 4096 || Macro) begin : g_macro
    szb_ram_1r1w_tiled #(
        .Depth(Depth),
        .Width(Width),
        .Small(Bits <= 4096)
    ) u_tiled (
        .clk_i  (clk_i),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o)
    );
  end else begin : g_flops
`else
  begin : g_flops
`endif
    logic [Width-1:0] mem_q[Depth];

    // Write port
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // Read port, old data on a collision
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end
  end

endmodule
