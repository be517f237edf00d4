// Szolnok-BF testbench definitions

package szb_tb_pkg;

  // Control, commit and status registers
  localparam logic [17:0] RegId = 18'h00000;
  localparam logic [17:0] RegBuild = 18'h00004;
  localparam logic [17:0] RegCtrl = 18'h00008;
  localparam logic [17:0] RegStatus = 18'h0000C;
  localparam logic [17:0] RegSticky = 18'h00010;
  localparam logic [17:0] RegIrqStatus = 18'h00014;
  localparam logic [17:0] RegIrqEnable = 18'h00018;
  localparam logic [17:0] RegCommit = 18'h00020;
  localparam logic [17:0] RegCommitImageAddrLo = 18'h00024;
  localparam logic [17:0] RegCommitImageAddrHi = 18'h00028;
  localparam logic [17:0] RegCommitImageWords = 18'h0002C;
  localparam logic [17:0] RegCommitListAddrLo = 18'h00030;
  localparam logic [17:0] RegCommitListAddrHi = 18'h00034;
  localparam logic [17:0] RegCommitListEntries = 18'h00038;
  localparam logic [17:0] RegCommitResult = 18'h0003C;
  localparam logic [17:0] RegRefusedCount = 18'h00040;
  localparam logic [17:0] RegCommitFullCount = 18'h00044;
  localparam logic [17:0] RegFiringCount = 18'h00050;
  localparam logic [17:0] RegSumSatCount = 18'h00054;
  localparam logic [17:0] RegCmpSatCount = 18'h00058;

  // Transmit and safety registers
  localparam logic [17:0] RegTxCtrl = 18'h00060;
  localparam logic [17:0] RegTxKick = 18'h00064;
  localparam logic [17:0] RegTxClear = 18'h00068;
  localparam logic [17:0] RegTxStatus = 18'h0006C;
  localparam logic [17:0] RegTxDutyUsed = 18'h00070;
  localparam logic [17:0] RegTxLimits = 18'h00074;
  localparam logic [17:0] RegTxDutyMax = 18'h00078;
  localparam logic [17:0] RegTxWatchdogTimeout = 18'h0007C;

  // Cascade registers
  localparam logic [17:0] RegCascCtrl = 18'h00080;
  localparam logic [17:0] RegCascStatus = 18'h00084;
  localparam logic [17:0] RegCascCause = 18'h00088;
  localparam logic [17:0] RegCascMissCount = 18'h0008C;
  localparam logic [17:0] RegCascDropCount = 18'h00090;

  // DMA registers
  localparam logic [17:0] RegDmaCtrl = 18'h00100;
  localparam logic [17:0] RegDmaStatus = 18'h00104;
  localparam logic [17:0] RegRingBaseLo = 18'h00108;
  localparam logic [17:0] RegRingBaseHi = 18'h0010C;
  localparam logic [17:0] RegRingSizeLog2 = 18'h00110;
  localparam logic [17:0] RegRingProd = 18'h00114;
  localparam logic [17:0] RegRingFetch = 18'h00118;
  localparam logic [17:0] RegRingDone = 18'h0011C;
  localparam logic [17:0] RegDropNobuf = 18'h00120;
  localparam logic [17:0] RegDropOverflow = 18'h00124;
  localparam logic [17:0] RegDropBresp = 18'h00128;
  localparam logic [17:0] RegDropHalted = 18'h0012C;
  localparam logic [17:0] RegDropSize = 18'h00130;
  localparam logic [17:0] RegLinesPublished = 18'h00134;
  localparam logic [17:0] RegDropCompound = 18'h00138;

  // Receiver registers
  localparam logic [17:0] RegRxCtrl = 18'h00800;
  localparam logic [17:0] RegRxStatus = 18'h00804;
  localparam logic [17:0] RegRxLockIndex = 18'h00808;
  localparam logic [17:0] RegLaneErrorCount = 18'h0080C;
  localparam logic [17:0] RegRxSatClear = 18'h00810;
  localparam logic [17:0] RegRxDcBase = 18'h00A00;
  localparam logic [17:0] RegRxSatBase = 18'h00C00;

  // Bank windows
  localparam logic [17:0] ImageWindowBase = 18'h10000;
  localparam logic [17:0] ListWindowBase = 18'h20000;

  // Register fields
  localparam logic [31:0] IdValue = 32'h535A_0001;
  localparam int unsigned CtrlRun = 0;
  localparam int unsigned CtrlStop = 1;
  localparam int unsigned StatusRunning = 0;
  localparam int unsigned StatusActiveBank = 1;
  localparam int unsigned StatusBankValid = 2;
  localparam int unsigned StatusHoldoff = 3;
  localparam int unsigned StatusRxLocked = 4;
  localparam int unsigned StatusDmaIdle = 5;
  localparam int unsigned StatusDmaHalted = 6;
  localparam int unsigned StatusCommitBusy = 7;
  localparam int unsigned StatusCommitWaiting = 8;
  localparam int unsigned StatusSwapPending = 9;
  localparam int unsigned StatusGroupOpen = 12;
  localparam int unsigned IrqCommitDone = 0;
  localparam int unsigned IrqCommitFail = 1;
  localparam int unsigned IrqLineDone = 2;
  localparam int unsigned IrqDmaHalt = 3;
  localparam int unsigned IrqLineDrop = 4;
  localparam int unsigned IrqRxError = 5;
  localparam int unsigned IrqDelayRange = 6;
  localparam int unsigned IrqTxFault = 7;
  localparam int unsigned IrqHoldoff = 8;
  localparam int unsigned IrqBits = 9;
  localparam int unsigned IrqCascade = 9;
  localparam int unsigned RoleSingle = 0;
  localparam int unsigned RoleRoot = 1;
  localparam int unsigned RoleLeaf = 2;
  localparam int unsigned CascSynced = 0;
  localparam int unsigned CascLinkUp = 1;
  localparam int unsigned CascPeerSynced = 2;
  localparam int unsigned CascPeerHealthy = 3;
  localparam int unsigned CascPeerStartReady = 4;
  localparam int unsigned CascPeerPendingValid = 5;
  localparam int unsigned CascPeerActiveValid = 6;
  localparam int unsigned CascPeerRunning = 7;
  localparam int unsigned CommitFetchImage = 0;
  localparam int unsigned CommitFetchList = 1;
  localparam int unsigned CommitGroup = 2;
  localparam int unsigned ResultValid = 16;
  localparam int unsigned DmaEnable = 0;
  localparam int unsigned DmaDrain = 1;
  localparam int unsigned DmaRestart = 2;
  localparam int unsigned DmaIdle = 0;
  localparam int unsigned DmaHalted = 1;
  localparam int unsigned DmaRestarting = 4;
  localparam int unsigned DmaDoneFetched = 5;
  localparam int unsigned RxLocked = 0;
  localparam int unsigned DescDone = 31;
  localparam int unsigned StatusTxFault = 11;
  localparam int unsigned TxEnable = 0;
  localparam int unsigned TxCauseDuty = 1;
  localparam int unsigned TxCauseWatchdog = 4;
  localparam int unsigned TxFault = 8;
  localparam int unsigned TxViolation = 9;
  localparam logic [31:0] TxKickKey = 32'h4B49_434B;
  localparam logic [31:0] TxClearKey = 32'h434C_5246;

  // AXI responses
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // Error count of the run
  int unsigned error_count = 0;

  function automatic void tb_error(string message);
    error_count++;
    $display("[%0t] ERROR: %s", $time, message);
  endfunction

  function automatic void tb_info(string message);
    $display("[%0t] %s", $time, message);
  endfunction

  // Seeded xorshift generator, one per stream
  class szb_tb_rand;
    bit [31:0] state;

    function new(int unsigned seed, int unsigned stream);
      state = seed ^ (32'h9E37_79B9 * (stream + 1));
      if (state == 0) state = 32'h1234_5678;
      void'(next());
    endfunction

    function bit [31:0] next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    // Draw from lo to hi inclusive
    function int range(int lo, int hi);
      if (hi <= lo) return lo;
      return lo + int'(next() % (hi - lo + 1));
    endfunction

    // Draw true with the given percentage
    function bit chance(int unsigned percent);
      return (next() % 100) < percent;
    endfunction
  endclass

  // Plusarg with a default
  function automatic int unsigned arg_int(string name, int unsigned fallback);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  function automatic longint unsigned arg_hex(string name, longint unsigned fallback);
    longint unsigned value;
    if ($value$plusargs({name, "=%h"}, value)) return value;
    return fallback;
  endfunction

  function automatic string arg_str(string name, string fallback);
    string value;
    if ($value$plusargs({name, "=%s"}, value)) return value;
    return fallback;
  endfunction

  // Words of a hex file, one a line, with 32-bit words checked for their width
  function automatic void read_hex(string path, int unsigned word_bits, output logic [63:0] words[$]);
    int fd;
    logic [63:0] value;
    words.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(fd, "%h", value) == 1) words.push_back(value);
    $fclose(fd);
    if (word_bits == 32) begin
      foreach (words[i]) if (words[i][63:32] != 0) tb_error($sformatf("%s: word %0d too wide", path, i));
    end
  endfunction

endpackage
