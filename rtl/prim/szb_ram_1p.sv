// One-port RAM wrapper

module szb_ram_1p #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

`ifdef SZB_ASAP7_MACROS
  localparam int unsigned Bits = Depth * Width;

  if (Bits > 4096 && Width <= 16) begin : g_macro_narrow
    szb_ram_1p_tiled #(
        .Depth      (Depth),
        .Width      (Width),
        .MacroDepth (512),
        .MacroWidth (8),
        .MacroKind  (0)
    ) u_tiled (
        .clk_i  (clk_i),
        .req_i  (req_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
  end else if (Bits > 4096) begin : g_macro_wide
    szb_ram_1p_tiled #(
        .Depth      (Depth),
        .Width      (Width),
        .MacroDepth (2048),
        .MacroWidth (39),
        .MacroKind  (1)
    ) u_tiled (
        .clk_i  (clk_i),
        .req_i  (req_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
  end else begin : g_flops
`else
  begin : g_flops
`endif
    logic [Width-1:0] mem_q[Depth];

    // Write or read one word
    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

endmodule
