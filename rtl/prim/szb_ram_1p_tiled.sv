// One-port RAM built from ASAP7 macros

module szb_ram_1p_tiled #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 16,
    parameter int unsigned MacroDepth = 512,
    parameter int unsigned MacroWidth = 8,
    parameter int unsigned MacroKind = 0,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PadWidth = Cols * MacroWidth;

  logic [PadWidth-1:0] wdata_pad;
  logic [Rows-1:0][PadWidth-1:0] rdata_row;
  logic [RowWidth-1:0] row_sel;
  logic [RowWidth-1:0] row_sel_q;
  logic [MacroAddrWidth-1:0] macro_addr;

  assign wdata_pad = PadWidth'(wdata_i);

  if (AddrWidth > MacroAddrWidth) begin : g_addr_split
    assign macro_addr = addr_i[MacroAddrWidth-1:0];
  end else begin : g_addr_pad
    assign macro_addr = MacroAddrWidth'(addr_i);
  end

  if (Rows > 1) begin : g_rows
    assign row_sel = addr_i[AddrWidth-1:MacroAddrWidth];
  end else begin : g_one_row
    assign row_sel = '0;
  end

  // Remember the row of the last read
  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      row_sel_q <= row_sel;
    end
  end

  for (genvar row = 0; row < Rows; row++) begin : g_row
    logic row_en;
    assign row_en = req_i && (row_sel == RowWidth'(row));
    for (genvar col = 0; col < Cols; col++) begin : g_col
      if (MacroKind == 0) begin : g_512x8
        fakeram_512x8 u_macro (
            .clk    (clk_i),
            .ce_in  (row_en),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[col*MacroWidth+:MacroWidth]),
            .rd_out (rdata_row[row][col*MacroWidth+:MacroWidth])
        );
      end else begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (row_en),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[col*MacroWidth+:MacroWidth]),
            .rd_out (rdata_row[row][col*MacroWidth+:MacroWidth])
        );
      end
    end
  end

  assign rdata_o = rdata_row[row_sel_q][Width-1:0];

endmodule
