// Transmit safety limiter

module szb_safe
  import szb_pkg::*;
#(
    parameter szb_cfg_t Cfg = SzbCfgFull,
    localparam int unsigned NumChannels = Cfg.NumChannels
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  szb_safe_limits_t                        limits_i,
    input  logic             [NumChannels-1:0][1:0] code_i,
    input  logic             [            1:0]      hv_i,
    input  logic                                    firing_start_i,
    input  logic                                    holdoff_i,
    input  logic                                    enable_i,
    input  logic                                    kick_i,
    input  logic                                    clear_i,
    output logic             [NumChannels-1:0][1:0] pulser_o,
    output logic             [            1:0]      hv_sel_o,
    output logic                                    fault_o,
    output szb_safe_cause_t                         cause_o,
    output logic                                    violation_o,
    output logic             [           23:0]      duty_used_o
);

  localparam int unsigned DutyWidth = 24;
  localparam int unsigned BurstWidth = 16;
  localparam int unsigned HistDepth = 15;
  localparam int unsigned SumWidth = 28;
  localparam int unsigned ThresholdWidth = SumWidth + 1;
  localparam int unsigned BlockLog2Min = 4;
  localparam int unsigned BlockLog2Max = 24;
  localparam logic [DutyWidth-1:0] DutyFull = '1;

  // Limits and their derived values
  logic [DutyWidth-1:0] block_mask;
  logic [4:0] block_log2;
  logic [3:0] hist_count;
  logic [DutyWidth-1:0] hist_oldest;

  // Gate and checks
  logic ready_q;
  logic open;
  logic [NumChannels-1:0] pulse_req;
  logic [NumChannels-1:0] code_bad;
  logic [NumChannels-1:0] burst_hit;
  logic [NumChannels-1:0] duty_hit;
  logic hv_bad;
  logic watchdog_bad;
  szb_safe_cause_t fail;
  logic any_fail;
  logic persist;
  logic clear_ok;
  logic [NumChannels-1:0] drive;

  // Fault latch and outputs
  logic [NumChannels-1:0][1:0] pulser_q;
  logic [1:0] hv_sel_q;
  logic fault_q;
  szb_safe_cause_t cause_q;
  logic persist_q;

  // Burst, duty and watchdog state
  logic [NumChannels-1:0][BurstWidth-1:0] burst_q;
  logic [NumChannels-1:0][DutyWidth-1:0] on_q;
  logic [NumChannels-1:0] at_max;
  logic inc_any;
  logic [DutyWidth-1:0] max_q;
  logic [DutyWidth-1:0] max_plus_one;
  logic [DutyWidth-1:0] max_next;
  logic [SumWidth-1:0] sum_keep;
  logic [SumWidth-1:0] sum_grow;
  logic signed [ThresholdWidth-1:0] end_keep;
  logic signed [ThresholdWidth-1:0] end_grow;
  logic [DutyWidth-1:0] cycle_q;
  logic block_end;
  logic [DutyWidth-1:0] hist_q[HistDepth];
  logic [SumWidth-1:0] hist_sum_q;
  logic [SumWidth-1:0] keep_sum_q;
  logic signed [ThresholdWidth-1:0] threshold_q;
  logic signed [ThresholdWidth-1:0] threshold;
  logic signed [ThresholdWidth-1:0] end_threshold_q;
  logic [SumWidth:0] used_sum;
  logic [DutyWidth-1:0] used_q;
  logic [DutyWidth-1:0] watchdog_q;

  // Clip the block length to 16 cycles and up
  always_comb begin
    if (limits_i.duty_block_log2 < 8'(BlockLog2Min)) begin
      block_log2 = 5'(BlockLog2Min);
    end else if (limits_i.duty_block_log2 > 8'(BlockLog2Max)) begin
      block_log2 = 5'(BlockLog2Max);
    end else begin
      block_log2 = limits_i.duty_block_log2[4:0];
    end
  end

  assign block_mask  = DutyWidth'((25'(1) << block_log2) - 25'(1));
  assign hist_count  = limits_i.duty_blocks;
  assign hist_oldest = (hist_count == '0) ? '0 : hist_q[hist_count-1'b1];

  // Use the limit itself in the first cycle, before the threshold register
  // has loaded it
  assign threshold   = ready_q ? threshold_q : ThresholdWidth'(limits_i.duty_max);

  // Check every request against the limits
  for (genvar c = 0; c < NumChannels; c++) begin : g_check
    logic burst_full;
    logic duty_full;

    assign pulse_req[c] = (code_i[c] == PulsePos) || (code_i[c] == PulseNeg);
    assign code_bad[c] = (code_i[c] == 2'b11);
    assign burst_full = (burst_q[c] >= limits_i.burst_max);
    assign duty_full = threshold[ThresholdWidth-1] || (on_q[c] >= threshold[DutyWidth-1:0]);
    assign burst_hit[c] = pulse_req[c] && burst_full;
    assign duty_hit[c] = pulse_req[c] && duty_full;
  end

  assign hv_bad = (hv_i > limits_i.hv_max);
  assign watchdog_bad = enable_i && (watchdog_q >= limits_i.watchdog_timeout);
  assign open = ready_q && enable_i && !holdoff_i && !fault_q;

  assign fail.burst = open && (|burst_hit);
  assign fail.duty = open && (|duty_hit);
  assign fail.hv = open && hv_bad;
  assign fail.code = open && (|code_bad);
  assign fail.watchdog = watchdog_bad;
  assign any_fail = |fail;
  assign persist = watchdog_bad || hv_bad || (|code_bad) || (|burst_hit) || (|duty_hit);
  assign clear_ok = clear_i && !persist_q;

  // Drive a request only in a cycle with no failing check
  for (genvar c = 0; c < NumChannels; c++) begin : g_drive
    assign drive[c] = open && pulse_req[c] && !any_fail;
  end

  // Register the outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulser_q <= '0;
      hv_sel_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        pulser_q[c] <= drive[c] ? code_i[c] : PulseClamp;
      end
      hv_sel_q <= (open && !any_fail) ? hv_i : 2'd0;
    end
  end

  // Latch the fault, setting over clearing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q   <= 1'b0;
      fault_q   <= 1'b0;
      cause_q   <= '0;
      persist_q <= 1'b0;
    end else begin
      ready_q   <= 1'b1;
      fault_q   <= any_fail || (fault_q && !clear_ok);
      cause_q   <= fail | (clear_ok ? '0 : cause_q);
      persist_q <= persist;
    end
  end

  // Count pulse cycles per burst and per block. The increments are formed
  // from the registers and only selected by the drive, which arrives late.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q <= '0;
      on_q    <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (drive[c]) begin
          burst_q[c] <= firing_start_i ? BurstWidth'(1) : burst_q[c] + 1'b1;
        end else begin
          burst_q[c] <= firing_start_i ? '0 : burst_q[c];
        end
        if (block_end) begin
          on_q[c] <= '0;
        end else if (drive[c]) begin
          on_q[c] <= on_q[c] + 1'b1;
        end
      end
    end
  end

  // Track the block maximum: it grows only when a channel at the maximum
  // pulses. Compare before the drive is known, so that the OR over the
  // channels runs beside the OR of the checks rather than after it.
  for (genvar c = 0; c < NumChannels; c++) begin : g_at_max
    assign at_max[c] = (on_q[c] == max_q) && pulse_req[c];
  end
  assign inc_any = open && !any_fail && (|at_max);
  assign max_plus_one = max_q + 1'b1;
  assign max_next = inc_any ? max_plus_one : max_q;

  // Form both block-end sums ahead of the growth decision
  assign sum_keep = keep_sum_q + SumWidth'(max_q);
  assign sum_grow = keep_sum_q + SumWidth'(max_plus_one);
  assign end_keep = end_threshold_q - ThresholdWidth'(max_q);
  assign end_grow = end_threshold_q - ThresholdWidth'(max_plus_one);

  // Count the output cycle being decided, one ahead of the clock count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= DutyWidth'(1);
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  assign block_end = ((cycle_q & block_mask) == block_mask);

  // Push the block value into the history at the end of the block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_q <= '0;
      for (int i = 0; i < HistDepth; i++) begin
        hist_q[i] <= '0;
      end
    end else if (block_end) begin
      max_q     <= '0;
      hist_q[0] <= max_next;
      for (int i = 1; i < HistDepth; i++) begin
        hist_q[i] <= hist_q[i-1];
      end
    end else begin
      max_q <= max_next;
    end
  end

  // Prepare the sums of the next block one cycle ahead. The history changes
  // only at a block end and a block lasts at least 16 cycles, so both are
  // settled by the time the block ends. Both registers load in every cycle
  // and are first read at a block end, at least 14 cycles after reset, so
  // they have no reset.
  always_ff @(posedge clk_i) begin
    keep_sum_q <= hist_sum_q - SumWidth'(hist_oldest);
    end_threshold_q <= ThresholdWidth'(limits_i.duty_max) - ThresholdWidth'(hist_sum_q)
        + ThresholdWidth'(hist_oldest);
  end

  // Update the history sum and the headroom threshold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_sum_q  <= '0;
      threshold_q <= '0;
    end else if (block_end && hist_count == '0) begin
      hist_sum_q  <= '0;
      threshold_q <= ThresholdWidth'(limits_i.duty_max);
    end else if (block_end) begin
      hist_sum_q  <= inc_any ? sum_grow : sum_keep;
      threshold_q <= inc_any ? end_grow : end_keep;
    end else begin
      threshold_q <= ThresholdWidth'(limits_i.duty_max) - ThresholdWidth'(hist_sum_q);
    end
  end

  // Export the live estimate, saturated
  assign used_sum = (SumWidth + 1)'(hist_sum_q) + (SumWidth + 1)'(max_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else if (used_sum > (SumWidth + 1)'(DutyFull)) begin
      used_q <= DutyFull;
    end else begin
      used_q <= used_sum[DutyWidth-1:0];
    end
  end

  // Run the host watchdog while transmit is enabled
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watchdog_q <= '0;
    end else if (!enable_i || kick_i) begin
      watchdog_q <= '0;
    end else if (watchdog_q < limits_i.watchdog_timeout) begin
      watchdog_q <= watchdog_q + 1'b1;
    end
  end

  assign pulser_o = pulser_q;
  assign hv_sel_o = hv_sel_q;
  assign fault_o = fault_q;
  assign cause_o = cause_q;
  assign violation_o = persist_q;
  assign duty_used_o = used_q;

`ifndef SYNTHESIS
  logic holdoff_seen_q;
  logic start_seen_q;
  logic [NumChannels-1:0][BurstWidth:0] burst_seen_q;
  logic [NumChannels-1:0][BurstWidth:0] burst_now;

  // Count bursts again at the outputs, restarting with the first output
  // decided after the firing start
  for (genvar c = 0; c < NumChannels; c++) begin : g_burst_seen
    assign burst_now[c] = (start_seen_q ? '0 : burst_seen_q[c])
        + (BurstWidth + 1)'(pulser_o[c] != PulseClamp);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holdoff_seen_q <= 1'b0;
      start_seen_q   <= 1'b0;
      burst_seen_q   <= '0;
    end else begin
      holdoff_seen_q <= holdoff_i;
      start_seen_q   <= firing_start_i;
      burst_seen_q   <= burst_now;
    end
  end

  // Prove these one-expression forms with SymbiYosys, which reads no implication
  a_clamp_under_fault_formal :
  assert property (@(posedge clk_i) !rst_ni || !fault_q || ((pulser_o == '0) && (hv_sel_o == '0)));

  a_clamp_under_holdoff_formal :
  assert property (@(posedge clk_i)
      !rst_ni || !holdoff_seen_q || ((pulser_o == '0) && (hv_sel_o == '0)));

  for (genvar c = 0; c < NumChannels; c++) begin : g_burst_formal
    a_burst_limit_formal :
    assert property (@(posedge clk_i)
        !rst_ni || burst_now[c] <= (BurstWidth + 1)'(limits_i.burst_max));

    // Tie the output count to the burst counter, which makes the proof inductive
    a_burst_count_formal :
    assert property (@(posedge clk_i) !rst_ni || burst_now[c] == (BurstWidth + 1)'(burst_q[c]));
  end

`ifndef FORMAL
  // No pulser output is nonzero while a fault is latched or transmit is held off
  property p_clamp_under_fault;
    @(posedge clk_i) disable iff (!rst_ni) fault_q |-> (pulser_o == '0) && (hv_sel_o == '0);
  endproperty
  a_clamp_under_fault :
  assert property (p_clamp_under_fault);

  property p_clamp_under_holdoff;
    @(posedge clk_i) disable iff (!rst_ni) holdoff_i |=> (pulser_o == '0) && (hv_sel_o == '0);
  endproperty
  a_clamp_under_holdoff :
  assert property (p_clamp_under_holdoff);

  // Burst length never exceeds its limit
  for (genvar c = 0; c < NumChannels; c++) begin : g_burst_assert
    property p_burst_limit;
      @(posedge clk_i) disable iff (!rst_ni) burst_now[c] <= (BurstWidth + 1)'(limits_i.burst_max);
    endproperty
    a_burst_limit :
    assert property (p_burst_limit);

    // The block maximum bounds every channel
    property p_max_bound;
      @(posedge clk_i) disable iff (!rst_ni) on_q[c] <= max_q;
    endproperty
    a_max_bound :
    assert property (p_max_bound);

    // Code 11 never reaches the pins
    property p_no_code_11;
      @(posedge clk_i) disable iff (!rst_ni) pulser_o[c] != 2'b11;
    endproperty
    a_no_code_11 :
    assert property (p_no_code_11);
  end

  // The block maximum is reached by some channel
  property p_max_reached;
    @(posedge clk_i) disable iff (!rst_ni) (max_q == '0) || max_reached();
  endproperty
  a_max_reached :
  assert property (p_max_reached);

  function automatic logic max_reached();
    logic found = 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      found |= (on_q[c] == max_q);
    end
    return found;
  endfunction

  // The history sum matches its entries
  property p_hist_sum;
    @(posedge clk_i) disable iff (!rst_ni) hist_sum_q == hist_total();
  endproperty
  a_hist_sum :
  assert property (p_hist_sum);

  function automatic logic [SumWidth-1:0] hist_total();
    logic [SumWidth-1:0] total = '0;
    for (int i = 0; i < HistDepth; i++) begin
      if (i < int'(hist_count)) begin
        total += SumWidth'(hist_q[i]);
      end
    end
    return total;
  endfunction
`endif
`endif

endmodule
