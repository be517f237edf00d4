// DMA engine

module szb_dma
  import szb_dma_pkg::*;
#(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull,
    parameter type axi_req_t = szb_pkg::szb_axi_req_t,
    parameter type axi_rsp_t = szb_pkg::szb_axi_rsp_t
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  szb_pkg::szb_beam_t      [Cfg.NumBeams-1:0] beam_i,
    input  logic                    [Cfg.NumBeams-1:0] cmp_drop_i,
    output axi_req_t                                   axi_req_o,
    input  axi_rsp_t                                   axi_rsp_i,
    input  szb_pkg::szb_reg_req_t                      reg_req_i,
    output szb_pkg::szb_reg_rsp_t                      reg_rsp_o,
    input  szb_pkg::szb_fetch_req_t                    fetch_req_i,
    output logic                                       fetch_ack_o,
    output logic                                       fetch_beat_valid_o,
    output logic                    [           127:0] fetch_beat_data_o,
    input  logic                                       fetch_beat_ready_i,
    output logic                                       fetch_done_o,
    output logic                                       fetch_error_o,
    output logic                                       idle_o,
    output logic                                       halted_o,
    output logic                                       line_done_o,
    output logic                                       line_drop_o,
    output logic                                       halt_o
);

  localparam int unsigned NumBeams = Cfg.NumBeams;
  localparam int unsigned BeamWidth = (NumBeams > 1) ? $clog2(NumBeams) : 1;
  localparam int unsigned QueueBeats = Cfg.OutBufBeats / NumBeams;
  localparam int unsigned PtrWidth = $clog2(QueueBeats) + 1;
  localparam int unsigned RamAddrWidth = $clog2(Cfg.OutBufBeats);
  localparam int unsigned PoolDepth = MinFreeBuffers + NumBeams * RecDepth;

  // Control
  logic enable;
  logic drain;
  logic port_open_q;
  logic [AddrWidth-1:0] ring_base;
  logic [11:0] ring_mask;
  logic [15:0] ring_prod;
  logic hold;
  logic restart;
  logic halted;
  logic halt;
  logic epoch;
  logic accept;
  logic cut;
  logic restart_ready;

  // Pool
  logic pool_valid;
  buffer_t pool_head;
  logic [PoolCountWidth-1:0] pool_count;
  logic pool_pop;
  logic pool_return;
  buffer_t pool_return_buffer;
  logic pool_push;
  buffer_t pool_push_buffer;
  logic [HeldWidth-1:0] held;

  // Output buffer
  logic ram_we;
  logic [RamAddrWidth-1:0] ram_waddr;
  logic [BeatWidth-1:0] ram_wdata;
  logic ram_re;
  logic [RamAddrWidth-1:0] ram_raddr;
  logic [BeatWidth-1:0] ram_rdata;
  logic [NumBeams-1:0][PtrWidth-1:0] read_ptr;

  // Line records and bursts
  logic [NumBeams-1:0] burst_valid;
  logic [NumBeams-1:0][AddrWidth-1:0] burst_addr;
  logic [NumBeams-1:0][3:0] burst_len;
  logic [NumBeams-1:0][RecWidth-1:0] burst_rec;
  logic [NumBeams-1:0] burst_take;
  logic resp_valid;
  logic [BeamWidth-1:0] resp_beam;
  logic [RecWidth-1:0] resp_rec;
  logic resp_error;
  logic publish;
  logic [BeamWidth-1:0] publish_beam;
  logic publish_epoch;
  logic publish_handback;
  logic [NumBeams-1:0] release_rec;
  logic [BeamWidth-1:0] desc_beam;
  logic desc_emit;
  logic [2*BeatWidth-1:0] desc;
  logic line_drop;
  logic [NumCauses-1:0] line_cause;
  logic [BeamWidth-1:0] line_drop_beam;
  logic lines_busy;
  logic lines_stale;
  logic lines_cut;

  // Write-back results
  logic [15:0] done_count;
  logic published;
  logic wb_error;
  logic wb_fail;
  logic wb_drop;
  logic [BeamWidth-1:0] event_beam;
  logic [BeamWidth-1:0] wb_drop_beam;
  logic writer_desc_idle;
  logic writer_quiet;
  logic writer_idle;

  // Compound groups dropped in this cycle
  logic [CmpDropWidth-1:0] cmp_drops;

  // Registered events
  logic line_done_q;
  logic line_drop_q;
  logic halt_q;

  // Reads
  logic [15:0] fetch_count;
  logic desc_error;
  logic done_fetched;
  logic fetch_desc_idle;
  logic fetch_idle;

  // AXI channels
  szb_pkg::szb_axi_ax_t aw;
  szb_pkg::szb_axi_ax_t ar;
  szb_pkg::szb_axi_w_t w;
  logic aw_valid;
  logic w_valid;
  logic b_ready;
  logic ar_valid;
  logic r_ready;

  szb_dma_regs u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reg_req_i      (reg_req_i),
      .reg_rsp_o      (reg_rsp_o),
      .enable_o       (enable),
      .drain_o        (drain),
      .ring_base_o    (ring_base),
      .ring_mask_o    (ring_mask),
      .ring_prod_o    (ring_prod),
      .hold_o         (hold),
      .restart_o      (restart),
      .halted_o       (halted),
      .halt_o         (halt),
      .epoch_o        (epoch),
      .idle_i         (idle_o),
      .restart_ready_i(restart_ready),
      .fetch_count_i  (fetch_count),
      .done_count_i   (done_count),
      .desc_error_i   (desc_error),
      .wb_error_i     (wb_error),
      .wb_fail_i      (wb_fail),
      .done_fetched_i (done_fetched),
      .line_drop_i    (line_drop),
      .line_cause_i   (line_cause),
      .wb_drop_i      (wb_drop),
      .cmp_drops_i    (cmp_drops),
      .published_i    (published)
  );

  // Add the compound drops of every beam
  always_comb begin
    cmp_drops = '0;
    for (int beam = 0; beam < NumBeams; beam++) begin
      cmp_drops = cmp_drops + CmpDropWidth'(cmp_drop_i[beam]);
    end
  end

  // Take new lines and descriptors only while running
  assign accept = enable && !drain && !halted && !hold;

  // Cut held lines while a restart waits or the writer is halted, because their buffers
  // can be given again in the rebuilt ring
  assign cut = hold || halted;

  // Restart once no old line can write and no descriptor access is in flight
  assign restart_ready = fetch_desc_idle && writer_desc_idle && writer_quiet && lines_cut &&
      !lines_stale;

  szb_dma_pool #(
      .Depth(PoolDepth)
  ) u_pool (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (restart),
      .fetch_push_i   (pool_push),
      .fetch_buffer_i (pool_push_buffer),
      .return_push_i  (pool_return),
      .return_buffer_i(pool_return_buffer),
      .pop_i          (pool_pop),
      .valid_o        (pool_valid),
      .head_o         (pool_head),
      .count_o        (pool_count)
  );

  szb_dma_linebuf #(
      .Cfg(Cfg)
  ) u_linebuf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beam_i         (beam_i),
      .accept_i       (accept),
      .cut_i          (cut),
      .publish_ok_i   (!halted),
      .epoch_i        (epoch),
      .pool_valid_i   (pool_valid),
      .pool_head_i    (pool_head),
      .pool_pop_o     (pool_pop),
      .pool_return_o  (pool_return),
      .pool_buffer_o  (pool_return_buffer),
      .held_o         (held),
      .ram_we_o       (ram_we),
      .ram_waddr_o    (ram_waddr),
      .ram_wdata_o    (ram_wdata),
      .read_ptr_i     (read_ptr),
      .burst_valid_o  (burst_valid),
      .burst_addr_o   (burst_addr),
      .burst_len_o    (burst_len),
      .burst_rec_o    (burst_rec),
      .burst_take_i   (burst_take),
      .resp_valid_i   (resp_valid),
      .resp_beam_i    (resp_beam),
      .resp_rec_i     (resp_rec),
      .resp_error_i   (resp_error),
      .publish_o      (publish),
      .publish_beam_o (publish_beam),
      .publish_epoch_o(publish_epoch),
      .handback_o     (publish_handback),
      .release_i      (release_rec),
      .desc_beam_i    (desc_beam),
      .desc_emit_i    (desc_emit),
      .desc_o         (desc),
      .drop_o         (line_drop),
      .drop_cause_o   (line_cause),
      .drop_beam_o    (line_drop_beam),
      .busy_o         (lines_busy),
      .stale_o        (lines_stale),
      .cut_o          (lines_cut)
  );

  // Output buffer, one queue per beam
  szb_ram_1r1w #(
      .Depth(Cfg.OutBufBeats),
      .Width(BeatWidth)
  ) u_outbuf (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  szb_dma_writer #(
      .Cfg(Cfg)
  ) u_writer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .burst_valid_i  (burst_valid),
      .burst_addr_i   (burst_addr),
      .burst_len_i    (burst_len),
      .burst_rec_i    (burst_rec),
      .burst_take_o   (burst_take),
      .publish_i      (publish),
      .publish_beam_i (publish_beam),
      .publish_epoch_i(publish_epoch),
      .handback_i     (publish_handback),
      .release_o      (release_rec),
      .desc_beam_o    (desc_beam),
      .desc_emit_o    (desc_emit),
      .desc_i         (desc),
      .ram_re_o       (ram_re),
      .ram_raddr_o    (ram_raddr),
      .ram_rdata_i    (ram_rdata),
      .read_ptr_o     (read_ptr),
      .resp_valid_o   (resp_valid),
      .resp_beam_o    (resp_beam),
      .resp_rec_o     (resp_rec),
      .resp_error_o   (resp_error),
      .ring_base_i    (ring_base),
      .ring_mask_i    (ring_mask),
      .epoch_i        (epoch),
      .halted_i       (halted),
      .hold_i         (hold),
      .restart_i      (restart),
      .done_count_o   (done_count),
      .published_o    (published),
      .wb_error_o     (wb_error),
      .wb_fail_o      (wb_fail),
      .wb_drop_o      (wb_drop),
      .event_beam_o   (event_beam),
      .drop_beam_o    (wb_drop_beam),
      .desc_idle_o    (writer_desc_idle),
      .write_quiet_o  (writer_quiet),
      .idle_o         (writer_idle),
      .aw_valid_o     (aw_valid),
      .aw_o           (aw),
      .aw_ready_i     (axi_rsp_i.aw_ready),
      .w_valid_o      (w_valid),
      .w_o            (w),
      .w_ready_i      (axi_rsp_i.w_ready),
      .b_valid_i      (axi_rsp_i.b_valid && port_open_q),
      .b_i            (axi_rsp_i.b),
      .b_ready_o      (b_ready)
  );

  szb_dma_fetch #(
      .PoolDepth(PoolDepth)
  ) u_fetch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .fetch_req_i       (fetch_req_i),
      .fetch_ack_o       (fetch_ack_o),
      .fetch_beat_valid_o(fetch_beat_valid_o),
      .fetch_beat_data_o (fetch_beat_data_o),
      .fetch_beat_ready_i(fetch_beat_ready_i),
      .fetch_done_o      (fetch_done_o),
      .fetch_error_o     (fetch_error_o),
      .prefetch_ok_i     (accept),
      .ring_base_i       (ring_base),
      .ring_mask_i       (ring_mask),
      .ring_prod_i       (ring_prod),
      .restart_i         (restart),
      .halted_i          (halted),
      .pool_count_i      (pool_count),
      .held_i            (held),
      .pool_push_o       (pool_push),
      .pool_buffer_o     (pool_push_buffer),
      .fetch_count_o     (fetch_count),
      .desc_error_o      (desc_error),
      .done_fetched_o    (done_fetched),
      .desc_idle_o       (fetch_desc_idle),
      .idle_o            (fetch_idle),
      .ar_valid_o        (ar_valid),
      .ar_o              (ar),
      .ar_ready_i        (axi_rsp_i.ar_ready),
      .r_valid_i         (axi_rsp_i.r_valid && port_open_q),
      .r_i               (axi_rsp_i.r),
      .r_ready_o         (r_ready)
  );

  // Open the response channels one cycle after reset, so that no B or R
  // beat is taken while the logic behind them is in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_open_q <= 1'b0;
    end else begin
      port_open_q <= 1'b1;
    end
  end

  // Drive the manager port
  always_comb begin
    axi_req_o = '0;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.aw = aw;
    axi_req_o.w_valid = w_valid;
    axi_req_o.w = w;
    axi_req_o.b_ready = b_ready && port_open_q;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.ar = ar;
    axi_req_o.r_ready = r_ready && port_open_q;
  end

  // Status and events
  assign idle_o   = !lines_busy && writer_idle && fetch_idle;
  assign halted_o = halted;

  // Register the events, which the compound drop inputs and the write responses would
  // otherwise reach through gates only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_done_q <= 1'b0;
      line_drop_q <= 1'b0;
      halt_q      <= 1'b0;
    end else begin
      line_done_q <= published;
      line_drop_q <= line_drop || wb_drop || wb_error || (cmp_drops != '0);
      halt_q      <= halt;
    end
  end

  assign line_done_o = line_done_q;
  assign line_drop_o = line_drop_q;
  assign halt_o = halt_q;

`ifndef SYNTHESIS
  // Count lines seen at the port and lines published or dropped, per beam. The two
  // counts meet whenever the unit is idle, so no line is lost or resolved twice.
  logic [NumBeams-1:0][31:0] started_q;
  logic [NumBeams-1:0][31:0] resolved_q;
  logic [NumBeams-1:0][ 1:0] resolved_step;

  always_comb begin
    for (int beam = 0; beam < NumBeams; beam++) begin
      resolved_step[beam] = 2'(line_drop && (line_drop_beam == BeamWidth'(beam))) +
          2'(wb_drop && (wb_drop_beam == BeamWidth'(beam))) +
          2'((published || wb_error) && (event_beam == BeamWidth'(beam)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q  <= '0;
      resolved_q <= '0;
    end else begin
      for (int beam = 0; beam < NumBeams; beam++) begin
        if (beam_i[beam].valid && beam_i[beam].first) begin
          started_q[beam] <= started_q[beam] + 1'b1;
        end
        resolved_q[beam] <= resolved_q[beam] + 32'(resolved_step[beam]);
      end
    end
  end

  for (genvar beam = 0; beam < NumBeams; beam++) begin : g_lines
    a_never_twice :
    assert property (@(posedge clk_i) disable iff (!rst_ni) resolved_q[beam] <= started_q[beam]);
    a_all_resolved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        idle_o |-> resolved_q[beam] == started_q[beam]);
  end

  // Manager port rules
  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid &&
      $stable(
      axi_req_o.aw
  ));
  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ));
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid &&
      $stable(
      axi_req_o.ar
  ));
  // A compound drop raises LINE_DROP in the next cycle
  a_compound_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmp_drop_i != '0 |=> line_drop_o);
  // A halt event comes once, with the writer halted after it
  a_halt_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halt_o |-> halted_o && !$past(halted_o));
  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle_o |-> !axi_req_o.aw_valid && !axi_req_o.w_valid && !axi_req_o.ar_valid);
`endif

endmodule
