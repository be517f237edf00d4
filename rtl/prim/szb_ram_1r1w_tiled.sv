// Two-port RAM built from ASAP7 register-file macros

module szb_ram_1r1w_tiled #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 128,
    parameter bit Small = 1'b0,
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

  localparam int unsigned MacroDepth = Small ? 32 : 128;
  localparam int unsigned MacroWidth = Small ? 46 : 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PadWidth = Cols * MacroWidth;

  logic [PadWidth-1:0] wdata_pad;
  logic [Rows-1:0][PadWidth-1:0] rdata_row;
  logic [RowWidth-1:0] wrow;
  logic [RowWidth-1:0] rrow;
  logic [RowWidth-1:0] rrow_q;
  logic [MacroAddrWidth-1:0] waddr_macro;
  logic [MacroAddrWidth-1:0] raddr_macro;

  assign wdata_pad = PadWidth'(wdata_i);

  if (AddrWidth > MacroAddrWidth) begin : g_addr_split
    assign waddr_macro = waddr_i[MacroAddrWidth-1:0];
    assign raddr_macro = raddr_i[MacroAddrWidth-1:0];
    assign wrow = waddr_i[AddrWidth-1:MacroAddrWidth];
    assign rrow = raddr_i[AddrWidth-1:MacroAddrWidth];
  end else begin : g_addr_pad
    assign waddr_macro = MacroAddrWidth'(waddr_i);
    assign raddr_macro = MacroAddrWidth'(raddr_i);
    assign wrow = '0;
    assign rrow = '0;
  end

  // Remember the row of the last read
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rrow_q <= rrow;
    end
  end

  for (genvar row = 0; row < Rows; row++) begin : g_row
    for (genvar col = 0; col < Cols; col++) begin : g_col
      if (Small) begin : g_small
        fakeregfile_32x46 u_macro (
            .wclk     (clk_i),
            .rclk     (clk_i),
            .wen_in   (we_i && (wrow == RowWidth'(row))),
            .waddr_in (waddr_macro),
            .wdata_in (wdata_pad[col*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}}),
            .ren_in   (re_i && (rrow == RowWidth'(row))),
            .raddr_in (raddr_macro),
            .rdata_out(rdata_row[row][col*MacroWidth+:MacroWidth])
        );
      end else begin : g_large
        fakeregfile_128x64 u_macro (
            .wclk     (clk_i),
            .rclk     (clk_i),
            .wen_in   (we_i && (wrow == RowWidth'(row))),
            .waddr_in (waddr_macro),
            .wdata_in (wdata_pad[col*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}}),
            .ren_in   (re_i && (rrow == RowWidth'(row))),
            .raddr_in (raddr_macro),
            .rdata_out(rdata_row[row][col*MacroWidth+:MacroWidth])
        );
      end
    end
  end

  assign rdata_o = rdata_row[rrow_q][Width-1:0];

endmodule
