// ASAP7 RAM macros of the reduced netlist

// One-port macros read when enabled without a write. An unknown enable
// reaches the model as an unknown write or read enable, which spoils the
// word or the output.
module fakeram_512x8 (
    input  wire       clk,
    input  wire       ce_in,
    input  wire       we_in,
    input  wire [8:0] addr_in,
    input  wire [7:0] wd_in,
    output wire [7:0] rd_out
);

  szb_gls_ram #(
      .Depth    (512),
      .AddrWidth(9),
      .Width    (8)
  ) u_ram (
      .wclk (clk),
      .wen  (ce_in & we_in),
      .waddr(addr_in),
      .wdata(wd_in),
      .wmask({8{1'b1}}),
      .rclk (clk),
      .ren  (ce_in & ~we_in),
      .raddr(addr_in),
      .rdata(rd_out)
  );

endmodule

module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output wire [38:0] rd_out
);

  szb_gls_ram #(
      .Depth    (2048),
      .AddrWidth(11),
      .Width    (39)
  ) u_ram (
      .wclk (clk),
      .wen  (ce_in & we_in),
      .waddr(addr_in),
      .wdata(wd_in),
      .wmask({39{1'b1}}),
      .rclk (clk),
      .ren  (ce_in & ~we_in),
      .raddr(addr_in),
      .rdata(rd_out)
  );

endmodule

module fakeregfile_128x64 (
    input  wire        wclk,
    input  wire        rclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output wire [63:0] rdata_out
);

  szb_gls_ram #(
      .Depth    (128),
      .AddrWidth(7),
      .Width    (64)
  ) u_ram (
      .wclk (wclk),
      .wen  (wen_in),
      .waddr(waddr_in),
      .wdata(wdata_in),
      .wmask(wmask_in),
      .rclk (rclk),
      .ren  (ren_in),
      .raddr(raddr_in),
      .rdata(rdata_out)
  );

endmodule

module fakeregfile_32x46 (
    input  wire        wclk,
    input  wire        rclk,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output wire [45:0] rdata_out
);

  szb_gls_ram #(
      .Depth    (32),
      .AddrWidth(5),
      .Width    (46)
  ) u_ram (
      .wclk (wclk),
      .wen  (wen_in),
      .waddr(waddr_in),
      .wdata(wdata_in),
      .wmask(wmask_in),
      .rclk (rclk),
      .ren  (ren_in),
      .raddr(raddr_in),
      .rdata(rdata_out)
  );

endmodule
