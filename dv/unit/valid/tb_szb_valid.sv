// Validator unit testbench

module tb_szb_valid;

  import szb_pkg::*;

  parameter bit Reduced = 1'b0;

  localparam szb_cfg_t Cfg = Reduced ? SzbCfgReduced : SzbCfgFull;
  localparam int unsigned AddrWidth = $clog2(Cfg.ImageWords);
  localparam int unsigned ListEntries = 4096;
  localparam int unsigned Budget = 262144;
  localparam int unsigned Watchdog = 4 * Budget;

  localparam string UnitName = "valid";
  localparam int UnitErrorsShown = 200;
  `include "szb_unit_check.svh"

  logic                             clk;
  logic                             rst_n;
  logic                             start;
  logic                             group_swap;
  logic             [          7:0] probe_id;
  szb_safe_limits_t                 safe_limits;
  logic             [         23:0] duty_used;
  logic                             img_req;
  logic             [AddrWidth-1:0] img_addr;
  logic             [         31:0] img_rdata;
  logic                             list_req;
  logic             [         11:0] list_index;
  logic             [         63:0] list_rdata;
  logic                             busy;
  logic                             done;
  szb_val_code_e                    code;
  logic                             swap_ok;

  logic             [         31:0] image_mem   [Cfg.ImageWords];
  logic             [         63:0] list_mem    [   ListEntries];

  // Behavioural bank RAMs
  always_ff @(posedge clk) begin
    if (img_req) begin
      img_rdata <= image_mem[img_addr];
    end
    if (list_req) begin
      list_rdata <= list_mem[list_index];
    end
  end

  szb_valid #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_i      (start),
      .group_swap_i (group_swap),
      .probe_id_i   (probe_id),
      .safe_limits_i(safe_limits),
      .duty_used_i  (duty_used),
      .img_req_o    (img_req),
      .img_addr_o   (img_addr),
      .img_rdata_i  (img_rdata),
      .list_req_o   (list_req),
      .list_index_o (list_index),
      .list_rdata_i (list_rdata),
      .busy_o       (busy),
      .done_o       (done),
      .code_o       (code),
      .swap_ok_o    (swap_ok)
  );

  // Show no swap margin during a validation
  always @(posedge clk) begin
    if (busy && swap_ok) check_fail("swap margin shown while busy");
  end

  // Move the estimate of a case at its swap limit one cycle up and back. The margin must
  // follow two cycles late, as the result does.
  task automatic check_swap_margin(string name);
    logic [23:0] used;
    used = duty_used;
    duty_used = used + 1'b1;
    @(negedge clk);
    check(swap_ok, $sformatf("%-28s margin lost one cycle after the estimate rose", name));
    @(negedge clk);
    check(!swap_ok, $sformatf("%-28s margin kept two cycles after the estimate rose", name));
    duty_used = used;
    @(negedge clk);
    check(!swap_ok, $sformatf("%-28s margin back one cycle after the estimate fell", name));
    @(negedge clk);
    check(swap_ok, $sformatf("%-28s margin not back two cycles after the estimate fell", name));
    $display("ok   %-28s swap margin follows the estimate", name);
  endtask

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Cycles of each validator state, in the order of its state type, and of the stream
  // waiting for the transmit terms
  localparam int unsigned NumStates = 12;
  localparam int unsigned StateStream = 9;
  localparam string StateNames[NumStates] = '{
      "idle",
      "scan",
      "scan wait",
      "map",
      "transmit",
      "receive select",
      "receive head",
      "launch",
      "compute",
      "stream",
      "drain",
      "finish"
  };
  int state_cycles [NumStates];
  int stream_waits;

  always_ff @(posedge clk) begin
    if (start) begin
      foreach (state_cycles[i]) state_cycles[i] <= 0;
      stream_waits <= 0;
    end else if (busy) begin
      state_cycles[int'(u_dut.state_q)] <= state_cycles[int'(u_dut.state_q)] + 1;
      if (int'(u_dut.state_q) == StateStream && !u_dut.stream_ready) begin
        stream_waits <= stream_waits + 1;
      end
    end
  end

  task automatic report_phases(string name);
    string line;
    line = "";
    for (int i = 1; i < NumStates; i++) begin
      line = {line, $sformatf(" %s %0d", StateNames[i], state_cycles[i])};
    end
    $display("     %s cycles by state:%s, stream waits %0d", name, line, stream_waits);
  endtask

  // One case of the manifest
  typedef struct {
    string name;
    int expected;
    int probe;
    string image_file;
    string list_file;
    int burst_max;
    int hv_max;
    int block_log2;
    int blocks;
    int duty_max;
    int used;
    int group_mode;
    int cycles;
  } case_t;

  // Load a case's bank, list and limits
  task automatic load_case(case_t entry);
    $readmemh(entry.image_file, image_mem);
    $readmemh(entry.list_file, list_mem);
    probe_id = 8'(entry.probe);
    safe_limits.burst_max = 16'(entry.burst_max);
    safe_limits.hv_max = 2'(entry.hv_max);
    safe_limits.duty_block_log2 = 8'(entry.block_log2);
    safe_limits.duty_blocks = 4'(entry.blocks);
    safe_limits.duty_max = 24'(entry.duty_max);
    duty_used = 24'(entry.used);
  endtask

  // Run every case of the manifest
  initial begin
    string manifest;
    string build;
    string name;
    string image_file;
    string list_file;
    int fd;
    int expected;
    int probe;
    int cycles;
    int worst_cycles;
    string worst_name;
    int cases;
    int burst_max;
    int hv_max;
    int block_log2;
    int blocks;
    int duty_max;
    int used;
    int group_mode;
    case_t current;
    case_t worst_case;
    case_t cut_case;
    int worst_case_cycles;

    rst_n = 1'b0;
    start = 1'b0;
    group_swap = 1'b0;
    probe_id = '0;
    safe_limits = '0;
    duty_used = '0;
    cases = 0;
    worst_cycles = 0;
    worst_name = "none";
    worst_case.name = "";
    cut_case.name = "";
    worst_case_cycles = 0;
    if (!$value$plusargs("cases=%s", manifest)) check_abort("no +cases= manifest given");
    fd = $fopen(manifest, "r");
    if (fd == 0) check_abort($sformatf("cannot open %s", manifest));
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    while ($fscanf(
        fd,
        "%s %d %h %s %s %d %d %d %d %d %d %d",
        name,
        expected,
        probe,
        image_file,
        list_file,
        burst_max,
        hv_max,
        block_log2,
        blocks,
        duty_max,
        used,
        group_mode
    ) == 12) begin
      current = '{
          name,
          expected,
          probe,
          image_file,
          list_file,
          burst_max,
          hv_max,
          block_log2,
          blocks,
          duty_max,
          used,
          group_mode,
          0
      };
      load_case(current);
      @(negedge clk);
      start = 1'b1;
      group_swap = group_mode != 0;
      @(negedge clk);
      start = 1'b0;
      group_swap = 1'b0;
      cycles = 1;
      while (!done && cycles < Watchdog) begin
        @(negedge clk);
        cycles++;
      end
      cases++;
      if (!done) begin
        check_fail($sformatf("%-28s watchdog after %0d cycles", name, cycles));
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end else if (int'(code) != expected || cycles > Budget) begin
        check_fail($sformatf("%-28s code %0d expected %0d, %0d cycles", name, code, expected, cycles
                   ));
      end else begin
        $display("ok   %-28s code %0d, %0d cycles", name, code, cycles);
      end
      if (done) begin
        check(swap_ok == (code == ValPass), $sformatf(
              "%-28s swap margin %0d with code %0d", name, swap_ok, code));
        if (name == "pass_duty_swap_limit") check_swap_margin(name);
      end
      if (name.substr(
              0, 3
          ) == "pass" && name.len() > 14 && name.substr(
              name.len() - 10, name.len() - 1
          ) == "worst_case") begin
        report_phases(name);
      end
      current.cycles = cycles;
      if (name == "pass_compound_worst_case") begin
        worst_case = current;
        worst_case_cycles = cycles;
        $display("     worst-case bank and list: %0d cycles, budget %0d", cycles, Budget);
        check(cycles <= Budget, $sformatf(
              "worst case %0d cycles over the budget of %0d", cycles, Budget));
      end
      if (cut_case.name == "" && expected == int'(ValRingRange) && done) begin
        cut_case = current;
      end
      if (cycles > worst_cycles) begin
        worst_cycles = cycles;
        worst_name   = name;
      end
      @(negedge clk);
      check(!busy && !done, $sformatf("%-28s busy or done after the done pulse", name));
    end
    $fclose(fd);

    // Reset in the middle of a ring check, then start the worst case in the first cycle after
    // the reset
    if (worst_case.name == "" || cut_case.name == "") begin
      check_fail("no worst case or ring range case in the manifest for the reset test");
    end else begin
      load_case(cut_case);
      @(negedge clk);
      start = 1'b1;
      group_swap = cut_case.group_mode != 0;
      @(negedge clk);
      start = 1'b0;
      group_swap = 1'b0;
      repeat (cut_case.cycles * 3 / 4) @(negedge clk);
      check(busy, "reset test: validation ended before the reset");
      rst_n = 1'b0;
      load_case(worst_case);
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      start = 1'b1;
      group_swap = worst_case.group_mode != 0;
      @(negedge clk);
      start = 1'b0;
      group_swap = 1'b0;
      cycles = 1;
      while (!done && cycles < Watchdog) begin
        @(negedge clk);
        cycles++;
      end
      cases++;
      if (!done || int'(code) != worst_case.expected || cycles > Budget) begin
        check_fail($sformatf(
                   "reset test: %s after a reset in %s, code %0d expected %0d, %0d cycles",
                   worst_case.name,
                   cut_case.name,
                   code,
                   worst_case.expected,
                   cycles
                   ));
      end else begin
        $display("ok   reset in %s, then %s: code %0d, %0d cycles (%0d without the reset)",
                 cut_case.name, worst_case.name, code, cycles, worst_case_cycles);
      end
    end

    build = Reduced ? "reduced" : "full";
    $display("%s build: %0d cases, %0d errors, worst case %0d cycles (%s), budget %0d", build,
             cases, errors, worst_cycles, worst_name, Budget);
    check_verdict(cases);
  end

endmodule
