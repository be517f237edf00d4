// Firing sequencer and time base

module szb_seq
  import szb_pkg::*;
#(
    parameter szb_cfg_t Cfg = SzbCfgFull
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    output szb_time_t               time_o,
    input  logic                    run_req_i,
    input  logic                    stop_req_i,
    input  logic                    holdoff_i,
    input  logic                    tx_fault_i,
    input  szb_safe_limits_t        safe_limits_i,
    input  logic                    bank_valid_i,
    input  logic                    active_bank_i,
    input  logic             [12:0] list_length_i,
    output szb_list_req_t           list_rd_req_o,
    input  szb_list_rsp_t           list_rd_rsp_i,
    input  logic                    swap_req_i,
    output logic                    swap_ack_o,
    output szb_firing_t             firing_o,
    output logic                    boundary_o,
    output logic                    seq_idle_o,
    output logic                    running_o,
    output logic             [31:0] firing_count_o,
    output logic             [ 1:0] tx_flags_o,
    output logic                    group_open_o,
    output logic                    group_cut_o
);

  typedef enum logic [2:0] {
    StIdle,
    StArmed,
    StWait,
    StSwap,
    StRead,
    StFetch
  } state_e;

  localparam int unsigned IndexWidth = $clog2(Cfg.ListDepth);
  localparam int unsigned ListReadLatency = 2;
  localparam int unsigned BlockLog2Min = 4;
  localparam int unsigned BlockLog2Max = 24;
  localparam int unsigned QuietWidth = 29;
  // The longest duty window, 16 blocks of 2**24 cycles, where the quiet count stops
  localparam logic [QuietWidth-1:0] QuietFull = QuietWidth'(1) << (QuietWidth - 1);

  state_e state_q;
  logic [SlotWidth-1:0] slot_q;
  logic [FrameWidth-1:0] frame_q;
  logic frame_start;
  logic [FrameWidth-1:0] boundary_frame_q;
  logic at_boundary;
  logic stop_pending_q;
  logic [IndexWidth-1:0] index_q;
  logic [31:0] firing_count_q;
  szb_firing_t firing_q;
  logic [1:0] cut;
  logic [1:0] cut_q;
  logic [1:0] tx_flags_q;
  logic [4:0] block_log2;
  logic [QuietWidth-1:0] window_q;
  logic [QuietWidth-1:0] quiet_q;
  logic quiet;
  logic stopping;
  logic holdoff_q;
  logic tx_fault_q;
  logic bank_valid_q;
  logic swap_req_q;
  logic group_open_q;
  logic group_cut;
  logic announce;
  szb_list_entry_t entry;

  // Time base
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q  <= '0;
      frame_q <= '0;
    end else if (slot_q == SlotWidth'(SlotsPerFrame - 1)) begin
      slot_q  <= '0;
      frame_q <= frame_q + 1'b1;
    end else begin
      slot_q <= slot_q + 1'b1;
    end
  end

  assign time_o.slot  = slot_q;
  assign time_o.frame = frame_q;
  assign frame_start  = (slot_q == '0);
  assign at_boundary  = frame_start && (frame_q == boundary_frame_q);

  // Duty window of the safety unit, with the block length clipped as it does
  always_comb begin
    if (safe_limits_i.duty_block_log2 < 8'(BlockLog2Min)) begin
      block_log2 = 5'(BlockLog2Min);
    end else if (safe_limits_i.duty_block_log2 > 8'(BlockLog2Max)) begin
      block_log2 = 5'(BlockLog2Max);
    end else begin
      block_log2 = safe_limits_i.duty_block_log2[4:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= QuietFull;
    end else begin
      window_q <= (QuietWidth'(safe_limits_i.duty_blocks) + 1'b1) << block_log2;
    end
  end

  // Count the cycles since the boundary at which the sequencer stopped, one frame at a time.
  // A RUN takes its first boundary only once a whole duty window has passed, so the safety
  // unit holds nothing of the stopped run and the validator's walk bounds the new one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= QuietFull;
    end else if (!(state_q inside {StIdle, StArmed})) begin
      quiet_q <= '0;
    end else if (slot_q == SlotWidth'(SlotsPerFrame - 1) && !quiet_q[QuietWidth-1]) begin
      quiet_q <= quiet_q + QuietWidth'(SlotsPerFrame);
    end
  end

  assign quiet = (quiet_q >= window_q);

  // Decode the list entry
  assign entry = list_rd_rsp_i.entry;
  assign announce = (state_q == StFetch) && list_rd_rsp_i.valid;

  // Register the stop and swap inputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holdoff_q    <= 1'b1;
      tx_fault_q   <= 1'b0;
      bank_valid_q <= 1'b0;
      swap_req_q   <= 1'b0;
    end else begin
      holdoff_q    <= holdoff_i;
      tx_fault_q   <= tx_fault_i;
      bank_valid_q <= bank_valid_i;
      swap_req_q   <= swap_req_i;
    end
  end

  // Stop at this boundary. The boundary decides on the inputs of the cycle before it, so that
  // the acknowledge and the cut leave the unit from registers.
  assign stopping = stop_pending_q || holdoff_q || tx_fault_q || !bank_valid_q;

  // Firing control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= StIdle;
      boundary_frame_q <= '0;
      stop_pending_q   <= 1'b0;
      index_q          <= '0;
      firing_count_q   <= '0;
      firing_q         <= '0;
    end else begin
      firing_q.valid <= 1'b0;

      // Stop at the next boundary after a STOP, a fault or a holdoff, even one cleared by then
      if ((stop_req_i || tx_fault_i || holdoff_i) && state_q != StIdle) begin
        stop_pending_q <= 1'b1;
      end

      unique case (state_q)
        // Take a write with RUN and STOP both set as a STOP
        StIdle: begin
          stop_pending_q <= 1'b0;
          if (run_req_i && !stop_req_i && bank_valid_i && !holdoff_i && !tx_fault_i) begin
            state_q <= StArmed;
          end
        end

        // Make the next frame start a boundary once the duty window has passed
        StArmed: begin
          if (stopping) begin
            state_q <= StIdle;
          end else if (frame_start && quiet) begin
            boundary_frame_q <= frame_q;
            index_q          <= '0;
            state_q          <= StSwap;
          end
        end

        StWait: begin
          if (at_boundary) begin
            state_q <= StSwap;
          end
        end

        // Apply a pending swap in the boundary cycle
        StSwap: begin
          if (stopping) begin
            state_q <= StIdle;
          end else begin
            if (swap_req_q) begin
              index_q <= '0;
            end
            state_q <= StRead;
          end
        end

        // Read the entry from the active list, which is settled by now
        StRead: begin
          state_q <= StFetch;
        end

        StFetch: begin
          if (announce) begin
            firing_count_q       <= firing_count_q + 1'b1;
            firing_q.valid       <= 1'b1;
            firing_q.firing      <= firing_count_q + 1'b1;
            firing_q.start_frame <= boundary_frame_q + FrameWidth'(SetupFrames);
            firing_q.line        <= entry.line;
            firing_q.beam_count  <= entry.beam_count;
            firing_q.tx_profile  <= entry.tx_profile;
            firing_q.rx_profile  <= entry.rx_profile;
            firing_q.bank        <= active_bank_i;
            firing_q.cpos        <= entry.cpos;
            boundary_frame_q     <= boundary_frame_q + FrameWidth'(entry.pri);
            if ({1'b0, index_q} + 1'b1 >= list_length_i) begin
              index_q <= '0;
            end else begin
              index_q <= index_q + 1'b1;
            end
            state_q <= StWait;
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  assign list_rd_req_o.valid = (state_q == StRead);
  assign list_rd_req_o.index = index_q;
  assign swap_ack_o = (state_q == StSwap) && swap_req_q && !stopping;
  assign boundary_o = (state_q == StSwap);
  assign firing_o = firing_q;
  assign seq_idle_o = (state_q == StIdle);
  assign running_o = (state_q != StIdle);
  assign firing_count_o = firing_count_q;

  // Cut an open group at a boundary that stops the run or swaps the banks
  assign group_cut = (state_q == StSwap) && group_open_q && (stopping || swap_req_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_open_q <= 1'b0;
    end else if (group_cut) begin
      group_open_q <= 1'b0;
    end else if (announce) begin
      group_open_q <= (entry.cpos == PosFirst) || (entry.cpos == PosMiddle);
    end
  end

  assign group_open_o = group_open_q;
  assign group_cut_o = group_cut;

  // Flag the current firing when the holdoff cuts it or a transmit fault
  // latches in it, and every firing announced while either is still set
  assign cut = {holdoff_i, tx_fault_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_q      <= '0;
      tx_flags_q <= '0;
    end else begin
      cut_q <= cut;
      if (firing_q.valid) begin
        tx_flags_q <= cut;
      end else if (state_q != StIdle) begin
        tx_flags_q <= tx_flags_q | (cut & ~cut_q);
      end
    end
  end

  assign tx_flags_o = tx_flags_q;

  // The other limits belong to the safety unit and the validator
  logic unused_limits;
  assign unused_limits = ^{safe_limits_i.burst_max, safe_limits_i.duty_max, safe_limits_i.hv_max,
      safe_limits_i.watchdog_timeout, safe_limits_i.duty_block_log2[7:5]};

  // Reserved entry bits are not read
  logic unused_reserved;
  assign unused_reserved = ^entry.reserved;

`ifndef SYNTHESIS
  // The list read answers within its latency
  property p_list_answer;
    @(posedge clk_i) disable iff (!rst_ni) list_rd_req_o.valid |-> ##ListReadLatency list_rd_rsp_i.valid;
  endproperty
  a_list_answer :
  assert property (p_list_answer);

  // A swap is acknowledged only at a boundary, for a request of the cycle before
  property p_swap_at_boundary;
    @(posedge clk_i) disable iff (!rst_ni) swap_ack_o |-> boundary_o && $past(
        swap_req_i
    );
  endproperty
  a_swap_at_boundary :
  assert property (p_swap_at_boundary);

  // The next firing starts after the setup window of this one
  property p_firing_in_future;
    @(posedge clk_i) disable iff (!rst_ni)
      firing_o.valid |-> (firing_o.start_frame - frame_q) <= FrameWidth'(SetupFrames);
  endproperty
  a_firing_in_future :
  assert property (p_firing_in_future);

  // The first boundary after RUN keeps a whole duty window after the last run
  property p_boundary_after_window;
    @(posedge clk_i) disable iff (!rst_ni) state_q == StSwap && $past(
        state_q
    ) == StArmed |-> $past(
        quiet && frame_start
    );
  endproperty
  a_boundary_after_window :
  assert property (p_boundary_after_window);

  // Announced positions follow the group order, and a cut closes the group
  property p_group_order;
    @(posedge clk_i) disable iff (!rst_ni)
      announce |-> (group_open_q ? (entry.cpos inside {PosMiddle, PosLast})
                                 : (entry.cpos inside {PosSingle, PosFirst}));
  endproperty
  a_group_order :
  assert property (p_group_order);

  // A cut needs an open group and comes with its boundary
  property p_cut_with_group;
    @(posedge clk_i) disable iff (!rst_ni) group_cut_o |-> group_open_o && boundary_o;
  endproperty
  a_cut_with_group :
  assert property (p_cut_with_group);

  // An idle sequencer holds no open group
  property p_idle_closed;
    @(posedge clk_i) disable iff (!rst_ni) seq_idle_o |-> !group_open_o;
  endproperty
  a_idle_closed :
  assert property (p_idle_closed);

  // Slots wrap at ten
  property p_slot_range;
    @(posedge clk_i) disable iff (!rst_ni) slot_q < SlotWidth'(SlotsPerFrame);
  endproperty
  a_slot_range :
  assert property (p_slot_range);
`endif

endmodule
