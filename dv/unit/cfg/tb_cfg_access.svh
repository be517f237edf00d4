// Register map, generator, CRC and APB manager of the configuration unit testbenches

// A testbench sets RngSeed, declares apb_req and apb_rsp and includes this after
// tb_unit_common.svh.

// Register addresses
localparam logic [17:0] AddrId = 18'h000;
localparam logic [17:0] AddrBuild = 18'h004;
localparam logic [17:0] AddrCtrl = 18'h008;
localparam logic [17:0] AddrStatus = 18'h00C;
localparam logic [17:0] AddrSticky = 18'h010;
localparam logic [17:0] AddrIrqStatus = 18'h014;
localparam logic [17:0] AddrIrqEnable = 18'h018;
localparam logic [17:0] AddrCommit = 18'h020;
localparam logic [17:0] AddrImageLo = 18'h024;
localparam logic [17:0] AddrImageHi = 18'h028;
localparam logic [17:0] AddrImageWords = 18'h02C;
localparam logic [17:0] AddrListLo = 18'h030;
localparam logic [17:0] AddrListHi = 18'h034;
localparam logic [17:0] AddrListEntries = 18'h038;
localparam logic [17:0] AddrResult = 18'h03C;
localparam logic [17:0] AddrRefused = 18'h040;
localparam logic [17:0] AddrFullCount = 18'h044;
localparam logic [17:0] AddrFiringCount = 18'h050;
localparam logic [17:0] AddrSumSat = 18'h054;
localparam logic [17:0] AddrCmpSat = 18'h058;
localparam logic [17:0] AddrTxCtrl = 18'h060;
localparam logic [17:0] AddrTxKick = 18'h064;
localparam logic [17:0] AddrTxClear = 18'h068;
localparam logic [17:0] AddrTxStatus = 18'h06C;
localparam logic [17:0] AddrTxDutyUsed = 18'h070;
localparam logic [17:0] AddrTxLimits = 18'h074;
localparam logic [17:0] AddrTxDutyMax = 18'h078;
localparam logic [17:0] AddrTxWatchdog = 18'h07C;
localparam logic [17:0] AddrCascCtrl = 18'h080;
localparam logic [17:0] AddrCascStatus = 18'h084;
localparam logic [17:0] AddrCascCause = 18'h088;
localparam logic [17:0] AddrCascMiss = 18'h08C;
localparam logic [17:0] AddrCascDrop = 18'h090;
localparam logic [17:0] ImageWindow = 18'h10000;
localparam logic [17:0] ListWindow = 18'h20000;

// Seeded generator
int unsigned rng_state = RngSeed;
function automatic int unsigned rnd();
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
endfunction

// Reference CRC-32, byte at a time over little-endian words
function automatic logic [31:0] crc_byte(logic [31:0] crc, logic [7:0] data);
  logic [31:0] c;
  c = crc ^ {24'b0, data};
  for (int i = 0; i < 8; i++) c = c[0] ? ((c >> 1) ^ 32'hEDB88320) : (c >> 1);
  return c;
endfunction

function automatic logic [31:0] crc_word(logic [31:0] crc, logic [31:0] word);
  logic [31:0] c;
  c = crc;
  for (int b = 0; b < 4; b++) c = crc_byte(c, word[8*b+:8]);
  return c;
endfunction

// APB manager, counting the wait states of the last access
int last_waits;
task automatic apb(input bit write, input logic [17:0] addr, input logic [31:0] wdata,
                   input logic [3:0] strb, output logic [31:0] rdata, output bit err);
  int waits;
  apb_req.psel = 1'b1;
  apb_req.penable = 1'b0;
  apb_req.pwrite = write;
  apb_req.paddr = addr;
  apb_req.pwdata = wdata;
  apb_req.pstrb = write ? strb : 4'b0;
  apb_req.pprot = 3'b000;
  step();
  apb_req.penable = 1'b1;
  waits = 0;
  do begin
    step();
    waits++;
    if (waits > 200) check_abort($sformatf("APB access to %h never ready", addr));
  end while (!apb_rsp.pready);
  rdata = apb_rsp.prdata;
  err = apb_rsp.pslverr;
  last_waits = waits;
  step();
  apb_req.psel = 1'b0;
  apb_req.penable = 1'b0;
endtask

// Name a failed access after the step that made it
function automatic string access_name(input string what, input string access);
  return (what == "") ? access : {what, ": ", access};
endfunction

task automatic wr(input logic [17:0] addr, input logic [31:0] data, input bit expect_err = 0,
                  input logic [3:0] strb = 4'hF, input string what = "");
  logic [31:0] rdata;
  bit err;
  apb(1'b1, addr, data, strb, rdata, err);
  check(err == expect_err, access_name(what, $sformatf("write %h: PSLVERR %0d, expected %0d", addr,
                                                       err, expect_err)));
endtask

task automatic rd(input logic [17:0] addr, output logic [31:0] data, input bit expect_err = 0);
  bit err;
  apb(1'b0, addr, '0, 4'h0, data, err);
  check(err == expect_err, $sformatf("read %h: PSLVERR %0d, expected %0d", addr, err, expect_err));
endtask

task automatic rd_check(input logic [17:0] addr, input logic [31:0] expected,
                        input logic [31:0] mask = '1, input string what = "");
  logic [31:0] data;
  rd(addr, data);
  check((data & mask) == (expected & mask), access_name(what, $sformatf(
        "read %h = %h, expected %h (mask %h)", addr, data, expected, mask)));
endtask
