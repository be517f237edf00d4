// Firing list pass of the validator

module szb_valid_list #(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       start_i,
    input  logic [                         12:0]       length_i,
    input  logic [                          7:0]       tx_count_i,
    input  logic [                          7:0]       rx_count_i,
    output logic                                       list_req_o,
    output logic [                         11:0]       list_index_o,
    input  logic [                         63:0]       list_rdata_i,
    output logic                                       busy_o,
    output logic [                         31:0]       crc_o,
    output logic                                       format_bad_o,
    output logic [        Cfg.NumTxProfiles-1:0]       used_tx_o,
    output logic [        Cfg.NumRxProfiles-1:0]       used_rx_o,
    output logic [        Cfg.NumTxProfiles-1:0][19:0] tx_pri_o,
    output logic                                       group_bad_o,
    input  logic                                       row_re_i,
    input  logic [$clog2(Cfg.NumRxProfiles)-1:0]       row_index_i,
    output logic [                          2:0]       row_beams_o,
    output logic [                         19:0]       row_pri_o,
    output logic                                       row_grouped_o,
    output logic [        Cfg.NumTxProfiles-1:0]       row_pairs_o
);

  localparam int unsigned MaxEntries = 4096;
  localparam int unsigned RxWidth = $clog2(Cfg.NumRxProfiles);
  localparam int unsigned TxWidth = $clog2(Cfg.NumTxProfiles);

  typedef enum logic [2:0] {
    StIdle,
    StRequest,
    StFirst,
    StSecond,
    StLast
  } state_e;

  state_e        state_q;
  logic   [12:0] remaining_q;
  logic   [11:0] index_q;
  // The reserved bits are covered by the CRC only
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [63:0] entry_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          pending_q;
  logic   [19:0] current_tx_pri_q;
  logic          current_tx_used_q;
  logic   [ 7:0] tx_count_q;
  logic   [ 7:0] rx_count_q;

  // Entry fields
  logic [7:0] entry_tx, entry_rx;
  logic [19:0] entry_pri;
  logic [2:0] entry_beams, entry_beams_clipped;
  logic entry_tx_in, entry_rx_in;
  logic [RxWidth-1:0] entry_rx_index;
  logic [TxWidth-1:0] entry_tx_index;

  assign entry_tx = entry_q[7:0];
  assign entry_rx = entry_q[15:8];
  assign entry_pri = entry_q[51:32];
  assign entry_beams = entry_q[54:52];
  assign entry_beams_clipped = (32'(entry_beams) > Cfg.NumBeams) ? 3'(Cfg.NumBeams) : entry_beams;
  assign entry_tx_in = 32'(entry_tx) < Cfg.NumTxProfiles;
  assign entry_rx_in = 32'(entry_rx) < Cfg.NumRxProfiles;
  assign entry_rx_index = entry_rx[RxWidth-1:0];
  assign entry_tx_index = entry_tx[TxWidth-1:0];

  // Compound group order, size and shared fields
  /* verilator lint_off UNUSEDSIGNAL */
  szb_pkg::szb_list_entry_t entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic group_open_q;
  logic [szb_pkg::GroupSizeWidth-1:0] group_size_q;
  logic [7:0] group_rx_q;
  logic [15:0] group_line_q;
  logic [2:0] group_beams_q;
  logic continues;
  logic group_entry_bad;

  assign entry = szb_pkg::szb_list_entry_t'(entry_q);
  assign continues = entry.cpos inside {szb_pkg::PosMiddle, szb_pkg::PosLast};

  always_comb begin
    group_entry_bad = 1'b0;
    if (continues != group_open_q) begin
      group_entry_bad = 1'b1;
    end
    if (continues && (32'(group_size_q) >= szb_pkg::GroupMax || entry.rx_profile != group_rx_q ||
                      entry.line != group_line_q || entry.beam_count != group_beams_q)) begin
      group_entry_bad = 1'b1;
    end
    // Close the last group before the wrap
    if (remaining_q == 13'd1 && entry.cpos inside {szb_pkg::PosFirst, szb_pkg::PosMiddle}) begin
      group_entry_bad = 1'b1;
    end
  end

  // CRC of word 0 then word 1 of each entry
  logic        crc_valid;
  logic [31:0] crc_data;

  assign crc_valid = (state_q == StFirst) || (state_q == StSecond);
  assign crc_data  = (state_q == StFirst) ? list_rdata_i[31:0] : entry_q[63:32];

  szb_crc32 u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(start_i),
      .valid_i(crc_valid),
      .data_i (crc_data),
      .crc_o  (crc_o)
  );

  // The first entry is asked for on entering the request state, which waits for it, and each
  // later one in the first cycle of the entry before, so that it arrives in its own first cycle
  localparam int unsigned LeadWidth = $clog2(szb_valid_pkg::ReadLatency);
  logic [LeadWidth-1:0] lead_q;

  // Sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= StIdle;
      lead_q            <= '0;
      remaining_q       <= '0;
      index_q           <= '0;
      entry_q           <= '0;
      pending_q         <= 1'b0;
      current_tx_pri_q  <= '0;
      current_tx_used_q <= 1'b0;
      tx_count_q        <= '0;
      rx_count_q        <= '0;
      format_bad_o      <= 1'b0;
      group_bad_o       <= 1'b0;
      group_open_q      <= 1'b0;
      group_size_q      <= '0;
      group_rx_q        <= '0;
      group_line_q      <= '0;
      group_beams_q     <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            // Cover at most the list RAM
            remaining_q  <= (length_i > 13'(MaxEntries)) ? 13'(MaxEntries) : length_i;
            index_q      <= '0;
            pending_q    <= 1'b0;
            tx_count_q   <= tx_count_i;
            rx_count_q   <= rx_count_i;
            format_bad_o <= 1'b0;
            group_bad_o  <= 1'b0;
            group_open_q <= 1'b0;
            group_size_q <= '0;
            lead_q       <= LeadWidth'(szb_valid_pkg::ReadLatency - 1);
            state_q      <= (length_i == '0) ? StIdle : StRequest;
          end
        end
        StRequest: begin
          pending_q <= 1'b0;
          if (lead_q != '0) begin
            lead_q <= lead_q - 1'b1;
          end else begin
            state_q <= StFirst;
          end
        end
        StFirst: begin
          entry_q <= list_rdata_i;
          state_q <= StSecond;
        end
        StSecond: begin
          current_tx_pri_q  <= tx_pri_o[entry_tx_index];
          current_tx_used_q <= used_tx_o[entry_tx_index];
          pending_q         <= 1'b1;
          if (entry_tx >= tx_count_q || entry_rx >= rx_count_q || entry_beams == '0 ||
              32'(entry_beams) > Cfg.NumBeams) begin
            format_bad_o <= 1'b1;
          end
          if (group_entry_bad) begin
            group_bad_o <= 1'b1;
          end
          group_open_q <= entry.cpos inside {szb_pkg::PosFirst, szb_pkg::PosMiddle};
          if (entry.cpos == szb_pkg::PosFirst) begin
            group_size_q  <= szb_pkg::GroupSizeWidth'(1);
            group_rx_q    <= entry.rx_profile;
            group_line_q  <= entry.line;
            group_beams_q <= entry.beam_count;
          end else if (continues && !(&group_size_q)) begin
            group_size_q <= group_size_q + 1'b1;
          end
          index_q     <= index_q + 12'd1;
          remaining_q <= remaining_q - 13'd1;
          state_q     <= (remaining_q == 13'd1) ? StLast : StRequest;
        end
        StLast: begin
          pending_q <= 1'b0;
          state_q   <= StIdle;
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // Receive profile table: pairs, smallest PRI, largest beam count and grouping. The row of an
  // entry is read when the entry arrives and written back in the entry's last cycle. A row that
  // no entry of this pass named yet counts as empty, so the table needs no clearing.
  typedef struct packed {
    logic [Cfg.NumTxProfiles-1:0] pairs;
    logic [19:0]                  pri;
    logic [2:0]                   beams;
    logic                         grouped;
  } row_t;

  row_t row_read, row_current, row_next;
  logic row_re;
  logic row_we;
  logic [RxWidth-1:0] row_raddr;
  logic row_used;

  assign row_re    = state_q == StFirst || row_re_i;
  assign row_raddr = (state_q == StFirst) ? list_rdata_i[8+:RxWidth] : row_index_i;
  assign row_we    = pending_q && entry_rx_in;

  szb_ram_1r1w #(
      .Depth(Cfg.NumRxProfiles),
      .Width($bits(row_t)),
      .Macro(1'b1)
  ) u_rows (
      .clk_i  (clk_i),
      .we_i   (row_we),
      .waddr_i(entry_rx_index),
      .wdata_i(row_next),
      .re_i   (row_re),
      .raddr_i(row_raddr),
      .rdata_o(row_read)
  );

  assign row_used    = used_rx_o[entry_rx_index];
  assign row_current = row_used ? row_read : '0;

  always_comb begin
    row_next = row_current;
    if (entry_tx_in) begin
      row_next.pairs[entry_tx_index] = 1'b1;
    end
    if (entry.cpos != szb_pkg::PosSingle) begin
      row_next.grouped = 1'b1;
    end
    if (!row_used || entry_pri < row_current.pri) begin
      row_next.pri = entry_pri;
    end
    if (!row_used || entry_beams_clipped > row_current.beams) begin
      row_next.beams = entry_beams_clipped;
    end
  end

  assign row_beams_o   = row_read.beams;
  assign row_pri_o     = row_read.pri;
  assign row_grouped_o = row_read.grouped;
  assign row_pairs_o   = row_read.pairs;

  // Profile usage and the smallest PRI of each transmit profile
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_tx_o <= '0;
      used_rx_o <= '0;
      tx_pri_o  <= '0;
    end else if (start_i && state_q == StIdle) begin
      used_tx_o <= '0;
      used_rx_o <= '0;
    end else if (pending_q) begin
      if (entry_tx_in) begin
        used_tx_o[entry_tx_index] <= 1'b1;
        if (!current_tx_used_q || entry_pri < current_tx_pri_q) begin
          tx_pri_o[entry_tx_index] <= entry_pri;
        end
      end
      if (entry_rx_in) begin
        used_rx_o[entry_rx_index] <= 1'b1;
      end
    end
  end

  assign list_req_o = (state_q == StRequest && lead_q == LeadWidth'(szb_valid_pkg::ReadLatency - 1))
      || (state_q == StFirst && remaining_q != 13'd1);
  assign list_index_o = (state_q == StFirst) ? index_q + 12'd1 : index_q;
  assign busy_o = state_q != StIdle;

`ifndef SYNTHESIS
  // Lint counts the disable condition as a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == StIdle)
  else $error("szb_valid_list: start while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == StFirst |-> !$isunknown(
      list_rdata_i
  ))
  else $error("szb_valid_list: unknown entry");
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_re_i |-> state_q == StIdle)
  else $error("szb_valid_list: profile table read during the pass");
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_we |-> !row_re)
  else $error("szb_valid_list: profile table read and written together");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pending_q |-> state_q inside {StRequest, StLast})
  else $error("szb_valid_list: update outside the request cycle");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
