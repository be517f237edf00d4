// Transmit profile checks

module szb_valid_tx #(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull,
    localparam int unsigned TxWidth = $clog2(Cfg.NumTxProfiles),
    localparam int unsigned BurstWidth = 20
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         clear_i,
    input  logic                                         word_valid_i,
    input  logic [                  6:0]                 word_index_i,
    input  logic [          TxWidth-1:0]                 word_profile_i,
    input  logic [                 31:0]                 word_i,
    input  logic [Cfg.NumTxProfiles-1:0][          19:0] pri_i,
    input  logic [                 15:0]                 burst_max_i,
    input  logic [                  1:0]                 hv_max_i,
    output logic                                         busy_o,
    output logic                                         limit_bad_o,
    output logic                                         end_bad_o,
    output logic [Cfg.NumTxProfiles-1:0][BurstWidth-1:0] burst_o,
    output logic [       BurstWidth-1:0]                 burst_peak_o
);

  import szb_pkg::*;

  localparam int unsigned MaskWords = (Cfg.NumChannels + 31) / 32;
  localparam int unsigned DelayWords = Cfg.NumChannels / 2;
  localparam int unsigned DurationWidth = 14;
  localparam int unsigned LengthWidth = 21;
  localparam int unsigned EndWidth = 26;
  localparam logic [1:0] LevelZero = 2'd0;
  localparam logic [1:0] LevelMax = 2'd2;

  // Word kinds by offset in the profile
  logic enable_word;
  logic delay_word;
  logic wave_word;
  logic control_word;

  assign enable_word = word_valid_i && word_index_i >= 7'(TxWordEnable) &&
      word_index_i < 7'(TxWordEnable + MaskWords);
  assign delay_word = word_valid_i && word_index_i < 7'(DelayWords);
  assign wave_word = word_valid_i && word_index_i >= 7'(TxWordWave) &&
      word_index_i < 7'(TxWordControl);
  assign control_word = word_valid_i && word_index_i == 7'(TxWordControl);

  // Enables, then the largest enabled delay
  logic [32*MaskWords-1:0] enable_q;
  logic [TxDelayWidth-1:0] delay_peak_q;
  logic any_enabled_q;
  logic [TxDelayWidth-1:0] delay_low, delay_high, delay_pair;
  logic enable_low, enable_high;
  logic [$clog2(32*MaskWords)-1:0] element_low;

  assign element_low = {word_index_i[$clog2(32*MaskWords)-2:0], 1'b0};
  assign enable_low  = enable_q[element_low];
  assign enable_high = enable_q[element_low+1'b1];
  assign delay_low   = enable_low ? word_i[TxDelayWidth-1:0] : '0;
  assign delay_high  = enable_high ? word_i[16+:TxDelayWidth] : '0;
  assign delay_pair  = (delay_low > delay_high) ? delay_low : delay_high;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q      <= '0;
      delay_peak_q  <= '0;
      any_enabled_q <= 1'b0;
    end else begin
      for (int w = 0; w < MaskWords; w++) begin
        if (enable_word && word_index_i == 7'(TxWordEnable + w)) begin
          enable_q[32*w+:32] <= word_i;
        end
      end
      if (enable_word) begin
        delay_peak_q  <= '0;
        any_enabled_q <= 1'b0;
      end else if (delay_word) begin
        any_enabled_q <= any_enabled_q || enable_low || enable_high;
        if (delay_pair > delay_peak_q) begin
          delay_peak_q <= delay_pair;
        end
      end
    end
  end

  // Segment pairs up to the first zero duration
  logic [DurationWidth-1:0] duration_low, duration_high;
  logic [1:0] level_low, level_high;
  logic live_low, live_high;
  logic ended_q;
  logic pair_valid_q;
  logic [DurationWidth:0] pair_length_q, pair_burst_q;
  logic pair_bad_q;

  assign duration_low = word_i[DurationWidth-1:0];
  assign level_low = word_i[15:14];
  assign duration_high = word_i[16+:DurationWidth];
  assign level_high = word_i[31:30];
  assign live_low = !ended_q && duration_low != '0;
  assign live_high = live_low && duration_high != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q       <= 1'b0;
      pair_valid_q  <= 1'b0;
      pair_length_q <= '0;
      pair_burst_q  <= '0;
      pair_bad_q    <= 1'b0;
    end else begin
      pair_valid_q <= wave_word;
      if (enable_word) begin
        ended_q <= 1'b0;
      end else if (wave_word) begin
        ended_q <= !live_high;
        pair_length_q <= (live_low ? (DurationWidth + 1)'(duration_low) : '0) +
            (live_high ? (DurationWidth + 1)'(duration_high) : '0);
        pair_burst_q <= (live_low && level_low != LevelZero ? (DurationWidth + 1)'(duration_low) : '0) +
            (live_high && level_high != LevelZero ? (DurationWidth + 1)'(duration_high) : '0);
        pair_bad_q <= (live_low && (duration_low < DurationWidth'(TxSegmentMin) ||
                                    level_low > LevelMax)) ||
            (live_high && (duration_high < DurationWidth'(TxSegmentMin) || level_high > LevelMax));
      end
    end
  end

  // Waveform length and burst length
  logic [LengthWidth-1:0] length_q;
  logic [BurstWidth-1:0] burst_q;
  logic segment_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      length_q      <= '0;
      burst_q       <= '0;
      segment_bad_q <= 1'b0;
    end else if (enable_word) begin
      length_q      <= '0;
      burst_q       <= '0;
      segment_bad_q <= 1'b0;
    end else if (pair_valid_q) begin
      length_q      <= length_q + LengthWidth'(pair_length_q);
      burst_q       <= burst_q + BurstWidth'(pair_burst_q);
      segment_bad_q <= segment_bad_q || pair_bad_q;
    end
  end

  // Close the profile one cycle after its control word
  logic close_q;
  logic [TxWidth-1:0] profile_q;
  logic hv_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_q   <= 1'b0;
      profile_q <= '0;
      hv_bad_q  <= 1'b0;
    end else begin
      close_q <= control_word;
      if (control_word) begin
        profile_q <= word_profile_i;
        hv_bad_q  <= word_i[1:0] > hv_max_i;
      end
    end
  end

  // Transmit end and the start of the next setup window, in cycles from slot 0 of the firing
  logic end_valid_q;
  logic [EndWidth-1:0] end_q;
  logic signed [EndWidth-1:0] setup_q;
  logic compare_valid_q;
  logic [EndWidth-1:0] end_compare_q;
  logic signed [EndWidth-1:0] setup_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_q     <= 1'b0;
      end_q           <= '0;
      setup_q         <= '0;
      compare_valid_q <= 1'b0;
      end_compare_q   <= '0;
      setup_cycles_q  <= '0;
    end else begin
      end_valid_q <= close_q;
      if (close_q) begin
        // Only a firing with an active channel transmits
        if (any_enabled_q && length_q != '0) begin
          end_q <= EndWidth'(TxLatency) + EndWidth'(delay_peak_q) + EndWidth'(length_q);
        end else begin
          end_q <= EndWidth'(TxLatency);
        end
        setup_q <= EndWidth'(pri_i[profile_q]) - EndWidth'(SetupFrames);
      end
      compare_valid_q <= end_valid_q;
      if (end_valid_q) begin
        end_compare_q  <= end_q;
        setup_cycles_q <= (setup_q <<< 3) + (setup_q <<< 1);
      end
    end
  end

  // Results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_bad_o  <= 1'b0;
      end_bad_o    <= 1'b0;
      burst_o      <= '0;
      burst_peak_o <= '0;
    end else if (clear_i) begin
      limit_bad_o  <= 1'b0;
      end_bad_o    <= 1'b0;
      burst_peak_o <= '0;
    end else begin
      if (close_q) begin
        burst_o[profile_q] <= burst_q;
        if (burst_q > burst_peak_o) begin
          burst_peak_o <= burst_q;
        end
        if (segment_bad_q || hv_bad_q || 32'(burst_q) > 32'(burst_max_i)) begin
          limit_bad_o <= 1'b1;
        end
      end
      if (compare_valid_q && (setup_cycles_q < 0 || end_compare_q > EndWidth'(setup_cycles_q))) begin
        end_bad_o <= 1'b1;
      end
    end
  end

  assign busy_o = pair_valid_q || close_q || end_valid_q || compare_valid_q;

`ifndef SYNTHESIS
  // Lint counts the disable condition as a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_valid_i |-> !$isunknown(word_i))
  else $error("szb_valid_tx: unknown profile word");
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_q |-> !pair_valid_q)
  else $error("szb_valid_tx: profile closed before its waveform settled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) enable_word |-> !pair_valid_q)
  else $error("szb_valid_tx: profile started before the last one settled");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
