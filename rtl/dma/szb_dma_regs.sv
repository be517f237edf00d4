// DMA registers

module szb_dma_regs
  import szb_dma_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  szb_pkg::szb_reg_req_t                    reg_req_i,
    output szb_pkg::szb_reg_rsp_t                    reg_rsp_o,
    output logic                                     enable_o,
    output logic                                     drain_o,
    output logic                  [   AddrWidth-1:0] ring_base_o,
    output logic                  [            11:0] ring_mask_o,
    output logic                  [            15:0] ring_prod_o,
    output logic                                     hold_o,
    output logic                                     restart_o,
    output logic                                     halted_o,
    output logic                                     halt_o,
    output logic                                     epoch_o,
    input  logic                                     idle_i,
    input  logic                                     restart_ready_i,
    input  logic                  [            15:0] fetch_count_i,
    input  logic                  [            15:0] done_count_i,
    input  logic                                     desc_error_i,
    input  logic                                     wb_error_i,
    input  logic                                     wb_fail_i,
    input  logic                                     done_fetched_i,
    input  logic                                     line_drop_i,
    input  logic                  [   NumCauses-1:0] line_cause_i,
    input  logic                                     wb_drop_i,
    input  logic                  [CmpDropWidth-1:0] cmp_drops_i,
    input  logic                                     published_i
);

  localparam logic [3:0] Region = 4'h1;
  localparam logic [7:0] AddrCtrl = 8'h00;
  localparam logic [7:0] AddrStatus = 8'h04;
  localparam logic [7:0] AddrBaseLo = 8'h08;
  localparam logic [7:0] AddrBaseHi = 8'h0C;
  localparam logic [7:0] AddrSizeLog2 = 8'h10;
  localparam logic [7:0] AddrProd = 8'h14;
  localparam logic [7:0] AddrFetch = 8'h18;
  localparam logic [7:0] AddrDone = 8'h1C;
  localparam logic [7:0] AddrDropBase = 8'h20;
  localparam logic [7:0] AddrPublished = 8'h34;
  localparam logic [7:0] AddrDropCompound = 8'h38;
  localparam int unsigned MaxSizeLog2 = 12;

  // Control and ring registers
  logic enable_q;
  logic drain_q;
  logic [AddrWidth-1:5] base_q;
  logic [3:0] size_log2_q;
  logic [11:0] mask_q;
  logic [15:0] prod_q;
  logic restart_pending_q;
  logic halted_q;
  logic fetch_error_q;
  logic wb_error_q;
  logic done_fetched_q;
  logic epoch_q;
  logic [31:0] drop_count_q[NumCauses];
  logic [31:0] published_q;
  logic [31:0] drop_compound_q;

  // Register access
  logic access;
  logic write;
  logic [7:0] offset;
  logic in_region;
  logic refuse;
  logic ring_locked;
  logic [31:0] rdata;
  logic ready_q;
  logic error_q;
  logic [31:0] rdata_q;
  logic [NumCauses-1:0] clear_drop;
  logic clear_published;
  logic clear_compound;
  logic [NumCauses-1:0][1:0] drop_step;

  assign access = reg_req_i.valid && !ready_q;
  assign write = reg_req_i.write;
  assign offset = reg_req_i.addr[7:0];
  assign in_region = (reg_req_i.addr[11:8] == Region) && (offset[1:0] == 2'b00);

  // Keep the ring in place while anything queued or in flight can still address it
  assign ring_locked = enable_q || !idle_i;

  // Decode a read and check a write
  always_comb begin
    rdata = '0;
    refuse = !in_region;
    clear_drop = '0;
    clear_published = 1'b0;
    clear_compound = 1'b0;
    unique case (offset)
      AddrCtrl: rdata = {30'b0, drain_q, enable_q};
      AddrStatus: begin
        rdata = {
          26'b0, done_fetched_q, restart_pending_q, wb_error_q, fetch_error_q, halted_q, idle_i
        };
        refuse = refuse || write;
      end
      AddrBaseLo: begin
        rdata  = {base_q[31:5], 5'b00000};
        refuse = refuse || (write && ring_locked);
      end
      AddrBaseHi: begin
        rdata  = {24'b0, base_q[AddrWidth-1:32]};
        refuse = refuse || (write && ring_locked);
      end
      AddrSizeLog2: begin
        rdata = {28'b0, size_log2_q};
        refuse = refuse || (write && (ring_locked || (reg_req_i.wdata[3:0] == 4'd0) ||
            (reg_req_i.wdata[3:0] > 4'(MaxSizeLog2))));
      end
      AddrProd: rdata = {16'b0, prod_q};
      AddrFetch: begin
        rdata  = {16'b0, fetch_count_i};
        refuse = refuse || write;
      end
      AddrDone: begin
        rdata  = {16'b0, done_count_i};
        refuse = refuse || write;
      end
      AddrPublished: begin
        rdata = published_q;
        clear_published = write;
      end
      AddrDropCompound: begin
        rdata = drop_compound_q;
        clear_compound = write;
      end
      default: begin
        refuse = 1'b1;
        for (int cause = 0; cause < NumCauses; cause++) begin
          if (offset == AddrDropBase + 8'(4 * cause)) begin
            rdata = drop_count_q[cause];
            refuse = !in_region;
            clear_drop[cause] = write;
          end
        end
      end
    endcase
    if (refuse) begin
      rdata = '0;
      clear_drop = '0;
      clear_published = 1'b0;
      clear_compound = 1'b0;
    end
  end

  // Answer one cycle after the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      ready_q <= access;
      if (access) begin
        error_q <= refuse;
        rdata_q <= write ? '0 : rdata;
      end
    end
  end

  assign reg_rsp_o.ready = ready_q;
  assign reg_rsp_o.error = error_q;
  assign reg_rsp_o.rdata = rdata_q;

  // Apply writes and track the writer state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      drain_q <= 1'b0;
      base_q <= '0;
      size_log2_q <= 4'd1;
      mask_q <= 12'h001;
      prod_q <= '0;
      restart_pending_q <= 1'b0;
      halted_q <= 1'b0;
      fetch_error_q <= 1'b0;
      wb_error_q <= 1'b0;
      done_fetched_q <= 1'b0;
      epoch_q <= 1'b0;
    end else begin
      if (access && write && !refuse) begin
        unique case (offset)
          AddrCtrl: begin
            enable_q <= reg_req_i.wdata[0];
            drain_q  <= reg_req_i.wdata[1];
            if (reg_req_i.wdata[2]) begin
              restart_pending_q <= 1'b1;
              prod_q <= '0;
            end
          end
          AddrBaseLo: base_q[31:5] <= reg_req_i.wdata[31:5];
          AddrBaseHi: base_q[AddrWidth-1:32] <= reg_req_i.wdata[AddrWidth-33:0];
          AddrSizeLog2: begin
            size_log2_q <= reg_req_i.wdata[3:0];
            mask_q <= 12'((13'd1 << reg_req_i.wdata[3:0]) - 13'd1);
          end
          AddrProd: prod_q <= reg_req_i.wdata[15:0];
          default: ;
        endcase
      end
      if (restart_o) begin
        restart_pending_q <= 1'b0;
        halted_q <= 1'b0;
        fetch_error_q <= 1'b0;
        wb_error_q <= 1'b0;
        done_fetched_q <= 1'b0;
        epoch_q <= !epoch_q;
      end else begin
        if (desc_error_i) begin
          halted_q <= 1'b1;
          fetch_error_q <= 1'b1;
        end
        if (wb_fail_i) begin
          halted_q   <= 1'b1;
          wb_error_q <= 1'b1;
        end
        if (done_fetched_i) begin
          halted_q <= 1'b1;
          done_fetched_q <= 1'b1;
        end
      end
    end
  end

  assign restart_o = restart_pending_q && restart_ready_i;
  assign halt_o = (desc_error_i || wb_fail_i || done_fetched_i) && !halted_q && !restart_o;
  assign hold_o = restart_pending_q;
  assign halted_o = halted_q;
  assign epoch_o = epoch_q;
  assign enable_o = enable_q;
  assign drain_o = drain_q;
  assign ring_base_o = {base_q, 5'b00000};
  assign ring_mask_o = mask_q;
  assign ring_prod_o = prod_q;

  // Count drops and publications, saturating
  always_comb begin
    for (int cause = 0; cause < NumCauses; cause++) begin
      drop_step[cause] = 2'(line_drop_i && line_cause_i[cause]);
      if (cause == CauseHalted) begin
        drop_step[cause] = drop_step[cause] + 2'(wb_drop_i) + 2'(wb_error_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int cause = 0; cause < NumCauses; cause++) begin
        drop_count_q[cause] <= '0;
      end
      published_q <= '0;
      drop_compound_q <= '0;
    end else begin
      for (int cause = 0; cause < NumCauses; cause++) begin
        if (clear_drop[cause] && access) begin
          drop_count_q[cause] <= '0;
        end else begin
          drop_count_q[cause] <= saturate(drop_count_q[cause], 3'(drop_step[cause]));
        end
      end
      if (clear_published && access) begin
        published_q <= '0;
      end else begin
        published_q <= saturate(published_q, 3'(published_i));
      end
      if (clear_compound && access) begin
        drop_compound_q <= '0;
      end else begin
        drop_compound_q <= saturate(drop_compound_q, 3'(cmp_drops_i));
      end
    end
  end

  // Add a small step without wrapping
  function automatic logic [31:0] saturate(logic [31:0] count, logic [2:0] step);
    logic [32:0] sum;
    sum = {1'b0, count} + 33'(step);
    return sum[32] ? '1 : sum[31:0];
  endfunction

`ifndef SYNTHESIS
  // One answer per request
  a_ready_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_q |-> $past(reg_req_i.valid));
  // Restart only when no descriptor access is in flight
  a_restart_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restart_o |-> restart_ready_i);
  // Every compound drop of a cycle is counted, unless a clearing write meets it
  a_compound_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(clear_compound && access) |=> drop_compound_q == saturate(
      $past(drop_compound_q), 3'($past(cmp_drops_i))
  ));
  // RESTARTING reads set after a restart write, unless a pending restart took effect with it
  a_restarting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access && write && !refuse && (offset == AddrCtrl) && reg_req_i.wdata[2] |=>
      restart_pending_q || $past(
      restart_o
  ));
  // A lost write-back of a line always comes with the failure that halts
  a_wb_error_fails :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_error_i |-> wb_fail_i);
  // The ring moves only while the writer is disabled and idle
  a_ring_still :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_locked |=> $stable(
      {base_q, mask_q}
  ));
  a_mask_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (size_log2_q >= 4'd1) && (size_log2_q <= 4'(MaxSizeLog2)));
`endif

endmodule
