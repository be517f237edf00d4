// Pulser model

module szb_pulser_model
  import szb_tb_pkg::*;
#(
    parameter int unsigned NumChannels = 128,
    // Every pair of firings has at least 1,278 clamp cycles between their
    // pulses (the setup window less one frame, plus TxLatency), so a quiet
    // stretch this long always separates two firings.
    parameter int unsigned QuietCycles = 1270
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic          [NumChannels-1:0][1:0] pulser_i,
    input  logic          [            1:0]      hv_sel_i,
    input  szb_pkg::szb_safe_limits_t           safe_limits_i,
    output int                                  level_o         [NumChannels],
    output logic                                transmit_o,
    output longint unsigned                     transmit_cycle_o
);

  localparam logic [1:0] CodeClamp = 2'b00;
  localparam logic [1:0] CodePlus = 2'b01;
  localparam logic [1:0] CodeMinus = 2'b10;
  localparam logic [1:0] CodeNever = 2'b11;
  localparam int unsigned MaxReported = 8;

  longint unsigned cycle;
  bit armed;
  logic [1:0] hv_prev;
  longint unsigned quiet;
  int unsigned transmits;
  int unsigned violations;
  int unsigned burst[NumChannels];
  longint signed first_pulse[NumChannels];
  longint unsigned pulses[NumChannels][$];
  int unsigned pulse_total;

  // Duty window in cycles, the block length times the block count plus one
  function automatic longint unsigned duty_window();
    int unsigned block_log2;
    block_log2 = safe_limits_i.duty_block_log2;
    if (block_log2 < 4) block_log2 = 4;
    if (block_log2 > 24) block_log2 = 24;
    return (longint'(safe_limits_i.duty_blocks) << block_log2) + 1;
  endfunction

  // Count every violation and print the first few
  function automatic void violation(string message);
    violations++;
    if (violations <= MaxReported) tb_error($sformatf("pulser model: %s", message));
    else error_count++;
  endfunction

  // Forget every count, as a reset of the block does
  function automatic void clear_counts();
    foreach (burst[c]) begin
      burst[c] = 0;
      first_pulse[c] = -1;
      pulses[c].delete();
    end
    quiet = QuietCycles;
  endfunction

  initial begin
    cycle = 0;
    armed = 0;
    hv_prev = '0;
    transmits = 0;
    violations = 0;
    pulse_total = 0;
    transmit_o = 1'b0;
    transmit_cycle_o = 0;
    foreach (level_o[c]) level_o[c] = 0;
    clear_counts();
  end

  // Drive the element levels in units of the selected HV rail
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      case (pulser_i[c])
        CodePlus: level_o[c] = int'(hv_sel_i) + 1;
        CodeMinus: level_o[c] = -(int'(hv_sel_i) + 1);
        default: level_o[c] = 0;
      endcase
    end
  end

  // Check the pins of the previous edge
  always @(posedge clk_i) begin
    longint unsigned now;
    longint unsigned window;
    bit pulsing;
    now = cycle;
    cycle <= cycle + 1;
    transmit_o <= 1'b0;
    if (!rst_ni) armed = 1'b1;

    if (armed) begin
      // Check the code and the HV change
      pulsing = pulser_i != '0;
      for (int c = 0; c < NumChannels && pulsing; c++) begin
        if (pulser_i[c] == CodeNever) violation($sformatf("channel %0d drives code 11", c));
      end
      if (hv_sel_i != hv_prev && pulsing) begin
        violation($sformatf("HV level changes from %0d to %0d while a channel drives", hv_prev,
                            hv_sel_i));
      end
      hv_prev = hv_sel_i;

      if (!rst_ni) begin
        clear_counts();
      end else if (!pulsing) begin
        if (quiet < QuietCycles) quiet++;
      end else begin
        // Open a transmit after a quiet stretch
        if (quiet >= QuietCycles) begin
          foreach (burst[c]) begin
            burst[c] = 0;
            first_pulse[c] = -1;
          end
          transmits++;
          transmit_o <= 1'b1;
          transmit_cycle_o <= now - 1;
        end
        quiet = 0;

        // Count burst and duty per pulsing channel
        window = duty_window();
        for (int c = 0; c < NumChannels; c++) begin
          if (pulser_i[c] == CodePlus || pulser_i[c] == CodeMinus) begin
            pulse_total++;
            if (first_pulse[c] < 0) first_pulse[c] = longint'(now - 1);
            burst[c]++;
            if (burst[c] > safe_limits_i.burst_max) begin
              violation($sformatf("channel %0d: burst of %0d pulse cycles above burst_max %0d", c,
                                  burst[c], safe_limits_i.burst_max));
            end
            pulses[c].push_back(now);
            while (pulses[c].size() != 0 && pulses[c][0] + window <= now) begin
              void'(pulses[c].pop_front());
            end
            if (pulses[c].size() > safe_limits_i.duty_max) begin
              violation($sformatf("channel %0d: %0d pulse cycles in %0d cycles, duty_max %0d", c,
                                  pulses[c].size(), window, safe_limits_i.duty_max));
            end
          end
        end
      end
    end
  end

  final begin
    $display("pulser model: %0d transmits, %0d pulse cycles, %0d violations", transmits,
             pulse_total, violations);
  end

endmodule
