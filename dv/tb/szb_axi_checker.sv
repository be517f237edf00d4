// AXI4 manager protocol checks

module szb_axi_checker
  import szb_tb_pkg::*;
#(
    parameter type axi_req_t = szb_pkg::szb_axi_req_t,
    parameter type axi_rsp_t = szb_pkg::szb_axi_rsp_t
) (
    input logic     clk_i,
    input logic     rst_ni,
    input axi_req_t axi_req_i,
    input axi_rsp_t axi_rsp_i
);

  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned MaxWriteBursts = 8;
  localparam logic [2:0] BeatSize = 3'd4;
  // The reset synchronizer is up to 16 cycles long, and RREADY rises one cycle after it
  localparam int unsigned ReleaseCycles = 17;

  int unsigned aw_lengths[$];
  int unsigned w_lengths[$];
  int unsigned w_beats;
  int unsigned writes_open;
  int unsigned write_beats_total;
  int unsigned read_bursts_total;
  int unsigned release_count;
  bit r_ready_up;
  bit r_ready_failed;

  function automatic bit crosses_4k(logic [39:0] addr, logic [7:0] len);
    return int'(addr[11:0]) + (int'(len) + 1) * 16 > 4096;
  endfunction

  // Track burst lengths against WLAST
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_lengths.delete();
      w_lengths.delete();
      w_beats = 0;
      writes_open = 0;
    end else begin
      if (axi_req_i.aw_valid && axi_rsp_i.aw_ready) begin
        aw_lengths.push_back(int'(axi_req_i.aw.len) + 1);
        writes_open++;
      end
      if (axi_req_i.w_valid && axi_rsp_i.w_ready) begin
        w_beats++;
        write_beats_total++;
        if (axi_req_i.w.last) begin
          w_lengths.push_back(w_beats);
          w_beats = 0;
        end else if (w_beats >= MaxBurstBeats) begin
          tb_error($sformatf("AXI: %0d write beats without WLAST", w_beats));
          w_beats = 0;
        end
      end
      while (aw_lengths.size() != 0 && w_lengths.size() != 0) begin
        if (aw_lengths[0] != w_lengths[0]) begin
          tb_error($sformatf("AXI: WLAST after %0d beats, AWLEN gives %0d", w_lengths[0],
                             aw_lengths[0]));
        end
        void'(aw_lengths.pop_front());
        void'(w_lengths.pop_front());
      end
      if (aw_lengths.size() != 0 && w_beats > aw_lengths[0]) begin
        tb_error($sformatf("AXI: write beat %0d past AWLEN of %0d beats", w_beats, aw_lengths[0]));
      end
      if (axi_rsp_i.b_valid && axi_req_i.b_ready) begin
        if (writes_open == 0) tb_error("AXI: B response with no write open");
        else writes_open--;
      end
      if (writes_open > MaxWriteBursts) begin
        tb_error($sformatf("AXI: %0d write bursts outstanding", writes_open));
      end
      if (axi_req_i.ar_valid && axi_rsp_i.ar_ready) read_bursts_total++;
    end
  end

  // Hold RREADY from the end of the internal reset to the next reset
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_count = 0;
      r_ready_up = 0;
      r_ready_failed = 0;
    end else if (!r_ready_failed) begin
      if (axi_req_i.r_ready) begin
        r_ready_up = 1;
      end else if (r_ready_up) begin
        tb_error("AXI: RREADY fell out of reset");
        r_ready_failed = 1;
      end else if (release_count >= ReleaseCycles) begin
        tb_error($sformatf("AXI: RREADY still low %0d cycles after the reset", release_count));
        r_ready_failed = 1;
      end
      release_count++;
    end
  end

  initial begin
    write_beats_total = 0;
    read_bursts_total = 0;
  end

`ifndef SYNTHESIS
  // Hold valid and payload until ready
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_i.aw_valid && $stable(axi_req_i.aw))
  else tb_error("AXI: AW dropped or changed before AWREADY");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.w_valid && !axi_rsp_i.w_ready |=> axi_req_i.w_valid && $stable(axi_req_i.w))
  else tb_error("AXI: W dropped or changed before WREADY");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_i.ar_valid && $stable(axi_req_i.ar))
  else tb_error("AXI: AR dropped or changed before ARREADY");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_i.b_valid && !axi_req_i.b_ready |=> axi_rsp_i.b_valid && $stable(axi_rsp_i.b))
  else tb_error("AXI: host memory dropped B before BREADY");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_i.r_valid && !axi_req_i.r_ready |=> axi_rsp_i.r_valid && $stable(axi_rsp_i.r))
  else tb_error("AXI: host memory dropped R before RREADY");

  // Write address rules
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.aw_valid |-> axi_req_i.aw.len < MaxBurstBeats && axi_req_i.aw.size == BeatSize &&
      axi_req_i.aw.burst == szb_pkg::AxiBurstIncr && axi_req_i.aw.id == '0)
  else tb_error($sformatf("AXI: bad AW len %0d size %0d burst %0d id %0d", axi_req_i.aw.len,
                          axi_req_i.aw.size, axi_req_i.aw.burst, axi_req_i.aw.id));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.aw_valid |-> axi_req_i.aw.addr[3:0] == '0 &&
      !crosses_4k(axi_req_i.aw.addr, axi_req_i.aw.len))
  else tb_error($sformatf("AXI: AW addr %h len %0d unaligned or across 4 KB", axi_req_i.aw.addr,
                          axi_req_i.aw.len));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.w_valid |-> &axi_req_i.w.strb)
  else tb_error($sformatf("AXI: W strobe %h not full", axi_req_i.w.strb));

  // Read address rules
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.ar_valid |-> axi_req_i.ar.len < MaxBurstBeats && axi_req_i.ar.size == BeatSize &&
      axi_req_i.ar.burst == szb_pkg::AxiBurstIncr && axi_req_i.ar.id == '0)
  else tb_error($sformatf("AXI: bad AR len %0d size %0d burst %0d id %0d", axi_req_i.ar.len,
                          axi_req_i.ar.size, axi_req_i.ar.burst, axi_req_i.ar.id));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.ar_valid |-> axi_req_i.ar.addr[3:0] == '0 &&
      !crosses_4k(axi_req_i.ar.addr, axi_req_i.ar.len))
  else tb_error($sformatf("AXI: AR addr %h len %0d unaligned or across 4 KB", axi_req_i.ar.addr,
                          axi_req_i.ar.len));

  // Quiet in reset, from its second edge
  assert property (@(posedge clk_i)
      !rst_ni ##1 !rst_ni |-> !axi_req_i.aw_valid && !axi_req_i.w_valid && !axi_req_i.ar_valid)
  else tb_error("AXI: valid high in reset");
`endif

endmodule
