// Delay generator unit testbench

module tb_dgen;

  import szb_pkg::*;

`ifdef DGEN_FULL
  localparam szb_cfg_t Cfg = SzbCfgFull;
`else
  localparam szb_cfg_t Cfg = SzbCfgReduced;
`endif

  localparam int unsigned NumElems = Cfg.NumChannels;
  localparam int unsigned NumBeams = Cfg.NumBeams;
  localparam int unsigned NumSlices = NumElems / ElemsPerSlice;
  localparam longint unsigned MaxCycles = 64'd20_000_000;

  localparam string UnitName = "tb_dgen";
  localparam int UnitErrorsShown = 20;
  `include "szb_unit_check.svh"

  logic                                     clk;
  logic                                     rst_n;
  szb_time_t                                time_base;
  szb_firing_t                              firing;
  szb_load_t                                load;
  logic                                     load_done;
  szb_rec_e                                 dly_kind;
  szb_line_t                                dly_line;
  szb_tap_t    [NumElems-1:0][NumBeams-1:0] dly_tap;

  szb_dgen #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .time_i     (time_base),
      .firing_i   (firing),
      .load_i     (load),
      .load_done_i(load_done),
      .dly_kind_o (dly_kind),
      .dly_line_o (dly_line),
      .dly_tap_o  (dly_tap)
  );

  // Read the interpolation state for the 8-fraction-bit delay
  logic [27:0] accum[NumElems][NumBeams];
  for (genvar s = 0; s < NumSlices; s++) begin : g_probe
    for (genvar j = 0; j < ElemsPerSlice; j++) begin : g_elem
      for (genvar b = 0; b < NumBeams; b++) begin : g_beam
        assign accum[ElemsPerSlice*s+j][b] = u_dut.g_slice[s].u_interp.accum_q[j][b];
      end
    end
  end

  // Clock and time base
  initial clk = 1'b0;
  always #1 clk = !clk;

  longint unsigned cycle;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_base <= '0;
      cycle     <= 0;
    end else begin
      cycle <= cycle + 1;
      if (time_base.slot == SlotWidth'(SlotsPerFrame - 1)) begin
        time_base.slot  <= '0;
        time_base.frame <= time_base.frame + 1'b1;
      end else begin
        time_base.slot <= time_base.slot + 1'b1;
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > MaxCycles) check_abort($sformatf("watchdog after %0d cycles", cycle));
  end

  // Dump every record in slot 0
  int dump_fd;
  always @(posedge clk) begin
    if (rst_n && time_base.slot == '0 && dly_kind != RecIdle) begin
      $fwrite(dump_fd, "R %0d %0d %0d %0d %0d %0d %0d\n", time_base.frame, dly_kind,
              dly_line.valid, dly_line.first, dly_line.last, dly_line.depth, dly_line.newest);
      for (int e = 0; e < NumElems; e++) begin
        $fwrite(dump_fd, "T");
        for (int b = 0; b < NumBeams; b++) begin
          $fwrite(dump_fd, " %h %h", dly_tap[e][b], accum[e][b]);
        end
        $fwrite(dump_fd, "\n");
      end
    end
  end

  // Report the setup time of every firing
  longint unsigned done_cycle;
  logic            armed_q;
  always @(posedge clk) begin
    armed_q <= u_dut.armed;
    if (load_done) done_cycle <= cycle;
    if (u_dut.armed && !armed_q) begin
      $display("tb_dgen: setup took %0d cycles after load_done", cycle - done_cycle);
    end
  end

  // Report when segment 0 is written, against load_done and the first priming record
  longint unsigned fill_cycle;
  logic            fill_q;
  always @(posedge clk) begin
    fill_q <= u_dut.fill_done_q;
    if (u_dut.fill_done_q && !fill_q) begin
      fill_cycle <= cycle;
      $display("tb_dgen: segment 0 written %0d cycles after load_done", cycle - done_cycle);
    end
    if (rst_n && time_base.slot == '0 && dly_kind == RecPrime0) begin
      $display("tb_dgen: first priming record at frame T_k + %0d, %0d cycles after segment 0",
               time_base.frame - firing.start_frame, cycle - fill_cycle);
    end
  end

  // Report the least margin between a pass's last write and the first load of its segment
  longint unsigned written_cycle[2];
  longint          least_margin;
  logic            margin_seen;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      least_margin = 0;
      margin_seen  = 1'b0;
    end else begin
      if (u_dut.write_last) written_cycle[u_dut.write_bank_q] = cycle;
      if (u_dut.load_q && !u_dut.load_zero_q && u_dut.ahead_q[3:0] == '0) begin
        if (!margin_seen || longint'(cycle - written_cycle[u_dut.load_bank_q]) < least_margin) begin
          least_margin = longint'(cycle - written_cycle[u_dut.load_bank_q]);
          margin_seen  = 1'b1;
        end
      end
    end
  end

  // Read the stimulus file
  typedef struct {
    byte             kind;
    longint unsigned a;
    longint unsigned b;
    longint unsigned c;
  } command_t;

  command_t commands     [$];
  int       next_command;
  int       firings;

  initial begin
    string stim_name;
    string dump_name;
    string kind;
    int stim_fd;
    int code;
    command_t command;

    if (!$value$plusargs("stim=%s", stim_name)) stim_name = "stim.txt";
    if (!$value$plusargs("dump=%s", dump_name)) dump_name = "dump.txt";
    stim_fd = $fopen(stim_name, "r");
    if (stim_fd == 0) check_abort($sformatf("cannot open %s", stim_name));
    while (!$feof(
        stim_fd
    )) begin
      code = $fscanf(stim_fd, "%s", kind);
      if (code != 1) break;
      command = '{kind: kind[0], a: 0, b: 0, c: 0};
      case (kind)
        "F": code = $fscanf(stim_fd, "%d %d %d", command.a, command.b, command.c);
        "W": code = $fscanf(stim_fd, "%d %h", command.a, command.b);
        "E": code = $fscanf(stim_fd, "%d", command.a);
        "D": code = $fscanf(stim_fd, "%d %d", command.a, command.b);
        default: check_abort($sformatf("unknown stimulus %s", kind));
      endcase
      commands.push_back(command);
    end
    $fclose(stim_fd);
    $display("tb_dgen: read %0d stimulus commands", commands.size());
    dump_fd = $fopen(dump_name, "w");
    rst_n   = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
  end

  // Play the commands against the time base
  logic last_slot;
  assign last_slot = time_base.slot == SlotWidth'(SlotsPerFrame - 1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      firing       <= '0;
      load         <= '0;
      load_done    <= 1'b0;
      next_command <= 0;
      firings      <= 0;
    end else begin
      firing.valid <= 1'b0;
      load.valid   <= 1'b0;
      load_done    <= 1'b0;

      // Drive stale profile words while the load bus is idle
      load.addr    <= LoadAddrWidth'(LoadRxBase + $urandom_range(0, RxWordGain));
      load.data    <= $urandom;
      if (next_command < commands.size()) begin
        case (commands[next_command].kind)
          "F": begin
            if (last_slot && time_base.frame == FrameWidth'(commands[next_command].a - 1)) begin
              firing.valid       <= 1'b1;
              firing.firing      <= 32'(firings);
              firing.start_frame <= FrameWidth'(commands[next_command].a + SetupFrames);
              firing.beam_count  <= 3'(commands[next_command].c);
              firings            <= firings + 1;
              next_command       <= next_command + 1;
              $display("tb_dgen: firing %0d at boundary frame %0d", firings + 1,
                       commands[next_command].a);
            end
          end
          "W": begin
            load.valid   <= 1'b1;
            load.addr    <= LoadAddrWidth'(commands[next_command].a);
            load.data    <= 32'(commands[next_command].b);
            next_command <= next_command + 1;
          end
          "D": begin
            if (last_slot && time_base.frame == FrameWidth'(commands[next_command].b - 1)) begin
              load_done    <= 1'b1;
              next_command <= next_command + 1;
            end
          end
          default: begin
            if (time_base.frame == FrameWidth'(commands[next_command].a)) begin
              $fclose(dump_fd);
              $display("tb_dgen: %0d firings played in %0d cycles", firings, cycle);
              if (!margin_seen)
                check_abort("no segment load seen, so the pass deadline was not measured");
              $display(
                  "tb_dgen: exact points of every segment in place at least %0d cycles before its first load",
                  least_margin);
              $finish;
            end
          end
        endcase
      end
    end
  end

endmodule
