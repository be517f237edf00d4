// Gate-level replay of a recorded top-level trace

`timescale 1ps / 1ps

module szb_gls_replay;

  // Reduced build: 2 lanes, 16 channels
  localparam integer HalfPeriod = 1175;
  localparam integer NumLanes = 2;
  localparam integer NumChannels = 16;
  localparam integer LaneReqWidth = 19;
  localparam integer LimitsWidth = 78;
  localparam integer ProbeIdWidth = 8;
  localparam integer ApbReqWidth = 60;
  localparam integer ApbRspWidth = 34;
  localparam integer AxiReqWidth = 278;
  localparam integer AxiRspWidth = 146;
  localparam integer InWidth = 1 + NumLanes * LaneReqWidth + LimitsWidth + ProbeIdWidth
      + ApbReqWidth + AxiRspWidth;
  localparam integer OutWidth = NumLanes + 2 * NumChannels + 2 + ApbRspWidth + AxiReqWidth + 1;

  // Output fields, as offsets in the output word
  localparam integer IrqBit = 0;
  localparam integer AxiBase = 1;
  localparam integer ApbBase = AxiBase + AxiReqWidth;
  localparam integer HvBase = ApbBase + ApbRspWidth;
  localparam integer PulserBase = HvBase + 2;
  localparam integer LaneBase = PulserBase + 2 * NumChannels;
  localparam integer RReadyBit = AxiBase + 0;
  localparam integer ArValidBit = AxiBase + 65;
  localparam integer BReadyBit = AxiBase + 66;
  localparam integer WValidBit = AxiBase + 212;
  localparam integer AwValidBit = AxiBase + 277;
  localparam integer PreadyBit = ApbBase + 33;
  localparam integer PslverrBit = ApbBase + 0;

  // Input fields, as offsets in the input word
  localparam integer WReadyBit = 144;

  localparam integer MaxReports = 20;

  reg clk;
  reg [InWidth-1:0] in_q;
  reg [OutWidth-1:0] expect_q;
  wire [OutWidth-1:0] out;

  reg [OutWidth-1:0] control_mask;
  reg [OutWidth-1:0] aw_mask;
  reg [OutWidth-1:0] w_mask;
  reg [OutWidth-1:0] ar_mask;
  reg [OutWidth-1:0] prdata_mask;

  integer fd;
  integer got;
  integer in_width;
  integer out_width;
  integer check_cycles;
  integer cycle;
  integer released;
  integer unknown_cycles;
  integer mismatch_cycles;
  integer reset_unknown_cycles;
  integer reports;
  integer beats;
  integer bit_index;
  integer listed;
  reg done;
  reg [8*512-1:0] path;
  reg [OutWidth-1:0] check_mask;
  reg [OutWidth-1:0] bad;

  // Reduced top level netlist
  szb_top_reduced u_dut (
      .clk_i        (clk),
      .rst_ni       (in_q[InWidth-1]),
      .lane_req_i   (in_q[InWidth-2-:NumLanes*LaneReqWidth]),
      .safe_limits_i(in_q[AxiRspWidth+ApbReqWidth+ProbeIdWidth+:LimitsWidth]),
      .probe_id_i   (in_q[AxiRspWidth+ApbReqWidth+:ProbeIdWidth]),
      .apb_req_i    (in_q[AxiRspWidth+:ApbReqWidth]),
      .axi_rsp_i    (in_q[0+:AxiRspWidth]),
      .lane_rsp_o   (out[LaneBase+:NumLanes]),
      .pulser_o     (out[PulserBase+:2*NumChannels]),
      .hv_sel_o     (out[HvBase+:2]),
      .apb_rsp_o    (out[ApbBase+:ApbRspWidth]),
      .axi_req_o    (out[AxiBase+:AxiReqWidth]),
      .irq_o        (out[IrqBit])
  );

  // Build the masks of the control outputs and of the qualified payloads
  initial begin
    control_mask = 0;
    control_mask[LaneBase+:NumLanes] = {NumLanes{1'b1}};
    control_mask[PulserBase+:2*NumChannels] = {2 * NumChannels{1'b1}};
    control_mask[HvBase+:2] = 2'b11;
    control_mask[PreadyBit] = 1'b1;
    control_mask[PslverrBit] = 1'b1;
    control_mask[AwValidBit] = 1'b1;
    control_mask[WValidBit] = 1'b1;
    control_mask[BReadyBit] = 1'b1;
    control_mask[ArValidBit] = 1'b1;
    control_mask[RReadyBit] = 1'b1;
    control_mask[IrqBit] = 1'b1;
    aw_mask = 0;
    aw_mask[AxiBase+213+:64] = {64{1'b1}};
    w_mask = 0;
    w_mask[AxiBase+67+:145] = {145{1'b1}};
    ar_mask = 0;
    ar_mask[AxiBase+1+:64] = {64{1'b1}};
    prdata_mask = 0;
    prdata_mask[ApbBase+1+:32] = {32{1'b1}};
  end

  // Name the port of an output bit
  function [8*16-1:0] field;
    input integer index;
    begin
      if (index == IrqBit) field = "irq_o";
      else if (index < ApbBase) field = "axi_req_o";
      else if (index < HvBase) field = "apb_rsp_o";
      else if (index < PulserBase) field = "hv_sel_o";
      else if (index < LaneBase) field = "pulser_o";
      else field = "lane_rsp_o";
    end
  endfunction

  // Read the next cycle of the trace
  task read_cycle;
    begin
      got = $fscanf(fd, "%h %h\n", in_q, expect_q);
      if (got != 2) done = 1'b1;
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("trace=%s", path)) begin
      $display("FAIL: no +trace=");
      $finish;
    end
    if (!$value$plusargs("check_cycles=%d", check_cycles)) check_cycles = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open the trace");
      $finish;
    end
    got = $fscanf(fd, "WIDTHS %d %d\n", in_width, out_width);
    if (got != 2 || in_width != InWidth || out_width != OutWidth) begin
      $display("FAIL: trace widths %0d %0d, replay expects %0d %0d", in_width, out_width, InWidth,
               OutWidth);
      $finish;
    end

    cycle = 0;
    released = -1;
    unknown_cycles = 0;
    mismatch_cycles = 0;
    reset_unknown_cycles = 0;
    reports = 0;
    beats = 0;
    done = 1'b0;

    // Apply the first cycle from the start, then each cycle on the falling
    // edge before the rising edge that samples it. Stop at the end of the
    // trace, or check_cycles after the reset release when it is set.
    read_cycle();
    while (!done && !(check_cycles > 0 && released >= 0 && cycle - released >= check_cycles)) begin
      @(negedge clk);
      if (cycle > 0) read_cycle();
      if (!done) begin
        #(HalfPeriod - 10);
        check_cycle();
        cycle = cycle + 1;
        if (cycle % 50 == 0) begin
          $display("replay: cycle %0d, %0d write beats, %0d mismatching, %0d unknown", cycle,
                   beats, mismatch_cycles, unknown_cycles);
          $fflush();
        end
      end
    end

    $display(
        "replay: %0d cycles replayed, reset released at cycle %0d, %0d cycles compared after it",
        cycle, released, (released < 0) ? 0 : cycle - released);
    $display(
        "replay: %0d write beats compared, %0d cycles mismatching, %0d cycles with an unknown control output after reset, %0d cycles in reset with an unknown control output",
        beats, mismatch_cycles, unknown_cycles, reset_unknown_cycles);
    if (released < 0 || cycle == released) begin
      $display("FAIL: the reset is never released in the trace");
    end else if (check_cycles > 0 && cycle - released < check_cycles) begin
      $display("FAIL: the trace ends %0d cycles after the reset release, before %0d",
               cycle - released, check_cycles);
    end else if (mismatch_cycles != 0 || unknown_cycles != 0) begin
      $display("FAIL");
    end else begin
      $display("PASS");
    end
    $finish;
  end

  // Compare the outputs of one cycle with the RTL run
  task check_cycle;
    begin
      if (in_q[InWidth-1] !== 1'b1) begin
        released = -1;
        if (^(out & control_mask) === 1'bx) reset_unknown_cycles = reset_unknown_cycles + 1;
      end else begin
        if (released < 0) released = cycle;

        // Every control output, and each payload while it is valid
        check_mask = control_mask;
        if (expect_q[AwValidBit]) check_mask = check_mask | aw_mask;
        if (expect_q[WValidBit]) check_mask = check_mask | w_mask;
        if (expect_q[ArValidBit]) check_mask = check_mask | ar_mask;
        if (expect_q[PreadyBit]) check_mask = check_mask | prdata_mask;
        if (expect_q[WValidBit] && in_q[WReadyBit]) beats = beats + 1;

        bad = (out ^ expect_q) & check_mask;
        if (^(out & control_mask) === 1'bx) begin
          unknown_cycles = unknown_cycles + 1;
        end
        if (bad !== {OutWidth{1'b0}}) begin
          mismatch_cycles = mismatch_cycles + 1;
          if (reports < MaxReports) begin
            reports = reports + 1;
            $display("replay: cycle %0d differs from the RTL run", cycle);
            $fflush();
            listed = 0;
            for (bit_index = 0; bit_index < OutWidth; bit_index = bit_index + 1) begin
              if (bad[bit_index] !== 1'b0 && listed < 8) begin
                listed = listed + 1;
                $display("  output bit %0d (%0s): netlist %b, RTL %b", bit_index, field(bit_index),
                         out[bit_index], expect_q[bit_index]);
              end
            end
          end
        end
      end
    end
  endtask

endmodule
