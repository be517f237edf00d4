// Duty walk over the firing list

module szb_valid_duty #(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull,
    localparam int unsigned TxWidth = $clog2(Cfg.NumTxProfiles),
    localparam int unsigned BurstWidth = 20,
    localparam int unsigned TotalWidth = szb_valid_pkg::DutyWidth
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         start_i,
    input  logic [                 12:0]                 length_i,
    input  logic [Cfg.NumTxProfiles-1:0][BurstWidth-1:0] burst_i,
    input  logic [       BurstWidth-1:0]                 burst_peak_i,
    input  logic [                  7:0]                 block_log2_i,
    input  logic [                  3:0]                 blocks_i,
    input  logic [                 23:0]                 duty_max_i,
    output logic                                         list_req_o,
    output logic [                 11:0]                 list_index_o,
    input  logic [                 63:0]                 list_rdata_i,
    output logic                                         busy_o,
    output logic                                         list_bad_o,
    output logic [       TotalWidth-1:0]                 opening_o
);

  import szb_pkg::*;
  import szb_valid_pkg::ReadLatency;

  localparam int unsigned MaxEntries = 4096;
  localparam int unsigned IndexWidth = 13;
  localparam int unsigned HeadWidth = 14;
  localparam int unsigned WindowWidth = 29;
  localparam int unsigned LapWidth = 34;
  localparam int unsigned SumWidth = 34;
  localparam int unsigned RemWidth = 36;
  localparam int unsigned BlockLog2Min = 4;
  localparam int unsigned BlockLog2Max = 24;
  localparam int unsigned Divisor = 10;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoWidth = PriWidth + BurstWidth;
  localparam int unsigned CountWidth = $clog2(FifoDepth + 1);
  // Saturate the whole-lap sum above any duty_max
  localparam logic [SumWidth-1:0] LapSumMax = SumWidth'(1) << 26;

  typedef enum logic [3:0] {
    StIdle,
    StWindow,
    StLap,
    StLapWait,
    StLaps,
    StWalk,
    StTotal,
    StBase,
    StSum,
    StCompare
  } state_e;

  state_e state_q;
  logic [IndexWidth-1:0] entries_q;
  logic [4:0] step_q;

  // Window length in cycles, then in frames rounded up
  logic [4:0] block_log2;
  logic [WindowWidth-1:0] window_cycles;
  logic [WindowWidth-1:0] window_frames_q;
  logic [3:0] ten_rem_q;
  logic [4:0] ten_trial;

  always_comb begin
    if (block_log2_i < 8'(BlockLog2Min)) begin
      block_log2 = 5'(BlockLog2Min);
    end else if (block_log2_i > 8'(BlockLog2Max)) begin
      block_log2 = 5'(BlockLog2Max);
    end else begin
      block_log2 = block_log2_i[4:0];
    end
  end

  assign window_cycles = (WindowWidth'({1'b0, blocks_i} + 5'd1) << block_log2) +
      WindowWidth'(Divisor - 1);
  assign ten_trial = {ten_rem_q, window_cycles[step_q]};

  // Lap of the list: frames and burst cycles
  logic [ReadLatency-1:0] read_valid_q;
  logic [ReadLatency-1:0] read_head_q;
  logic read_valid;
  logic read_head;
  logic [IndexWidth-1:0] lap_index_q;
  logic [LapWidth-1:0] lap_frames_q;
  logic [LapWidth-1:0] lap_burst_q;
  logic [PriWidth-1:0] entry_pri;
  logic [BurstWidth-1:0] entry_burst;

  assign read_valid  = read_valid_q[ReadLatency-1];
  assign read_head   = read_head_q[ReadLatency-1];
  assign entry_pri   = list_rdata_i[32+:PriWidth];
  assign entry_burst = burst_i[list_rdata_i[TxWidth-1:0]];

  // Whole laps in the window and the rest
  logic [LapWidth-1:0] lap_rem_q;
  logic [  LapWidth:0] lap_trial;
  logic [SumWidth-1:0] laps_sum_q;
  logic [SumWidth-1:0] laps_double;

  assign lap_trial   = {lap_rem_q, window_frames_q[step_q]};
  assign laps_double = (laps_sum_q >= LapSumMax) ? LapSumMax : {laps_sum_q[SumWidth-2:0], 1'b0};

  // Entry streams for the window head and tail
  logic head_push, tail_push;
  logic head_pop, tail_pop;
  logic head_full, tail_full;
  logic head_empty, tail_empty;
  logic [CountWidth-1:0] head_count, tail_count;
  logic [FifoWidth-1:0] head_entry, tail_entry;
  logic [PriWidth-1:0] head_pri, tail_pri;
  logic [BurstWidth-1:0] head_burst, tail_burst;
  logic [ HeadWidth-1:0] head_read_q;
  logic [IndexWidth-1:0] head_addr_q;
  logic [IndexWidth-1:0] tail_read_q;
  logic head_room, tail_room;
  logic head_issue, tail_issue;
  logic prefer_tail_q;
  logic [CountWidth-1:0] head_flight, tail_flight;

  // Count the reads of each stream on their way from the list
  always_comb begin
    head_flight = '0;
    tail_flight = '0;
    for (int s = 0; s < ReadLatency; s++) begin
      if (read_valid_q[s] && read_head_q[s]) begin
        head_flight = head_flight + 1'b1;
      end
      if (read_valid_q[s] && !read_head_q[s]) begin
        tail_flight = tail_flight + 1'b1;
      end
    end
  end

  assign head_push = read_valid && state_q == StWalk && read_head;
  assign tail_push = read_valid && state_q == StWalk && !read_head;
  assign {head_pri, head_burst} = head_entry;
  assign {tail_pri, tail_burst} = tail_entry;
  assign head_room = 32'(head_count) + 32'(head_flight) < FifoDepth &&
      head_read_q < HeadWidth'({entries_q, 1'b0});
  assign tail_room = 32'(tail_count) + 32'(tail_flight) < FifoDepth && tail_read_q < entries_q;
  assign head_issue = state_q == StWalk && head_room && !(tail_room && prefer_tail_q);
  assign tail_issue = state_q == StWalk && tail_room && !head_issue;

  szb_fifo #(
      .Depth(FifoDepth),
      .Width(FifoWidth)
  ) u_head_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(start_i),
      .push_i (head_push),
      .wdata_i({entry_pri, entry_burst}),
      .full_o (head_full),
      .pop_i  (head_pop),
      .rdata_o(head_entry),
      .empty_o(head_empty),
      .count_o(head_count)
  );

  szb_fifo #(
      .Depth(FifoDepth),
      .Width(FifoWidth)
  ) u_tail_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(start_i),
      .push_i (tail_push),
      .wdata_i({entry_pri, entry_burst}),
      .full_o (tail_full),
      .pop_i  (tail_pop),
      .rdata_o(tail_entry),
      .empty_o(tail_empty),
      .count_o(tail_count)
  );

  // Window walk: tail entry t, head entries after it up to t + length
  logic [IndexWidth-1:0] tail_next_q;
  logic [HeadWidth-1:0] head_q;
  logic signed [RemWidth-1:0] rem_q;
  logic [RemWidth-1:0] rem_start_q;
  logic [SumWidth-1:0] sum_q;
  logic [BurstWidth-1:0] prev_burst_q;
  logic [SumWidth-1:0] open_sum_q;
  logic [SumWidth-1:0] peak_sum_q;
  logic head_open;
  logic head_step;
  logic window_done;
  logic tail_step;
  logic tail_first;
  logic walk_done;

  assign head_open = rem_q > 0 && head_q < HeadWidth'(tail_next_q) + HeadWidth'(entries_q);
  assign head_step = state_q == StWalk && head_open && !head_empty;
  assign window_done = state_q == StWalk && !head_open;
  assign tail_first = head_q == HeadWidth'(tail_next_q);
  assign walk_done = window_done && tail_next_q == entries_q;
  assign tail_step = window_done && tail_next_q != entries_q && !tail_empty &&
      (!tail_first || !head_empty);
  assign head_pop = head_step || (tail_step && tail_first);
  assign tail_pop = tail_step;

  // Read requests
  always_comb begin
    list_req_o   = 1'b0;
    list_index_o = '0;
    if (state_q == StLap) begin
      list_req_o   = 1'b1;
      list_index_o = lap_index_q[11:0];
    end else if (head_issue) begin
      list_req_o   = 1'b1;
      list_index_o = head_addr_q[11:0];
    end else if (tail_issue) begin
      list_req_o   = 1'b1;
      list_index_o = tail_read_q[11:0];
    end
  end

  // Totals in burst cycles
  logic [TotalWidth-1:0] boundary_q;
  logic [TotalWidth-1:0] base_q;
  logic [TotalWidth-1:0] list_total_q;
  logic [TotalWidth-1:0] opening_q;

  // Sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= StIdle;
      entries_q       <= '0;
      step_q          <= '0;
      window_frames_q <= '0;
      ten_rem_q       <= '0;
      read_valid_q    <= '0;
      read_head_q     <= '0;
      lap_index_q     <= '0;
      lap_frames_q    <= '0;
      lap_burst_q     <= '0;
      lap_rem_q       <= '0;
      laps_sum_q      <= '0;
      head_read_q     <= '0;
      head_addr_q     <= '0;
      tail_read_q     <= '0;
      prefer_tail_q   <= 1'b0;
      tail_next_q     <= '0;
      head_q          <= '0;
      rem_q           <= '0;
      rem_start_q     <= '0;
      sum_q           <= '0;
      prev_burst_q    <= '0;
      open_sum_q      <= '0;
      peak_sum_q      <= '0;
      boundary_q      <= '0;
      base_q          <= '0;
      list_total_q    <= '0;
      opening_q       <= '0;
      list_bad_o      <= 1'b0;
    end else begin
      read_valid_q <= {read_valid_q[ReadLatency-2:0], list_req_o};
      read_head_q  <= {read_head_q[ReadLatency-2:0], head_issue};
      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            // Cover at most the list RAM
            entries_q    <= (length_i > 13'(MaxEntries)) ? 13'(MaxEntries) : length_i;
            step_q       <= 5'(WindowWidth - 1);
            ten_rem_q    <= '0;
            lap_index_q  <= '0;
            lap_frames_q <= '0;
            lap_burst_q  <= '0;
            laps_sum_q   <= '0;
            open_sum_q   <= '0;
            peak_sum_q   <= '0;
            list_bad_o   <= 1'b0;
            state_q      <= StWindow;
          end
        end

        // Divide the window by ten, one quotient bit per cycle
        StWindow: begin
          if (ten_trial >= 5'(Divisor)) begin
            ten_rem_q <= 4'(ten_trial - 5'(Divisor));
            window_frames_q[step_q] <= 1'b1;
          end else begin
            ten_rem_q <= ten_trial[3:0];
            window_frames_q[step_q] <= 1'b0;
          end
          step_q <= step_q - 1'b1;
          if (step_q == '0) begin
            state_q <= (entries_q == '0) ? StTotal : StLap;
          end
        end

        // Read every entry once
        StLap: begin
          lap_index_q <= lap_index_q + 1'b1;
          if (lap_index_q == entries_q - 1'b1) begin
            state_q <= StLapWait;
          end
        end

        // Wait for the last entry of the lap
        StLapWait: begin
          step_q     <= 5'(WindowWidth - 1);
          lap_rem_q  <= '0;
          laps_sum_q <= '0;
          if (!(|read_valid_q[ReadLatency-2:0])) begin
            state_q <= StLaps;
          end
        end

        // Divide the window by the lap, adding the lap's burst cycles per whole lap
        StLaps: begin
          if (lap_trial >= (LapWidth + 1)'(lap_frames_q)) begin
            lap_rem_q <= LapWidth'(lap_trial - (LapWidth + 1)'(lap_frames_q));
            laps_sum_q <= (laps_double + SumWidth'(lap_burst_q) >= LapSumMax) ? LapSumMax :
                laps_double + SumWidth'(lap_burst_q);
          end else begin
            lap_rem_q  <= LapWidth'(lap_trial);
            laps_sum_q <= laps_double;
          end
          step_q <= step_q - 1'b1;
          if (step_q == '0) begin
            head_read_q   <= '0;
            head_addr_q   <= '0;
            tail_read_q   <= '0;
            prefer_tail_q <= 1'b0;
            tail_next_q   <= '0;
            head_q        <= '0;
            sum_q         <= '0;
            prev_burst_q  <= '0;
            open_sum_q    <= '0;
            peak_sum_q    <= '0;
            state_q       <= StWalk;
          end
        end

        StWalk: begin
          if (walk_done) begin
            state_q <= StTotal;
          end
        end

        // Add the whole laps and one burst per block boundary in the window
        StTotal: begin
          boundary_q <= TotalWidth'(blocks_i * burst_peak_i);
          state_q    <= StBase;
        end

        StBase: begin
          base_q  <= TotalWidth'(laps_sum_q) + boundary_q;
          state_q <= StSum;
        end

        StSum: begin
          list_total_q <= base_q + TotalWidth'(peak_sum_q);
          opening_q    <= base_q + TotalWidth'(open_sum_q);
          state_q      <= StCompare;
        end

        StCompare: begin
          list_bad_o <= list_total_q > TotalWidth'(duty_max_i);
          state_q    <= StIdle;
        end

        default: state_q <= StIdle;
      endcase

      // Sum the lap
      if (read_valid && (state_q == StLap || state_q == StLapWait)) begin
        lap_frames_q <= lap_frames_q + LapWidth'(entry_pri);
        lap_burst_q  <= lap_burst_q + LapWidth'(entry_burst);
      end

      // Start the walk with the rest of the window
      if (state_q == StLaps && step_q == '0) begin
        rem_q       <= RemWidth'(lap_trial >= (LapWidth + 1)'(lap_frames_q) ?
            lap_trial - (LapWidth + 1)'(lap_frames_q) : lap_trial);
        rem_start_q <= RemWidth'(lap_trial >= (LapWidth + 1)'(lap_frames_q) ?
            lap_trial - (LapWidth + 1)'(lap_frames_q) : lap_trial);
      end

      // Issue head and tail reads by turns
      if (head_issue) begin
        head_read_q   <= head_read_q + 1'b1;
        head_addr_q   <= (head_addr_q == entries_q - 1'b1) ? '0 : head_addr_q + 1'b1;
        prefer_tail_q <= 1'b1;
      end
      if (tail_issue) begin
        tail_read_q   <= tail_read_q + 1'b1;
        prefer_tail_q <= 1'b0;
      end

      // Take the next head entry into the window
      if (head_step) begin
        sum_q  <= sum_q + SumWidth'(head_burst);
        rem_q  <= rem_q - RemWidth'(head_pri);
        head_q <= head_q + 1'b1;
      end

      // Close the window of the current tail and move the tail on
      if (window_done && (walk_done || tail_step)) begin
        if (tail_next_q == '0) begin
          open_sum_q <= sum_q;
        end else if (sum_q > peak_sum_q) begin
          peak_sum_q <= sum_q;
        end
      end
      if (tail_step) begin
        if (tail_first) begin
          sum_q  <= SumWidth'(tail_burst);
          head_q <= head_q + 1'b1;
          rem_q  <= rem_start_q;
        end else begin
          sum_q <= sum_q - SumWidth'(prev_burst_q);
          rem_q <= rem_q + RemWidth'(tail_pri);
        end
        prev_burst_q <= tail_burst;
        tail_next_q  <= tail_next_q + 1'b1;
      end
    end
  end

  assign busy_o = state_q != StIdle;

  assign opening_o = opening_q;

`ifndef SYNTHESIS
  // Lint counts the disable condition as a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == StIdle)
  else $error("szb_valid_duty: start while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_push |-> !head_full)
  else $error("szb_valid_duty: head stream overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_push |-> !tail_full)
  else $error("szb_valid_duty: tail stream overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_step |-> !tail_step)
  else $error("szb_valid_duty: head and tail step together");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == StWalk |-> head_q >= HeadWidth'(tail_next_q))
  else $error("szb_valid_duty: head behind the tail");
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid |-> !$isunknown(list_rdata_i))
  else $error("szb_valid_duty: unknown entry");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
