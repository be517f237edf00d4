// DMA read channels

module szb_dma_fetch
  import szb_dma_pkg::*;
#(
    parameter int unsigned PoolDepth = MaxPoolDepth
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // The target of a table fetch matters only to the configuration unit.
    input  szb_pkg::szb_fetch_req_t                      fetch_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                         fetch_ack_o,
    output logic                                         fetch_beat_valid_o,
    output logic                    [     BeatWidth-1:0] fetch_beat_data_o,
    input  logic                                         fetch_beat_ready_i,
    output logic                                         fetch_done_o,
    output logic                                         fetch_error_o,
    input  logic                                         prefetch_ok_i,
    input  logic                    [     AddrWidth-1:0] ring_base_i,
    input  logic                    [              11:0] ring_mask_i,
    input  logic                    [              15:0] ring_prod_i,
    input  logic                                         restart_i,
    input  logic                                         halted_i,
    input  logic                    [PoolCountWidth-1:0] pool_count_i,
    input  logic                    [     HeldWidth-1:0] held_i,
    output logic                                         pool_push_o,
    output buffer_t                                      pool_buffer_o,
    output logic                    [              15:0] fetch_count_o,
    output logic                                         desc_error_o,
    output logic                                         done_fetched_o,
    output logic                                         desc_idle_o,
    output logic                                         idle_o,
    output logic                                         ar_valid_o,
    output szb_pkg::szb_axi_ax_t                         ar_o,
    input  logic                                         ar_ready_i,
    input  logic                                         r_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Every read uses ID 0, so the returned ID is not checked.
    input  szb_pkg::szb_axi_r_t                          r_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                         r_ready_o
);

  localparam int unsigned RoomWidth = PoolCountWidth + 2;

  // Table beat buffer
  localparam int unsigned TableDepth = 32;
  localparam int unsigned TableBurstBeats = 8;
  localparam int unsigned TableAddrWidth = $clog2(TableDepth);
  localparam int unsigned TablePtrWidth = TableAddrWidth + 1;
  localparam int unsigned TableRoomWidth = TableAddrWidth + 2;
  localparam int unsigned HandoverDepth = 2;
  localparam int unsigned HandoverCountWidth = $clog2(HandoverDepth + 1);

  // Table request
  logic request_q;

  // Address channel
  logic ar_valid_q;
  szb_pkg::szb_axi_ax_t ar_q;
  logic ar_table_q;
  logic ar_fire;
  logic load_ok;

  // Descriptor prefetch
  logic [15:0] issue_count_q;
  logic [15:0] fetch_count_q;
  logic [OutCountWidth-1:0] inflight_q;
  logic [AddrWidth-1:0] desc_addr_q;
  logic desc_fresh_q;
  logic desc_room;
  logic desc_issue;
  logic desc_second_q;
  logic desc_error_q;
  buffer_t desc_buffer_q;
  logic desc_done;
  logic desc_fail;
  logic desc_given;

  // Table fetch
  logic table_active_q;
  logic [AddrWidth-1:0] table_addr_q;
  logic [15:0] table_left_q;
  logic [15:0] table_total_q;
  logic [15:0] table_handed_q;
  logic table_error_q;
  logic table_fresh_q;
  logic table_room;
  logic table_issue;
  logic desc_turn_q;
  logic [4:0] table_max;
  logic [4:0] table_beats;
  logic table_finish;

  // Read tracking
  logic track_empty;
  logic track_full;
  logic [OutCountWidth-1:0] track_count;
  logic track_table;
  logic r_fire;

  // Table beat buffer and handover
  logic [TableRoomWidth-1:0] table_reserved_q;
  logic [TablePtrWidth-1:0] table_write_q;
  logic [TablePtrWidth-1:0] table_read_q;
  logic table_write;
  logic table_read;
  logic table_empty;
  logic [BeatWidth-1:0] table_rdata;
  logic read_pending_q;
  logic [HandoverCountWidth-1:0] handover_count;
  logic handover_empty;
  logic handover_pop;

  assign load_ok = !ar_valid_q && (track_count < OutCountWidth'(MaxOutstanding));

  // Size the next table burst
  always_comb begin
    table_max = beats_to_boundary(table_addr_q[11:4]);
    if (table_max > 5'(TableBurstBeats)) begin
      table_max = 5'(TableBurstBeats);
    end
    if (table_left_q < 16'(table_max)) begin
      table_beats = 5'(table_left_q);
    end else begin
      table_beats = table_max;
    end
  end

  // Issue a table read only with room for every beat in the buffer. A descriptor read
  // that waits gets the next turn after each table read.
  assign table_room = (table_reserved_q + TableRoomWidth'(table_beats)) <=
      TableRoomWidth'(TableDepth);
  assign table_issue = table_active_q && (table_left_q != '0) && table_room && load_ok &&
      !desc_turn_q && table_fresh_q;

  // Pass the turn between table and descriptor reads. An address slot that the
  // descriptor prefetch does not use hands the turn back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_turn_q <= 1'b0;
    end else if (table_issue) begin
      desc_turn_q <= 1'b1;
    end else if (load_ok) begin
      desc_turn_q <= 1'b0;
    end
  end

  // Prefetch while the pool has room for every buffer that can come back
  assign desc_room = (RoomWidth'(pool_count_i) + RoomWidth'(inflight_q) + RoomWidth'(held_i)) <
      RoomWidth'(PoolDepth);
  assign desc_issue = prefetch_ok_i && (ring_prod_i != issue_count_q) && desc_room && load_ok &&
      !table_issue && desc_fresh_q;

  assign ar_fire = ar_valid_q && ar_ready_i;
  assign ar_valid_o = ar_valid_q;
  assign ar_o = ar_q;

  // Hold the address until it is accepted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q <= '0;
      ar_table_q <= 1'b0;
    end else begin
      if (ar_fire) begin
        ar_valid_q <= 1'b0;
      end
      if (table_issue || desc_issue) begin
        ar_valid_q <= 1'b1;
        ar_q.id <= '0;
        ar_q.size <= AxiSize16;
        ar_q.burst <= szb_pkg::AxiBurstIncr;
        ar_q.cache <= AxiCacheNormal;
        ar_q.prot <= '0;
        ar_table_q <= table_issue;
        if (table_issue) begin
          ar_q.addr <= table_addr_q;
          ar_q.len  <= 8'(table_beats - 5'd1);
        end else begin
          ar_q.addr <= desc_addr_q;
          ar_q.len  <= 8'd1;
        end
      end
    end
  end

  // Accept and walk a table fetch. The acknowledge answers the request valid of the cycle
  // before, so that it leaves the unit from registers. The requester holds its request until
  // acknowledged, and the table turns active at the acknowledge, so the late valid never
  // acknowledges a request twice.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= 1'b0;
    end else begin
      request_q <= fetch_req_i.valid;
    end
  end

  assign fetch_ack_o = request_q && !table_active_q;
  assign table_finish = table_active_q && (table_left_q == '0) && (table_handed_q == table_total_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_active_q <= 1'b0;
      table_addr_q   <= '0;
      table_left_q   <= '0;
      table_total_q  <= '0;
      table_handed_q <= '0;
      table_error_q  <= 1'b0;
      table_fresh_q  <= 1'b0;
    end else begin
      table_fresh_q <= !table_issue;
      if (fetch_ack_o) begin
        table_active_q <= 1'b1;
        table_addr_q   <= {fetch_req_i.addr[AddrWidth-1:4], 4'b0000};
        table_left_q   <= fetch_req_i.beats;
        table_total_q  <= fetch_req_i.beats;
        table_handed_q <= '0;
        table_error_q  <= 1'b0;
      end else begin
        if (table_issue) begin
          table_addr_q <= table_addr_q + AddrWidth'({table_beats, 4'b0000});
          table_left_q <= table_left_q - 16'(table_beats);
        end
        if (handover_pop) begin
          table_handed_q <= table_handed_q + 1'b1;
        end
        if (r_fire && track_table && (r_i.resp != szb_pkg::AxiRespOkay)) begin
          table_error_q <= 1'b1;
        end
        if (table_finish) begin
          table_active_q <= 1'b0;
        end
      end
    end
  end

  assign fetch_done_o  = table_finish;
  assign fetch_error_o = table_finish && table_error_q;

  // Walk the descriptor ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_count_q <= '0;
      fetch_count_q <= '0;
      inflight_q <= '0;
      desc_addr_q <= '0;
      desc_fresh_q <= 1'b0;
      desc_second_q <= 1'b0;
      desc_error_q <= 1'b0;
    end else begin
      desc_addr_q  <= ring_base_i + AddrWidth'({issue_count_q[11:0] & ring_mask_i, 5'b00000});
      desc_fresh_q <= !desc_issue && !restart_i;
      if (restart_i) begin
        issue_count_q <= '0;
        fetch_count_q <= '0;
      end else begin
        if (desc_issue) begin
          issue_count_q <= issue_count_q + 1'b1;
        end
        if (pool_push_o) begin
          fetch_count_q <= fetch_count_q + 1'b1;
        end
      end
      if (desc_issue && !desc_done) begin
        inflight_q <= inflight_q + 1'b1;
      end else if (!desc_issue && desc_done) begin
        inflight_q <= inflight_q - 1'b1;
      end
      if (r_fire && !track_table) begin
        desc_second_q <= !r_i.last;
        desc_error_q  <= r_i.last ? 1'b0 : (r_i.resp != szb_pkg::AxiRespOkay);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_fire && !track_table && !desc_second_q) begin
      desc_buffer_q.addr <= {r_i.data[39:32], r_i.data[31:4], 4'b0000};
      desc_buffer_q.capacity <= r_i.data[95:64];
    end
  end

  assign desc_done = r_fire && !track_table && r_i.last;
  assign desc_fail = desc_done && (desc_error_q || (r_i.resp != szb_pkg::AxiRespOkay));
  assign desc_error_o = desc_fail;

  // Take a descriptor only with DONE clear, because one with DONE set was never given again
  assign desc_given = !r_i.data[BeatWidth-1];
  assign done_fetched_o = desc_done && !desc_fail && !desc_given;
  assign pool_push_o = desc_done && !desc_fail && desc_given && !halted_i;
  assign pool_buffer_o = desc_buffer_q;
  assign fetch_count_o = fetch_count_q;
  assign desc_idle_o = (inflight_q == '0);

  // Track every read until its last beat
  szb_fifo #(
      .Depth(MaxOutstanding),
      .Width(1)
  ) u_track (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (ar_fire),
      .wdata_i(ar_table_q),
      .full_o (track_full),
      .pop_i  (r_fire && r_i.last),
      .rdata_o(track_table),
      .empty_o(track_empty),
      .count_o(track_count)
  );

  // Take every beat, because each read was issued with room for all of it
  assign r_ready_o = 1'b1;
  assign r_fire = r_valid_i && !track_empty;

  // Keep table beats in the buffer
  assign table_write = r_fire && track_table;
  assign table_empty = (table_write_q == table_read_q);
  assign table_read = !table_empty && ((HandoverCountWidth + 1)'(handover_count) +
      (HandoverCountWidth + 1)'(read_pending_q) < (HandoverCountWidth + 1)'(HandoverDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_reserved_q <= '0;
      table_write_q <= '0;
      table_read_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      table_reserved_q <= table_reserved_q + (table_issue ? TableRoomWidth'(table_beats) : '0) -
          TableRoomWidth'(table_read);
      if (table_write) begin
        table_write_q <= table_write_q + 1'b1;
      end
      if (table_read) begin
        table_read_q <= table_read_q + 1'b1;
      end
      read_pending_q <= table_read;
    end
  end

  // The reservation never lets the buffer overfill, so a write never meets the read of
  // the same slot and the macro needs no collision rule
  szb_ram_1r1w #(
      .Depth(TableDepth),
      .Width(BeatWidth),
      .Macro(1'b1)
  ) u_table_ram (
      .clk_i  (clk_i),
      .we_i   (table_write),
      .waddr_i(table_write_q[TableAddrWidth-1:0]),
      .wdata_i(r_i.data),
      .re_i   (table_read),
      .raddr_i(table_read_q[TableAddrWidth-1:0]),
      .rdata_o(table_rdata)
  );

  // Hand table beats to the configuration unit
  assign handover_pop = fetch_beat_valid_o && fetch_beat_ready_i;

  szb_fifo #(
      .Depth(HandoverDepth),
      .Width(BeatWidth)
  ) u_handover (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (read_pending_q),
      .wdata_i(table_rdata),
      /* verilator lint_off PINCONNECTEMPTY */
      // The read of the buffer waits for room, so full is not needed.
      .full_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .pop_i  (handover_pop),
      .rdata_o(fetch_beat_data_o),
      .empty_o(handover_empty),
      .count_o(handover_count)
  );

  assign fetch_beat_valid_o = !handover_empty;
  assign idle_o = !ar_valid_q && track_empty && handover_empty && !table_active_q;

`ifndef SYNTHESIS
  // Read address holds until accepted
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));
  // Bursts stay inside the limits
  a_ar_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o |-> (ar_o.len <= 8'd15) && (ar_o.addr[3:0] == 4'h0) && (ar_o.id == '0));
  a_ar_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o |-> (13'(ar_o.addr[11:4]) + 13'(ar_o.len)) < 13'd256);
  // At most eight reads outstanding
  a_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(track_count) + 32'(ar_valid_q) <= MaxOutstanding);
  a_r_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> !track_empty);
  a_track_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_fire |-> !track_full);
  // Table handover holds its beat until taken
  a_beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_beat_valid_o && !fetch_beat_ready_i |=> fetch_beat_valid_o &&
      $stable(
      fetch_beat_data_o
  ));
  // An acknowledge finds the request still held
  a_ack_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_ack_o |-> fetch_req_i.valid);
  a_ack_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_ack_o |=> !fetch_ack_o);
  a_table_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_handed_q <= table_total_q);

  // R is never stalled
  a_r_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_ready_o);

  // Count table beats from the address and read channels, apart from the reservation
  logic [TableRoomWidth-1:0] table_owed_q;
  logic [ TablePtrWidth-1:0] table_stored;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_owed_q <= '0;
    end else begin
      table_owed_q <= table_owed_q +
          ((ar_fire && ar_table_q) ? TableRoomWidth'(ar_o.len) + 1'b1 : '0) -
          TableRoomWidth'(table_write);
    end
  end

  assign table_stored = table_write_q - table_read_q;

  // A table read is accepted only with room for all its beats
  a_table_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_fire && ar_table_q |->
      32'(table_owed_q) + 32'(table_stored) + 32'(ar_o.len) + 1 <= TableDepth);
  a_table_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(table_owed_q) + 32'(table_stored) <= TableDepth);
  a_table_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(table_owed_q) + 32'(table_stored) +
      ((ar_valid_q && ar_table_q) ? 32'(ar_o.len) + 1 : 0) == 32'(table_reserved_q));
`endif

endmodule
