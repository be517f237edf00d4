// Szolnok-BF two-chip testbench

module szb_tb_casc_top;
  import szb_tb_pkg::*;

`ifdef SZB_REDUCED
  localparam szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgReduced;
`else
  localparam szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull;
`endif

  localparam int unsigned HalfPeriod = 1175;
  localparam int unsigned FrameCycles = 10;
  localparam int unsigned SyncLatency = 4;
  localparam int unsigned SyncPeriodCycles = 64 * FrameCycles;
  localparam int unsigned ReadyTimeout = 400_000;
  localparam int unsigned StopTimeout = 200_000;
  localparam logic [39:0] RootHostBase = 40'h00_0000_0000;
  localparam logic [39:0] LeafHostBase = 40'h00_4000_0000;

  logic clk;
  logic rst_root_n;
  logic rst_leaf_n;
  logic sync;
  logic irq_root;
  logic irq_leaf;
  logic transmit_root;
  logic transmit_leaf;
  longint unsigned transmit_root_cycle;
  longint unsigned transmit_leaf_cycle;
  szb_pkg::szb_casc_req_t up_send_req;
  szb_pkg::szb_casc_rsp_t up_send_rsp;
  szb_pkg::szb_casc_req_t up_recv_req;
  szb_pkg::szb_casc_rsp_t up_recv_rsp;
  szb_pkg::szb_casc_req_t down_send_req;
  szb_pkg::szb_casc_rsp_t down_send_rsp;
  szb_pkg::szb_casc_req_t down_recv_req;
  szb_pkg::szb_casc_rsp_t down_recv_rsp;
  szb_pkg::szb_axi_req_t [1:0] axi_req;
  szb_pkg::szb_axi_rsp_t [1:0] axi_rsp;
  longint unsigned cycle;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  // Root, with the leaf's partial sums arriving on casc_in
  szb_tb_casc_chip #(
      .Cfg     (Cfg),
      .Name    ("root"),
      .HostBase(RootHostBase)
  ) u_root (
      .clk_i           (clk),
      .rst_ni          (rst_root_n),
      .sync_i          (sync),
      .cycle_i         (cycle),
      .casc_in_req_i   (up_recv_req),
      .casc_in_rsp_o   (up_recv_rsp),
      .casc_out_req_o  (down_send_req),
      .casc_out_rsp_i  (down_send_rsp),
      .axi_req_o       (axi_req[0]),
      .axi_rsp_i       (axi_rsp[0]),
      .irq_o           (irq_root),
      .transmit_o      (transmit_root),
      .transmit_cycle_o(transmit_root_cycle)
  );

  szb_tb_casc_chip #(
      .Cfg     (Cfg),
      .Name    ("leaf"),
      .HostBase(LeafHostBase)
  ) u_leaf (
      .clk_i           (clk),
      .rst_ni          (rst_leaf_n),
      .sync_i          (sync),
      .cycle_i         (cycle),
      .casc_in_req_i   (down_recv_req),
      .casc_in_rsp_o   (down_recv_rsp),
      .casc_out_req_o  (up_send_req),
      .casc_out_rsp_i  (up_send_rsp),
      .axi_req_o       (axi_req[1]),
      .axi_rsp_i       (axi_rsp[1]),
      .irq_o           (irq_leaf),
      .transmit_o      (transmit_leaf),
      .transmit_cycle_o(transmit_leaf_cycle)
  );

  // Host memory of both chips, the root on port 0
  szb_axi_mem #(
      .NumPorts(2)
  ) u_mem (
      .clk_i    (clk),
      .rst_ni   ({rst_leaf_n, rst_root_n}),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp)
  );

  // Link, wired crosswise
  szb_tb_casc_link #(
      .Name("up")
  ) u_up (
      .clk_i     (clk),
      .send_req_i(up_send_req),
      .send_rsp_o(up_send_rsp),
      .recv_req_o(up_recv_req)
  );

  szb_tb_casc_link #(
      .Name("down")
  ) u_down (
      .clk_i     (clk),
      .send_req_i(down_send_req),
      .send_rsp_o(down_send_rsp),
      .recv_req_o(down_recv_req)
  );

  // Cycle count and watchdog
  longint unsigned max_cycles;

  initial begin
    cycle = 0;
    max_cycles = arg_int("max_cycles", 2_000_000);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      tb_error($sformatf("watchdog: %0d cycles", max_cycles));
      finish_run();
    end
  end

  // Receivers never back-pressure. The internal reset outlasts rst_ni by a
  // synchronizer whose length is not specified, so the check starts 16 cycles
  // after each release, the bound that the transmit checks allow it.
  int unsigned root_out_of_reset;
  int unsigned leaf_out_of_reset;

  always @(negedge clk) begin
    root_out_of_reset = rst_root_n ? root_out_of_reset + 1 : 0;
    leaf_out_of_reset = rst_leaf_n ? leaf_out_of_reset + 1 : 0;
    if (root_out_of_reset > 16 && up_recv_rsp.tready !== 1'b1) tb_error("root casc_in tready low out of reset");
    if (leaf_out_of_reset > 16 && down_recv_rsp.tready !== 1'b1) tb_error("leaf casc_in tready low out of reset");
  end

  // Each chip is accessed in the first cycle after its reset ends
  logic root_reset_q;
  logic leaf_reset_q;

  initial begin
    root_reset_q = 1'b0;
    leaf_reset_q = 1'b0;
  end

  always @(posedge clk) begin
    root_reset_q <= rst_root_n;
    leaf_reset_q <= rst_leaf_n;
    if (rst_root_n && !root_reset_q && u_root.apb_req.psel !== 1'b1) begin
      tb_error($sformatf("no APB access on the root in the first cycle after its reset, cycle %0d", cycle));
    end
    if (rst_leaf_n && !leaf_reset_q && u_leaf.apb_req.psel !== 1'b1) begin
      tb_error($sformatf("no APB access on the leaf in the first cycle after its reset, cycle %0d", cycle));
    end
  end

  // A SINGLE block leaves casc_out idle, whatever arrives on casc_in and sync_i
  always @(posedge clk) begin
    if (single && rst_root_n && down_send_req.tvalid === 1'b1) tb_error("casc_out of the SINGLE root is not idle");
    if (single && rst_leaf_n && up_send_req.tvalid === 1'b1) tb_error("casc_out of the SINGLE leaf is not idle");
  end

  // Sync edges: the register of the block takes sync_i at rising edge P, so
  // sync_i goes high at the falling edge before it, where cycle reads P.
  longint unsigned sync_edges[$];
  longint unsigned sync_base;
  bit sync_noise;
  szb_tb_rand sync_rng;

  initial begin
    sync = 1'b0;
    sync_noise = arg_int("sync_noise", 0) != 0;
    sync_rng = new(arg_int("seed", 1), 43);
  end

  always @(negedge clk) begin
    bit level;
    level = 0;
    foreach (sync_edges[i]) if (cycle >= sync_edges[i] && cycle < sync_edges[i] + 4) level = 1;
    if (sync_noise) level = sync_rng.chance(30);
    sync = level;
  end

  // Pulser starts of both chips, which must fall in the same cycle
  int unsigned transmits_root;
  int unsigned transmits_leaf;
  int unsigned lockstep_skips;

  initial begin
    lockstep_skips = arg_int("lockstep_skips", 0);
    transmits_root = 0;
    transmits_leaf = 0;
  end

  always @(posedge clk) begin
    if (transmit_root) transmits_root++;
    if (transmit_leaf) transmits_leaf++;
    if (lockstep && transmit_root != transmit_leaf) begin
      // A firing that the leaf refuses to play starts on the root alone
      if (transmit_root && lockstep_skips != 0) begin
        lockstep_skips--;
        tb_info($sformatf("transmit start on the root alone at cycle %0d, allowed by the case",
                          transmit_root_cycle));
      end else begin
        tb_error($sformatf("transmit start on the %s alone (root %0d, leaf %0d)",
                           transmit_root ? "root" : "leaf", transmit_root_cycle, transmit_leaf_cycle));
      end
    end
  end

  // Scenario settings
  string run_dir;
  int casc_fd;
  bit single;
  bit lockstep;
  int unsigned lines_target;
  int unsigned sync_period;
  int unsigned commit2_after_lines;
  string commit2_order;
  int unsigned reject_after_lines;
  int unsigned reset_after_lines;
  string reset_chip;
  int unsigned reset_length;
  int unsigned lines_after_reset;
  int unsigned misplaced_after_lines;
  int unsigned role_write_after_lines;
  bit expect_stop;
  int unsigned recommit_image;
  int unsigned fault_after_lines;
  int unsigned stop_after_lines;
  int unsigned lines_after_restart;
  int unsigned probe_after_lines;
  int unsigned probe_delay;
  logic [7:0] probe_new;
  int unsigned resume_image;
  bit sync_before_lock;
  string fault_plan;
  int unsigned fault_delay;
  int unsigned leaf_fault_after_lines;

  function automatic void finish_run();
    if (casc_fd != 0) $fflush(casc_fd);
    $display("[%0t] cycles %0d, root transmits %0d, leaf transmits %0d, lines %0d", $time, cycle,
             transmits_root, transmits_leaf, u_root.published);
    if (error_count == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("[%0t] %0d errors", $time, error_count);
      $display("FAIL");
      $fatal(1, "testbench errors");
    end
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Leaf watchdog kicks
  bit leaf_kicking;
  int unsigned leaf_kick_period;

  // Host software
  // The tasks are static methods of a class, because a module task is
  // inlined into its caller, which would give one coroutine for the whole
  // scenario. Each method stays a function of its own and compiles quickly.
  class host;

    // One sync edge; when both chips are idle it restarts both time bases
    static task automatic sync_edge(bit restart, int unsigned offset_cycles);
      longint unsigned at;
      at = cycle + 8 + offset_cycles;
      if (!restart) begin
        // Place the edge on the time base, then move it by the offset
        at = sync_base + (cycle + 8 - sync_base + SyncPeriodCycles - 1) / SyncPeriodCycles * SyncPeriodCycles +
            offset_cycles;
      end
      sync_edges.push_back(at);
      tb_info($sformatf("sync edge registered in cycle %0d%s", at, restart ? ", restarting both time bases" : ""));
      if (casc_fd != 0) $fdisplay(casc_fd, "SYNC %0d %0d", at, restart);
      while (cycle < at + SyncLatency + 1) @(posedge clk);
      if (restart) begin
        sync_base = at;
        u_root.u_afe.restart_time_base(at + SyncLatency + 1);
        u_leaf.u_afe.restart_time_base(at + SyncLatency + 1);
        u_root.log_release(at + SyncLatency - 1);
        u_leaf.log_release(at + SyncLatency - 1);
      end
      wait_cycles(8);
    endtask

    static task automatic write_cause(string chip, logic [31:0] value);
      $fdisplay(casc_fd, "CAUSE %s %08h %0d", chip, value, cycle);
    endtask

    static task automatic snapshot_causes();
      logic [31:0] value;
      u_root.read(RegCascCause, value);
      write_cause("root", value);
      u_leaf.read(RegCascCause, value);
      write_cause("leaf", value);
    endtask

    // Wait until the root sees a leaf that allows RUN
    static task automatic wait_peer_ready(int unsigned tag);
      logic [31:0] value;
      longint unsigned start;
      start = cycle;
      forever begin
        u_root.read(RegCascStatus, value);
        if (value[CascSynced] && value[CascLinkUp] && value[CascPeerSynced] && value[CascPeerHealthy] &&
            value[CascPeerStartReady] && value[CascPeerActiveValid] && value[15:8] == 8'(tag) &&
            value[31:24] == 8'(tag)) begin
          break;
        end
        if (cycle - start > ReadyTimeout) begin
          tb_error($sformatf("root never saw the leaf ready for RUN with tag %0d, CASC_STATUS %h", tag, value));
          return;
        end
        wait_cycles(64);
      end
      tb_info($sformatf("root sees the leaf ready, CASC_STATUS %h", value));
    endtask

    static task automatic run_root();
      u_root.write_accepted(RegCtrl, 32'h1 << CtrlRun, "RUN on the root");
      if (arg_int("casc_watch", 0) != 0) fork watch_cascade(arg_int("casc_watch", 0)); join_none
    endtask

    // Print every change of both chips' cascade status and causes, for debugging a case
    static task automatic watch_cascade(int unsigned period);
      logic [31:0] value[4];
      logic [31:0] last[4];
      last = '{default: '1};
      forever begin
        wait_cycles(period);
        u_root.read(RegCascStatus, value[0]);
        u_root.read(RegCascCause, value[1]);
        u_leaf.read(RegCascStatus, value[2]);
        u_leaf.read(RegCascCause, value[3]);
        if (value != last) begin
          tb_info($sformatf("cycle %0d: root CASC_STATUS %h CASC_CAUSE %h, leaf CASC_STATUS %h CASC_CAUSE %h",
                            cycle, value[0], value[1], value[2], value[3]));
        end
        last = value;
      end
    endtask

    // Bring both chips up: roles, sync, lock, banks, then RUN. The first
    // commit after power-up takes the bank from the APB windows, the others fetch it.
    static task automatic start_pair(int unsigned image, bit first_time, bit new_ring);
      // A SINGLE block ignores sync_i, which the case then drives at random
      if (!single) begin
        u_root.set_role(RoleRoot);
        u_leaf.set_role(RoleLeaf);
        if (!sync_before_lock) begin
          fork
            u_root.wait_locked();
            u_leaf.wait_locked();
          join
        end
        wait_cycles(arg_int("sync_delay", 0));
        sync_edge(1, 0);
      end
      fork
        u_root.log_lock();
        if (!single) u_leaf.log_lock();
      join
      if (first_time) begin
        fork
          u_root.load(image);
          if (!single) u_leaf.load(image);
        join
      end
      fork
        u_root.commit(image, 0, !first_time);
        if (!single) u_leaf.commit(image, 0, !first_time);
      join
      u_root.enable_transmit();
      if (!single) begin
        // A role write in the middle of a peer's frame discards its rest as malformed
        if (!first_time && arg_int("clear_causes", 0) != 0) begin
          u_root.write(RegCascCause, 32'hFF);
          u_leaf.write(RegCascCause, 32'hFF);
        end
        u_leaf.enable_transmit();
        u_leaf.write_refused(RegCtrl, 32'h1 << CtrlRun, "RUN on the leaf");
        wait_peer_ready(u_root.image_tag[image]);
      end
      if (new_ring) u_root.start_dma();
      run_root();
    endtask

    // Commits on both chips while running
    static task automatic commit_running();
      if (commit2_order == "root_first") begin
        fork
          u_root.commit(1, 1);
          begin
            wait_cycles(arg_int("commit2_gap", 2000));
            u_leaf.commit(1, 1);
          end
        join
      end else begin
        fork
          u_leaf.commit(1, 1);
          begin
            wait_cycles(arg_int("commit2_gap", 2000));
            u_root.commit(1, 1);
          end
        join
      end
    endtask

    // A rejected leaf commit with a second one queued behind it, and the root's commit of the second
    static task automatic reject_and_queue();
      logic [7:0] first_count;
      logic [7:0] second_count;
      logic [7:0] code;
      u_leaf.issue(1, 1, first_count);
      u_leaf.issue(2, 1, second_count);
      if (second_count != first_count) tb_error("the first leaf command finished before the second was queued");
      u_leaf.wait_result(1, first_count, 0, code);
      fork
        u_leaf.wait_result(2, first_count + 8'd1, 1, code);
        begin
          wait_cycles(arg_int("commit2_gap", 2000));
          u_root.commit(2, 1);
        end
      join
    endtask

    // Reset one chip alone while both run, then sync, recommit both and run again
    static task automatic reset_alone();
      logic [31:0] value;
      bit stopped;
      tb_info($sformatf("resetting the %s alone", reset_chip));
      #(HalfPeriod / 2);
      if (reset_chip == "root") rst_root_n = 1'b0;
      else rst_leaf_n = 1'b0;
      wait_cycles(reset_length);
      @(negedge clk);
      $fdisplay(casc_fd, "RESET %s %0d", reset_chip, cycle);
      if (reset_chip == "root") begin
        rst_root_n = 1'b1;
        u_root.after_reset();
      end else begin
        rst_leaf_n = 1'b1;
        u_leaf.after_reset();
      end

      // The other chip stops. A leaf finishes its last announced firing, and
      // refuses a CASC_CTRL write until then, so a case can wait longer.
      u_root.poll_bit(RegStatus, StatusRunning, 0, StopTimeout, "root still running after the reset",
                      value, stopped);
      wait_cycles(arg_int("reset_settle", 2000));
      snapshot_causes();
      u_root.write(RegCascCause, 32'hFF);
      u_leaf.write(RegCascCause, 32'hFF);

      // A leaf that is committed again still waits for a sync edge before the root may run
      if (reset_chip == "leaf") begin
        u_leaf.set_role(RoleLeaf);
        u_leaf.commit(recommit_image, 0);
        wait_cycles(400);
        u_root.write_refused(RegCtrl, 32'h1 << CtrlRun, "RUN before the sync edge");
        u_root.read(RegCascStatus, value);
        tb_info($sformatf("root CASC_STATUS %h before the sync edge", value));
      end
      start_pair(recommit_image, 0, reset_chip == "root");
    endtask

    // Link faults, one per firing from the next transmit on, each fault_delay cycles into it
    static task automatic link_faults();
      string kind;
      int position;
      position = 0;
      while (position < fault_plan.len()) begin
        kind = "";
        while (position < fault_plan.len() && fault_plan[position] != ",") begin
          kind = {kind, string'(fault_plan[position])};
          position++;
        end
        position++;
        @(posedge clk iff transmit_root);
        wait_cycles(fault_delay);
        tb_info($sformatf("link fault %s at cycle %0d", kind, cycle));
        $fdisplay(casc_fd, "FAULT %s %0d", kind, cycle);
        case (kind)
          "lose": u_up.lose_cycle = cycle;
          "break": u_up.break_cycle = cycle;
          "stall": u_up.stall_cycle = cycle + 1;
          "cut": u_up.cut_cycle = cycle;
          "retag": u_down.retag_cycle = cycle;
          default: tb_error($sformatf("unknown link fault %s", kind));
        endcase
      end
    endtask

    // STOP, then RUN, which the root refuses until the leaf is start-ready again
    static task automatic stop_and_restart();
      logic [31:0] value;
      longint unsigned stopped_at;
      u_root.stop(1);
      stopped_at = cycle;
      u_root.read(RegCascStatus, value);
      if (value[CascPeerStartReady]) begin
        tb_error($sformatf("the leaf is start-ready right after its last firing, CASC_STATUS %h", value));
      end else begin
        u_root.write_refused(RegCtrl, 32'h1 << CtrlRun, "RUN before the leaf is start-ready");
      end
      wait_peer_ready(value[31:24]);
      tb_info($sformatf("leaf start-ready %0d cycles after the root stopped", cycle - stopped_at));
      $fdisplay(casc_fd, "READY %0d %0d", stopped_at, cycle);
      run_root();
    endtask
    // Kick the leaf's watchdog while the case asks for it
    static task automatic kick_leaf();
      forever begin
        wait_cycles(leaf_kick_period);
        if (leaf_kicking) u_leaf.write(RegTxKick, TxKickKey);
      end
    endtask

    // Let the leaf's watchdog run out in a firing, so that the root stops after
    // the line, then clear the fault on the leaf and the causes, and run again
    static task automatic leaf_fault();
      logic [31:0] value;
      bit reached;
      @(posedge clk iff transmit_root);
      u_leaf.write(RegTxKick, TxKickKey);
      leaf_kicking = 0;
      $fdisplay(casc_fd, "LEAF_FAULT %0d", cycle);
      tb_info($sformatf("last kick of the leaf's watchdog at cycle %0d, in a firing", cycle));
      u_leaf.poll_bit(RegTxStatus, TxFault, 1, StopTimeout, "no transmit fault on the leaf", value, reached);
      if (reached) tb_info($sformatf("leaf TX_STATUS %h at cycle %0d", value, cycle));
      u_root.poll_bit(RegStatus, StatusRunning, 0, StopTimeout, "root still running after the leaf's fault",
                      value, reached);
      u_root.write_refused(RegCtrl, 32'h1 << CtrlRun, "RUN while the leaf's fault is latched");
      wait_cycles(8000);
      snapshot_causes();

      // Kick, so that nothing persists, clear, and keep kicking
      u_leaf.write(RegTxKick, TxKickKey);
      u_leaf.write(RegTxClear, TxClearKey);
      u_leaf.read(RegTxStatus, value);
      if (value != 0) tb_error($sformatf("leaf TX_STATUS %h after the clear", value));
      leaf_kicking = 1;
      u_root.write(RegCascCause, 32'hFF);
      u_leaf.write(RegCascCause, 32'hFF);
      u_root.read(RegCascStatus, value);
      wait_peer_ready(value[31:24]);
      run_root();
    endtask

    // A probe change in a burst on both chips, then the new probe's image
    // committed on both, which releases the holdoff, and RUN with no other commit
    static task automatic probe_change();
      logic [31:0] value;
      bit held;
      @(posedge clk iff transmit_root);
      wait_cycles(probe_delay);
      @(negedge clk);
      u_root.probe_id = probe_new;
      u_leaf.probe_id = probe_new;
      tb_info($sformatf("probe ID changed to %0d on both chips in a burst", probe_new));
      u_root.poll_bit(RegStatus, StatusHoldoff, 1, StopTimeout, "no holdoff on the root", value, held);
      u_leaf.poll_bit(RegStatus, StatusHoldoff, 1, StopTimeout, "no holdoff on the leaf", value, held);
      u_root.poll_bit(RegStatus, StatusRunning, 0, StopTimeout, "root still running in holdoff", value, held);
      u_root.write_refused(RegCtrl, 32'h1 << CtrlRun, "RUN in holdoff");
      wait_cycles(2000);
      snapshot_causes();
      fork
        u_root.commit(resume_image, 0);
        u_leaf.commit(resume_image, 0);
      join
      u_root.read(RegStatus, value);
      if (value[StatusHoldoff]) tb_error($sformatf("root holdoff still set after the commit, STATUS %h", value));
      u_leaf.read(RegStatus, value);
      if (value[StatusHoldoff]) tb_error($sformatf("leaf holdoff still set after the commit, STATUS %h", value));
      u_root.write(RegCascCause, 32'hFF);
      u_leaf.write(RegCascCause, 32'hFF);
      u_root.enable_transmit();
      u_leaf.enable_transmit();
      wait_peer_ready(u_root.image_tag[resume_image]);
      run_root();
    endtask

    // A SINGLE block ignores the link and sync_i, so it shows no sync, no link and no cause
    static task automatic single_registers();
      logic [31:0] value;
      u_root.read(RegCascStatus, value);
      if (value[CascSynced] || value[CascLinkUp]) tb_error($sformatf("SINGLE root CASC_STATUS %h", value));
      u_root.read(RegCascCause, value);
      if (value != 0) tb_error($sformatf("SINGLE root CASC_CAUSE %h", value));
      u_root.read(RegCascMissCount, value);
      if (value != 0) tb_error($sformatf("SINGLE root CASC_MISS_COUNT %h", value));
    endtask
  endclass

  // Scenario
  initial begin
    int unsigned after;
    rst_root_n = 1'b1;
    rst_leaf_n = 1'b1;
    #(HalfPeriod / 4);
    rst_root_n = 1'b0;
    rst_leaf_n = 1'b0;
    error_count = 0;
    casc_fd = 0;
    sync_base = 0;
    run_dir = arg_str("run_dir", ".");
    single = arg_int("single", 0) != 0;
    lockstep = !single;
    lines_target = arg_int("lines", 4);
    sync_period = arg_int("sync_period", 0);
    commit2_after_lines = arg_int("commit2_after_lines", 0);
    commit2_order = arg_str("commit2_order", "leaf_first");
    reject_after_lines = arg_int("reject_after_lines", 0);
    reset_after_lines = arg_int("reset_after_lines", 0);
    reset_chip = arg_str("reset_chip", "root");
    reset_length = arg_int("reset_length", 4);
    lines_after_reset = arg_int("lines_after_reset", 2);
    misplaced_after_lines = arg_int("misplaced_after_lines", 0);
    role_write_after_lines = arg_int("role_write_after_lines", 0);
    expect_stop = arg_int("expect_stop", 0) != 0;
    recommit_image = arg_int("recommit_image", 0);
    fault_after_lines = arg_int("fault_after_lines", 0);
    stop_after_lines = arg_int("stop_after_lines", 0);
    lines_after_restart = arg_int("lines_after_restart", 2);
    probe_after_lines = arg_int("probe_after_lines", 0);
    probe_delay = arg_int("probe_delay", 100);
    probe_new = 8'(arg_hex("probe_new", 0));
    resume_image = arg_int("resume_image", 1);
    sync_before_lock = arg_int("sync_before_lock", 0) != 0;
    fault_plan = arg_str("fault_plan", "");
    fault_delay = arg_int("fault_delay", 3000);
    leaf_fault_after_lines = arg_int("leaf_fault_after_lines", 0);
    leaf_kick_period = arg_int("leaf_kick_period", 0);
    leaf_kicking = leaf_kick_period != 0;
    casc_fd = $fopen({run_dir, "/casc.txt"}, "w");
    if (casc_fd == 0) tb_error($sformatf("cannot write %s/casc.txt", run_dir));
    tb_info($sformatf("two-chip testbench: %0d channels per chip, %0d lines, %s", Cfg.NumChannels,
                      lines_target, single ? "both chips SINGLE" : "root and leaf"));

    // Reset both and access each in the first cycle after it
    wait_cycles(8);
    @(negedge clk);
    rst_root_n = 1'b1;
    rst_leaf_n = 1'b1;
    if (single) u_root.log_release(cycle);
    fork
      u_root.after_reset();
      u_leaf.after_reset();
    join
    if (leaf_kick_period != 0) fork host::kick_leaf(); join_none
    host::start_pair(0, 1, 1);

    // Periodic sync edges on the time base, which must give no error
    if (sync_period != 0) begin
      fork
        forever begin
          wait_cycles(sync_period * FrameCycles);
          host::sync_edge(0, 0);
        end
      join_none
    end

    // Events at a line count
    after = commit2_after_lines + reject_after_lines + reset_after_lines + misplaced_after_lines +
        role_write_after_lines + fault_after_lines;
    if (after != 0) u_root.wait_lines(after, "lines before the event");
    if (commit2_after_lines != 0) host::commit_running();
    if (probe_after_lines != 0) begin
      u_root.wait_lines(probe_after_lines, "lines before the probe change");
      host::probe_change();
      lines_target = u_root.published + lines_after_restart;
    end
    if (leaf_fault_after_lines != 0) begin
      u_root.wait_lines(leaf_fault_after_lines, "lines before the leaf's fault");
      host::leaf_fault();
      lines_target = u_root.published + lines_after_restart;
    end
    if (stop_after_lines != 0) begin
      u_root.wait_lines(stop_after_lines, "lines before the STOP");
      host::stop_and_restart();
      lines_target = u_root.published + lines_after_restart;
    end
    if (reject_after_lines != 0) host::reject_and_queue();
    if (role_write_after_lines != 0) begin
      u_root.write_refused(RegCascCtrl, 32'(RoleRoot), "CASC_CTRL write while running");
      u_leaf.write_refused(RegCascCtrl, 32'(RoleLeaf), "CASC_CTRL write on a leaf that plays a firing");
    end
    if (misplaced_after_lines != 0) begin
      // Optionally place the edge in a line, fault_delay cycles after a transmit
      if (arg_int("misplaced_in_line", 0) != 0) begin
        @(posedge clk iff transmit_root);
        wait_cycles(fault_delay);
      end
      host::sync_edge(0, 5 * FrameCycles);
    end
    if (fault_after_lines != 0) host::link_faults();
    if (reset_after_lines != 0) begin
      host::reset_alone();
      u_root.wait_lines(u_root.published + lines_after_reset, "lines after the reset");
    end else if (!expect_stop) begin
      u_root.wait_lines(lines_target, "lines");
    end

    // Stop, or wait for the stop that an injected fault causes
    disable fork;
    sync_edges.delete();
    u_root.stop(!expect_stop);
    wait_cycles(4000);
    host::snapshot_causes();
    u_root.log_counters(casc_fd);
    u_leaf.log_counters(casc_fd);
    if (single) host::single_registers();
    $fdisplay(casc_fd, "END");
    $fclose(casc_fd);
    casc_fd = 0;
    u_root.close_logs();
    u_leaf.close_logs();
    finish_run();
  end

endmodule
