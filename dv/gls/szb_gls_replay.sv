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
  localparam integer CascReqWidth = 34;
  localparam integer CascRspWidth = 1;

  // Input fields, as offsets in the input word, whose first port is the top
  localparam integer SyncBit = 0;
  localparam integer CascOutRspBase = SyncBit + 1;
  localparam integer CascInReqBase = CascOutRspBase + CascRspWidth;
  localparam integer AxiRspBase = CascInReqBase + CascReqWidth;
  localparam integer ApbReqBase = AxiRspBase + AxiRspWidth;
  localparam integer ProbeIdBase = ApbReqBase + ApbReqWidth;
  localparam integer LimitsBase = ProbeIdBase + ProbeIdWidth;
  localparam integer LaneReqBase = LimitsBase + LimitsWidth;
  localparam integer RstBit = LaneReqBase + NumLanes * LaneReqWidth;
  localparam integer InWidth = RstBit + 1;
  localparam integer WReadyBit = AxiRspBase + 144;

  // Output fields, as offsets in the output word
  localparam integer IrqBit = 0;
  localparam integer CascOutReqBase = IrqBit + 1;
  localparam integer CascInRspBase = CascOutReqBase + CascReqWidth;
  localparam integer AxiBase = CascInRspBase + CascRspWidth;
  localparam integer ApbBase = AxiBase + AxiReqWidth;
  localparam integer HvBase = ApbBase + ApbRspWidth;
  localparam integer PulserBase = HvBase + 2;
  localparam integer LaneBase = PulserBase + 2 * NumChannels;
  localparam integer OutWidth = LaneBase + NumLanes;
  localparam integer RReadyBit = AxiBase + 0;
  localparam integer ArValidBit = AxiBase + 65;
  localparam integer BReadyBit = AxiBase + 66;
  localparam integer WValidBit = AxiBase + 212;
  localparam integer AwValidBit = AxiBase + 277;
  localparam integer PreadyBit = ApbBase + 33;
  localparam integer PslverrBit = ApbBase + 0;
  localparam integer CascTreadyBit = CascInRspBase + 0;
  localparam integer CascTvalidBit = CascOutReqBase + 33;

  localparam integer MaxReports = 20;
  localparam integer HeaderBytes = 512;

  reg clk;
  reg [InWidth-1:0] in_q;
  reg [OutWidth-1:0] expect_q;
  wire [OutWidth-1:0] out;

  reg [OutWidth-1:0] control_mask;
  reg [OutWidth-1:0] aw_mask;
  reg [OutWidth-1:0] w_mask;
  reg [OutWidth-1:0] ar_mask;
  reg [OutWidth-1:0] prdata_mask;
  reg [OutWidth-1:0] casc_mask;

  integer fd;
  integer got;
  integer check_cycles;
  integer cycle;
  integer released;
  integer unknown_cycles;
  integer mismatch_cycles;
  integer reset_unknown_cycles;
  integer reports;
  integer unknown_reports;
  integer beats;
  integer casc_beats;
  integer bit_index;
  integer listed;
  integer control_bits;
  reg done;
  reg broken;
  reg [8*512-1:0] path;
  reg [8*HeaderBytes-1:0] header;
  reg [8*HeaderBytes-1:0] expected_inputs;
  reg [8*HeaderBytes-1:0] expected_outputs;
  reg [OutWidth-1:0] check_mask;
  reg [OutWidth-1:0] bad;

  // Reduced top level netlist, every port driven from the trace or compared
  szb_top_reduced u_dut (
      .clk_i         (clk),
      .rst_ni        (in_q[RstBit]),
      .lane_req_i    (in_q[LaneReqBase+:NumLanes*LaneReqWidth]),
      .lane_rsp_o    (out[LaneBase+:NumLanes]),
      .pulser_o      (out[PulserBase+:2*NumChannels]),
      .hv_sel_o      (out[HvBase+:2]),
      .safe_limits_i (in_q[LimitsBase+:LimitsWidth]),
      .probe_id_i    (in_q[ProbeIdBase+:ProbeIdWidth]),
      .apb_req_i     (in_q[ApbReqBase+:ApbReqWidth]),
      .apb_rsp_o     (out[ApbBase+:ApbRspWidth]),
      .axi_req_o     (out[AxiBase+:AxiReqWidth]),
      .axi_rsp_i     (in_q[AxiRspBase+:AxiRspWidth]),
      .casc_in_req_i (in_q[CascInReqBase+:CascReqWidth]),
      .casc_in_rsp_o (out[CascInRspBase+:CascRspWidth]),
      .casc_out_req_o(out[CascOutReqBase+:CascReqWidth]),
      .casc_out_rsp_i(in_q[CascOutRspBase+:CascRspWidth]),
      .sync_i        (in_q[SyncBit]),
      .irq_o         (out[IrqBit])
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
    control_mask[CascTreadyBit] = 1'b1;
    control_mask[CascTvalidBit] = 1'b1;
    control_mask[IrqBit] = 1'b1;
    aw_mask = 0;
    aw_mask[AxiBase+213+:64] = {64{1'b1}};
    w_mask = 0;
    w_mask[AxiBase+67+:145] = {145{1'b1}};
    ar_mask = 0;
    ar_mask[AxiBase+1+:64] = {64{1'b1}};
    prdata_mask = 0;
    prdata_mask[ApbBase+1+:32] = {32{1'b1}};
    casc_mask = 0;
    casc_mask[CascOutReqBase+:33] = {33{1'b1}};
    control_bits = 0;
    for (bit_index = 0; bit_index < OutWidth; bit_index = bit_index + 1) begin
      control_bits = control_bits + control_mask[bit_index];
    end
  end

  // Name the port of an output bit
  function [8*16-1:0] field;
    input integer index;
    begin
      if (index == IrqBit) field = "irq_o";
      else if (index < CascInRspBase) field = "casc_out_req_o";
      else if (index < AxiBase) field = "casc_in_rsp_o";
      else if (index < ApbBase) field = "axi_req_o";
      else if (index < HvBase) field = "apb_rsp_o";
      else if (index < PulserBase) field = "hv_sel_o";
      else if (index < LaneBase) field = "pulser_o";
      else field = "lane_rsp_o";
    end
  endfunction

  // Read the next cycle of the trace. The end of the file ends the replay,
  // and a line that does not hold two known words fails it.
  task read_cycle;
    begin
      got = $fscanf(fd, "%h %h\n", in_q, expect_q);
      if (got == -1) begin
        done = 1'b1;
      end else if (got != 2 || ^in_q === 1'bx || ^expect_q === 1'bx) begin
        $display("FAIL: line %0d of the trace does not hold two known hexadecimal words",
                 cycle + 3);
        broken = 1'b1;
        done   = 1'b1;
      end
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

    // The trace must name the ports of the netlist in the order of the words
    $sformat(
        expected_inputs,
        "INPUTS rst_ni:1 lane_req_i:%0d safe_limits_i:%0d probe_id_i:%0d apb_req_i:%0d axi_rsp_i:%0d casc_in_req_i:%0d casc_out_rsp_i:%0d sync_i:1\n",
        NumLanes * LaneReqWidth, LimitsWidth, ProbeIdWidth, ApbReqWidth, AxiRspWidth, CascReqWidth,
        CascRspWidth);
    $sformat(
        expected_outputs,
        "OUTPUTS lane_rsp_o:%0d pulser_o:%0d hv_sel_o:2 apb_rsp_o:%0d axi_req_o:%0d casc_in_rsp_o:%0d casc_out_req_o:%0d irq_o:1\n",
        NumLanes, 2 * NumChannels, ApbRspWidth, AxiReqWidth, CascRspWidth, CascReqWidth);
    header = 0;
    got = $fgets(header, fd);
    if (header != expected_inputs) begin
      $display("FAIL: the trace inputs are\n  %0s  and the replay drives\n  %0s", header,
               expected_inputs);
      $finish;
    end
    header = 0;
    got = $fgets(header, fd);
    if (header != expected_outputs) begin
      $display("FAIL: the trace outputs are\n  %0s  and the replay compares\n  %0s", header,
               expected_outputs);
      $finish;
    end
    $display("replay: %0d input bits driven, %0d output bits compared, %0d of them control outputs",
             InWidth, OutWidth, control_bits);

    cycle = 0;
    released = -1;
    unknown_cycles = 0;
    mismatch_cycles = 0;
    reset_unknown_cycles = 0;
    reports = 0;
    unknown_reports = 0;
    beats = 0;
    casc_beats = 0;
    done = 1'b0;
    broken = 1'b0;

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
        "replay: %0d write beats and %0d cascade beats compared, %0d cycles mismatching, %0d cycles with an unknown control output after reset, %0d cycles in reset with an unknown control output",
        beats, casc_beats, mismatch_cycles, unknown_cycles, reset_unknown_cycles);
    if (broken) begin
      $display("FAIL: the trace could not be read to its end");
    end else if (released < 0 || cycle == released) begin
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
      if (in_q[RstBit] !== 1'b1) begin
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
        if (expect_q[CascTvalidBit]) check_mask = check_mask | casc_mask;
        if (expect_q[WValidBit] && in_q[WReadyBit]) beats = beats + 1;
        if (expect_q[CascTvalidBit]) casc_beats = casc_beats + 1;

        bad = (out ^ expect_q) & check_mask;
        if (^(out & control_mask) === 1'bx) begin
          unknown_cycles = unknown_cycles + 1;
          if (unknown_reports < MaxReports) begin
            unknown_reports = unknown_reports + 1;
            listed = 0;
            for (bit_index = 0; bit_index < OutWidth; bit_index = bit_index + 1) begin
              if (control_mask[bit_index] && out[bit_index] !== 1'b0 && out[bit_index] !== 1'b1
                  && listed < 8) begin
                listed = listed + 1;
                $display("replay: cycle %0d, control output bit %0d (%0s) unknown", cycle,
                         bit_index, field(bit_index));
              end
            end
          end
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
