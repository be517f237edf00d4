// Safety limiter unit test

module tb_szb_safe;

  import szb_pkg::*;

`ifdef CFG_REDUCED
  localparam szb_cfg_t Cfg = SzbCfgReduced;
`else
  localparam szb_cfg_t Cfg = SzbCfgFull;
`endif
  localparam int NumChannels = Cfg.NumChannels;
  localparam int ClampLimit = 4;
  localparam int WatchdogCycles = 2000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  szb_safe_limits_t limits;
  logic [NumChannels-1:0][1:0] code;
  logic [1:0] hv;
  logic firing_start;
  logic holdoff;
  logic enable;
  logic kick;
  logic clear;
  logic [NumChannels-1:0][1:0] pulser;
  logic [1:0] hv_sel;
  logic fault;
  szb_safe_cause_t cause;
  logic violation;
  logic [23:0] duty_used;

  szb_safe #(
      .Cfg(Cfg)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .limits_i      (limits),
      .code_i        (code),
      .hv_i          (hv),
      .firing_start_i(firing_start),
      .holdoff_i     (holdoff),
      .enable_i      (enable),
      .kick_i        (kick),
      .clear_i       (clear),
      .pulser_o      (pulser),
      .hv_sel_o      (hv_sel),
      .fault_o       (fault),
      .cause_o       (cause),
      .violation_o   (violation),
      .duty_used_o   (duty_used)
  );

  always #5 clk = ~clk;

  // Reference model state, written from the specification
  int unsigned m_u;
  bit m_fault;
  bit [4:0] m_cause;
  bit m_violation;
  int unsigned m_burst[NumChannels];
  int unsigned m_on[NumChannels];
  longint unsigned m_block_value[longint unsigned];
  int unsigned m_watchdog;
  logic [NumChannels-1:0][1:0] m_pulser;
  logic [1:0] m_hv_sel;
  int unsigned m_duty_used;

  localparam string UnitName = "safe";
  localparam int UnitErrorsShown = 10;
  `include "szb_unit_check.svh"
  int cycles = 0;
  int watchdog_cycles = 0;
  int pulses = 0;
  int seed = 5;
  int cause_seen[5];
  int clears_refused = 0;
  int clears_accepted = 0;

  // Stimulus knobs
  int pulse_percent;
  int eleven_permille;
  int hv_level;

  function automatic int unsigned block_length();
    int unsigned log2;
    log2 = limits.duty_block_log2;
    if (log2 < 4) log2 = 4;
    if (log2 > 24) log2 = 24;
    return 1 << log2;
  endfunction

  // Sum of the values of the N blocks before the block of cycle u
  function automatic longint unsigned history_sum(int unsigned u);
    longint unsigned block;
    longint unsigned total = 0;
    block = u / block_length();
    for (int i = 1; i <= int'(limits.duty_blocks); i++) begin
      if (block >= longint'(i) && m_block_value.exists(block - i)) begin
        total += m_block_value[block-i];
      end
    end
    return total;
  endfunction

  function automatic int unsigned max_on();
    int unsigned best = 0;
    for (int c = 0; c < NumChannels; c++) begin
      if (m_on[c] > best) best = m_on[c];
    end
    return best;
  endfunction

  task automatic model_reset();
    m_u = 1;
    m_fault = 0;
    m_cause = '0;
    m_violation = 0;
    m_watchdog = 0;
    m_block_value.delete();
    for (int c = 0; c < NumChannels; c++) begin
      m_burst[c] = 0;
      m_on[c] = 0;
    end
    m_pulser = '0;
    m_hv_sel = '0;
    m_duty_used = 0;
  endtask

  // Decide output cycle u from the inputs of cycle u - 1
  task automatic model_step();
    longint unsigned history;
    bit open;
    bit watchdog_fail;
    bit burst_fail = 0;
    bit duty_fail = 0;
    bit code_fail = 0;
    bit hv_fail;
    bit [4:0] fail;
    bit persist;
    bit clear_ok;
    bit pulse;
    bit [NumChannels-1:0] drive;
    longint unsigned estimate;

    history = history_sum(m_u);
    estimate = history + max_on();
    m_duty_used = (estimate > 24'hFFFFFF) ? 24'hFFFFFF : int'(estimate);
    open = (m_u >= 2) && enable && !holdoff && !m_fault;
    watchdog_fail = enable && (m_watchdog >= limits.watchdog_timeout);
    hv_fail = (hv > limits.hv_max);
    for (int c = 0; c < NumChannels; c++) begin
      pulse = (code[c] == 2'b01) || (code[c] == 2'b10);
      if (code[c] == 2'b11) code_fail = 1;
      if (pulse && m_burst[c] >= limits.burst_max) burst_fail = 1;
      if (pulse && history + m_on[c] + 1 > limits.duty_max) duty_fail = 1;
    end
    persist = watchdog_fail || hv_fail || code_fail || burst_fail || duty_fail;
    fail = {
      watchdog_fail, open && code_fail, open && hv_fail, open && duty_fail, open && burst_fail
    };

    // Outputs of cycle u
    for (int c = 0; c < NumChannels; c++) begin
      pulse = (code[c] == 2'b01) || (code[c] == 2'b10);
      drive[c] = open && pulse && (fail == '0);
      m_pulser[c] = drive[c] ? code[c] : 2'b00;
    end
    m_hv_sel = (open && fail == '0) ? hv : 2'd0;

    // Fault latch
    clear_ok = clear && !m_violation;
    if (clear && m_fault) begin
      if (clear_ok) clears_accepted++;
      else clears_refused++;
    end
    m_fault = (fail != '0) || (m_fault && !clear_ok);
    m_cause = fail | (clear_ok ? 5'b0 : m_cause);
    m_violation = persist;
    for (int i = 0; i < 5; i++) begin
      if (fail[i]) cause_seen[i]++;
    end

    // Counts
    for (int c = 0; c < NumChannels; c++) begin
      if (firing_start) m_burst[c] = 0;
      if (drive[c]) begin
        m_burst[c]++;
        m_on[c]++;
        pulses++;
      end
    end
    if ((m_u + 1) % block_length() == 0) begin
      m_block_value[m_u/block_length()] = max_on();
      for (int c = 0; c < NumChannels; c++) m_on[c] = 0;
    end
    if (!enable || kick) m_watchdog = 0;
    else if (m_watchdog < limits.watchdog_timeout) m_watchdog++;
    m_u++;
  endtask

  task automatic compare();
    if (pulser !== m_pulser || hv_sel !== m_hv_sel || fault !== m_fault || cause !== m_cause
        || violation !== m_violation || duty_used !== 24'(m_duty_used)) begin
      check_fail($sformatf(
          "at output cycle %0d: fault %b/%b cause %b/%b violation %b/%b hv %0d/%0d duty_used %0d/%0d pulser %s",
          m_u - 1, fault, m_fault, cause, m_cause, violation, m_violation, hv_sel, m_hv_sel,
          duty_used, m_duty_used, (pulser === m_pulser) ? "match" : "differs"));
      if (errors <= UnitErrorsShown) begin
        for (int c = 0; c < NumChannels; c++) begin
          if (pulser[c] !== m_pulser[c]) begin
            $display("safe:   channel %0d drives %b, expected %b (burst %0d, on %0d)", c,
                     pulser[c], m_pulser[c], m_burst[c], m_on[c]);
          end
        end
      end
    end
  endtask

  // Run one clock cycle with the inputs set for it
  task automatic step();
    model_step();
    @(posedge clk);
    #1;
    cycles++;
    compare();
    @(negedge clk);
    firing_start = 1'b0;
    kick = 1'b0;
    clear = 1'b0;
  endtask

  task automatic set_idle();
    code = '0;
    hv = '0;
    firing_start = 1'b0;
    kick = 1'b0;
    clear = 1'b0;
  endtask

  task automatic apply_reset(int hold);
    rst_n = 1'b0;
    #1;
    if (pulser !== '0 || hv_sel !== '0 || fault !== 1'b0) begin
      check_fail("outputs not clamped during reset");
    end
    repeat (hold) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
  endtask

  // Draw random requests with the current knobs
  task automatic draw_codes();
    for (int c = 0; c < NumChannels; c++) begin
      if ($urandom_range(999) < eleven_permille) begin
        code[c] = 2'b11;
      end else if ($urandom_range(99) < pulse_percent) begin
        code[c] = $urandom_range(1) ? 2'b01 : 2'b10;
      end else begin
        code[c] = 2'b00;
      end
    end
  endtask

  task automatic run_random(int length);
    for (int i = 0; i < length; i++) begin
      if (i % 200 == 0) begin
        pulse_percent   = $urandom_range(90);
        eleven_permille = ($urandom_range(9) == 0) ? 1 : 0;
      end
      draw_codes();
      hv = ($urandom_range(49) == 0) ? 2'($urandom_range(3)) : 2'(hv_level);
      firing_start = ($urandom_range(99) == 0);
      kick = ($urandom_range(19) == 0);
      clear = ($urandom_range(29) == 0);
      if ($urandom_range(299) == 0) holdoff = ~holdoff;
      if ($urandom_range(499) == 0) enable = ~enable;
      step();
    end
  endtask

  task automatic random_limits();
    limits.burst_max = 16'($urandom_range(40));
    limits.duty_block_log2 = ($urandom_range(9) == 0) ? 8'd30 : 8'($urandom_range(7));
    limits.duty_blocks = 4'($urandom_range(15));
    limits.duty_max = 24'($urandom_range((int'(limits.duty_blocks) + 1) *
                                         ((limits.duty_block_log2 > 7) ? 128 : block_length())));
    limits.hv_max = 2'($urandom_range(3));
    limits.watchdog_timeout = 24'($urandom_range(400));
    hv_level = $urandom_range(int'(limits.hv_max));
  endtask

  // Clamp time of every output after a violation at output cycle first_bad
  task automatic measure_clamp(string name, int unsigned first_bad);
    int latency = -1;
    if (m_u - 1 != first_bad) begin
      check_fail($sformatf("%s was expected at output cycle %0d, the model is at %0d",
                           name, first_bad, m_u - 1));
    end
    if (pulser === '0 && hv_sel === '0) latency = 0;
    for (int i = 1; i <= ClampLimit && latency < 0; i++) begin
      step();
      if (pulser === '0 && hv_sel === '0) latency = i;
    end
    if (latency < 0) begin
      check_fail($sformatf("%s: outputs not at clamp within %0d cycles", name, ClampLimit));
    end else begin
      $display("safe: %s: every output at clamp %0d cycles after the violating cycle (limit %0d)",
               name, latency, ClampLimit);
    end
    if (!fault || !cause_bit(name)) begin
      check_fail($sformatf("%s: fault %b cause %b after the violation", name, fault, cause));
    end
  endtask

  function automatic bit cause_bit(string name);
    case (name)
      "burst": return cause.burst;
      "duty": return cause.duty;
      "hv": return cause.hv;
      "code": return cause.code;
      default: return cause.watchdog;
    endcase
  endfunction

  // A clear must be refused while the violation persists and taken after it
  task automatic check_clear(string name);
    repeat (3) step();
    clear = 1'b1;
    step();
    step();
    if (!fault) begin
      check_fail($sformatf("%s: clear taken while the violation persists", name));
    end
    set_idle();
    kick = 1'b1;
    repeat (3) step();
    clear = 1'b1;
    step();
    step();
    if (fault || cause != '0) begin
      check_fail($sformatf("%s: clear refused after the violation ended", name));
    end else begin
      $display("safe: %s: clear refused while the violation persisted, taken after it", name);
    end
  endtask

  task automatic directed_limits();
    limits.burst_max = 16'd12;
    limits.duty_block_log2 = 8'd5;
    limits.duty_blocks = 4'd3;
    limits.duty_max = 24'd60;
    limits.hv_max = 2'd2;
    limits.watchdog_timeout = 24'd5000;
  endtask

  task automatic all_pulse();
    for (int c = 0; c < NumChannels; c++) code[c] = (c % 2 == 0) ? 2'b01 : 2'b10;
  endtask

  // Directed violations, each with every channel pulsing
  task automatic directed();
    int unsigned first_bad;

    // Burst: every channel pulses past the limit
    directed_limits();
    limits.duty_max = 24'd100000;
    set_idle();
    enable  = 1'b1;
    holdoff = 1'b0;
    apply_reset(2);
    step();
    firing_start = 1'b1;
    step();
    all_pulse();
    hv = 2'd1;
    first_bad = m_u + limits.burst_max;
    repeat (limits.burst_max) step();
    step();
    measure_clamp("burst", first_bad);
    check_clear("burst");

    // Duty: one channel reaches the bound in a block
    directed_limits();
    limits.burst_max = 16'hFFFF;
    set_idle();
    apply_reset(2);
    step();
    while ((m_u % block_length()) != 0) step();
    code[3]   = 2'b01;
    first_bad = m_u + limits.duty_max;
    repeat (limits.duty_max) step();
    all_pulse();
    step();
    measure_clamp("duty", first_bad);
    check_clear("duty");

    // HV above its limit
    directed_limits();
    set_idle();
    apply_reset(2);
    repeat (3) step();
    all_pulse();
    hv = 2'd2;
    repeat (5) step();
    hv = 2'd3;
    first_bad = m_u;
    step();
    measure_clamp("hv", first_bad);
    check_clear("hv");

    // Code 11 on the last channel
    set_idle();
    apply_reset(2);
    repeat (3) step();
    all_pulse();
    repeat (4) step();
    code[NumChannels-1] = 2'b11;
    first_bad = m_u;
    step();
    measure_clamp("code", first_bad);
    check_clear("code");

    // Watchdog without a kick
    directed_limits();
    limits.burst_max = 16'hFFFF;
    limits.duty_max = 24'hFFFFFF;
    limits.watchdog_timeout = 24'd40;
    set_idle();
    enable = 1'b0;
    apply_reset(2);
    repeat (3) step();
    enable = 1'b1;
    kick   = 1'b1;
    step();
    all_pulse();
    first_bad = m_u + limits.watchdog_timeout;
    repeat (limits.watchdog_timeout) step();
    step();
    measure_clamp("watchdog", first_bad);
    check_clear("watchdog");

    // Holdoff clamps at once and latches nothing
    directed_limits();
    set_idle();
    apply_reset(2);
    repeat (3) step();
    all_pulse();
    repeat (5) step();
    holdoff = 1'b1;
    step();
    if (pulser !== '0 || fault) begin
      check_fail($sformatf("holdoff: outputs %s, fault %b",
                           (pulser === '0) ? "clamped" : "driven", fault));
    end else begin
      $display("safe: holdoff: every output at clamp one cycle after the holdoff, no fault");
    end
    repeat (5) step();
    holdoff = 1'b0;
    repeat (5) step();

    // Reset in mid-burst, then requests and controls in the first cycle after it
    firing_start = 1'b1;
    all_pulse();
    repeat (7) step();
    #2;
    apply_reset(3);
    all_pulse();
    kick = 1'b1;
    clear = 1'b1;
    firing_start = 1'b1;
    step();
    if (pulser !== '0) begin
      check_fail("first cycle after reset drove a pulse");
    end
    repeat (4) step();
    if (pulser === '0 || fault) begin
      check_fail($sformatf("no pulse after reset (fault %b)", fault));
    end else begin
      $display("safe: reset in mid-burst clamped at once; first cycle after reset handled");
    end
    set_idle();
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
    end
    void'($urandom(seed));
    set_idle();
    enable  = 1'b0;
    holdoff = 1'b0;
    directed_limits();
    #1;
    @(negedge clk);

    $display("safe: directed violations, %0d channels", NumChannels);
    directed();

    for (int round = 0; round < 12; round++) begin
      random_limits();
      set_idle();
      enable  = 1'b1;
      holdoff = 1'b0;
      apply_reset(1 + round % 3);
      $display(
          "safe: random round %0d: burst_max %0d block 2**%0d x %0d duty_max %0d hv_max %0d watchdog %0d",
          round, limits.burst_max, limits.duty_block_log2, limits.duty_blocks, limits.duty_max,
          limits.hv_max, limits.watchdog_timeout);
      run_random(6000);
    end

    $display(
        "safe: %0d cycles, %0d pulse cycles, faults by cause burst %0d duty %0d hv %0d code %0d watchdog %0d",
        cycles, pulses, cause_seen[0], cause_seen[1], cause_seen[2], cause_seen[3], cause_seen[4]);
    $display("safe: clears refused %0d, accepted %0d", clears_refused, clears_accepted);
    for (int i = 0; i < 5; i++) begin
      if (cause_seen[i] == 0) begin
        check_fail($sformatf("cause bit %0d never exercised", i));
      end
    end
    if (clears_refused == 0 || clears_accepted == 0) begin
      check_fail("clear refusal or acceptance never exercised");
    end
    check_verdict(cycles);
  end

  // Stop a run that hangs
  always @(posedge clk) begin
    watchdog_cycles++;
    if (watchdog_cycles > WatchdogCycles) begin
      check_abort("cycle watchdog expired");
    end
  end

endmodule
