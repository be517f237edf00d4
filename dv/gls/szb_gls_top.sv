// Reduced netlist in place of the top level

module szb_top
  import szb_pkg::*;
#(
    parameter szb_cfg_t Cfg = SzbCfgReduced
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  szb_axis_req_t    [   Cfg.NumLanes-1:0]      lane_req_i,
    output szb_axis_rsp_t    [   Cfg.NumLanes-1:0]      lane_rsp_o,
    output logic             [Cfg.NumChannels-1:0][1:0] pulser_o,
    output logic             [                1:0]      hv_sel_o,
    input  szb_safe_limits_t                            safe_limits_i,
    input  logic             [   ProbeIdWidth-1:0]      probe_id_i,
    input  szb_apb_req_t                                apb_req_i,
    output szb_apb_rsp_t                                apb_rsp_o,
    output szb_axi_req_t                                axi_req_o,
    input  szb_axi_rsp_t                                axi_rsp_i,
    input  szb_casc_req_t                               casc_in_req_i,
    output szb_casc_rsp_t                               casc_in_rsp_o,
    output szb_casc_req_t                               casc_out_req_o,
    input  szb_casc_rsp_t                               casc_out_rsp_i,
    input  logic                                        sync_i,
    output logic                                        irq_o
);

  // Transmit codes of the RTL, which some testbench tasks force. The netlist
  // has no such nets, so a force lands here and is reported instead of
  // passing without effect.
  logic [Cfg.NumChannels-1:0][1:0] tx_code;
  logic [1:0] tx_hv;

  assign tx_code = '0;
  assign tx_hv   = '0;

  szb_top_reduced u_netlist (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lane_req_i    (lane_req_i),
      .lane_rsp_o    (lane_rsp_o),
      .pulser_o      (pulser_o),
      .hv_sel_o      (hv_sel_o),
      .safe_limits_i (safe_limits_i),
      .probe_id_i    (probe_id_i),
      .apb_req_i     (apb_req_i),
      .apb_rsp_o     (apb_rsp_o),
      .axi_req_o     (axi_req_o),
      .axi_rsp_i     (axi_rsp_i),
      .casc_in_req_i (casc_in_req_i),
      .casc_in_rsp_o (casc_in_rsp_o),
      .casc_out_req_o(casc_out_req_o),
      .casc_out_rsp_i(casc_out_rsp_i),
      .sync_i        (sync_i),
      .irq_o         (irq_o)
  );

  // Compare the ports with the recording of the RTL run, when the run folder
  // holds one. Both runs start from the same inputs and seed, so they stay in
  // step cycle by cycle while the netlist matches the RTL.
  localparam int unsigned HalfPeriod = 1175;
  localparam int unsigned MaxReports = 20;

  typedef struct packed {
    logic                             rst_n;
    szb_axis_req_t [Cfg.NumLanes-1:0] lane_req;
    szb_safe_limits_t                 safe_limits;
    logic [ProbeIdWidth-1:0]          probe_id;
    szb_apb_req_t                     apb_req;
    szb_axi_rsp_t                     axi_rsp;
    szb_casc_req_t                    casc_in_req;
    szb_casc_rsp_t                    casc_out_rsp;
    logic                             sync;
  } inputs_t;

  typedef struct packed {
    szb_axis_rsp_t [Cfg.NumLanes-1:0] lane_rsp;
    logic [Cfg.NumChannels-1:0][1:0]  pulser;
    logic [1:0]                       hv_sel;
    szb_apb_rsp_t                     apb_rsp;
    szb_axi_req_t                     axi_req;
    szb_casc_rsp_t                    casc_in_rsp;
    szb_casc_req_t                    casc_out_req;
    logic                             irq;
  } outputs_t;

  inputs_t inputs;
  outputs_t outputs;
  inputs_t recorded_inputs;
  outputs_t recorded_outputs;
  int trace_fd;
  longint unsigned compared_cycles;
  longint unsigned differing_cycles;
  longint unsigned input_cycles;
  longint unsigned extra_cycles;
  bit trace_done;
  bit trace_broken;

  assign inputs = {
    rst_ni,
    lane_req_i,
    safe_limits_i,
    probe_id_i,
    apb_req_i,
    axi_rsp_i,
    casc_in_req_i,
    casc_out_rsp_i,
    sync_i
  };
  assign outputs = {
    lane_rsp_o, pulser_o, hv_sel_o, apb_rsp_o, axi_req_o, casc_in_rsp_o, casc_out_req_o, irq_o
  };

  // Every control output, and each payload while the recording shows it valid
  function automatic outputs_t compare_mask(input outputs_t recorded);
    outputs_t mask;
    mask = '0;
    mask.lane_rsp = '1;
    mask.pulser = '1;
    mask.hv_sel = '1;
    mask.apb_rsp.pready = 1'b1;
    mask.apb_rsp.pslverr = 1'b1;
    mask.axi_req.aw_valid = 1'b1;
    mask.axi_req.w_valid = 1'b1;
    mask.axi_req.b_ready = 1'b1;
    mask.axi_req.ar_valid = 1'b1;
    mask.axi_req.r_ready = 1'b1;
    mask.casc_in_rsp.tready = 1'b1;
    mask.casc_out_req.tvalid = 1'b1;
    mask.irq = 1'b1;
    if (recorded.axi_req.aw_valid) mask.axi_req.aw = '1;
    if (recorded.axi_req.w_valid) mask.axi_req.w = '1;
    if (recorded.axi_req.ar_valid) mask.axi_req.ar = '1;
    if (recorded.apb_rsp.pready) mask.apb_rsp.prdata = '1;
    if (recorded.casc_out_req.tvalid) begin
      mask.casc_out_req.tdata = '1;
      mask.casc_out_req.tlast = 1'b1;
    end
    return mask;
  endfunction

  // Name the ports of a difference
  function automatic string differing_ports(input outputs_t difference);
    string names;
    names = "";
    if (difference.lane_rsp != '0) names = {names, " lane_rsp_o"};
    if (difference.pulser != '0) names = {names, " pulser_o"};
    if (difference.hv_sel != '0) names = {names, " hv_sel_o"};
    if (difference.apb_rsp != '0) names = {names, " apb_rsp_o"};
    if (difference.axi_req != '0) names = {names, " axi_req_o"};
    if (difference.casc_in_rsp != '0) names = {names, " casc_in_rsp_o"};
    if (difference.casc_out_req != '0) names = {names, " casc_out_req_o"};
    if (difference.irq != '0) names = {names, " irq_o"};
    return names;
  endfunction

  // Open the recording and check that it names these ports
  initial begin
    string run_dir;
    string path;
    string header;
    string expected;
    trace_fd = 0;
    compared_cycles = 0;
    differing_cycles = 0;
    input_cycles = 0;
    extra_cycles = 0;
    trace_done = 1'b0;
    trace_broken = 1'b0;
    if (!$value$plusargs("run_dir=%s", run_dir)) run_dir = ".";
    path = {run_dir, "/gls_trace.txt"};
    trace_fd = $fopen(path, "r");
    if (trace_fd == 0) begin
      $display("gls_top: no recording of the RTL run at %s, so the ports are not compared", path);
    end else begin
      expected = $sformatf(
          "INPUTS rst_ni:1 lane_req_i:%0d safe_limits_i:%0d probe_id_i:%0d apb_req_i:%0d axi_rsp_i:%0d casc_in_req_i:%0d casc_out_rsp_i:%0d sync_i:1\n",
          $bits(
              lane_req_i
          ),
          $bits(
              safe_limits_i
          ),
          $bits(
              probe_id_i
          ),
          $bits(
              apb_req_i
          ),
          $bits(
              axi_rsp_i
          ),
          $bits(
              casc_in_req_i
          ),
          $bits(
              casc_out_rsp_i
          )
      );
      void'($fgets(header, trace_fd));
      if (header != expected) begin
        $display("gls_top: the recording names the inputs %s", header);
        trace_broken = 1'b1;
      end
      expected = $sformatf(
          "OUTPUTS lane_rsp_o:%0d pulser_o:%0d hv_sel_o:%0d apb_rsp_o:%0d axi_req_o:%0d casc_in_rsp_o:%0d casc_out_req_o:%0d irq_o:1\n",
          $bits(
              lane_rsp_o
          ),
          $bits(
              pulser_o
          ),
          $bits(
              hv_sel_o
          ),
          $bits(
              apb_rsp_o
          ),
          $bits(
              axi_req_o
          ),
          $bits(
              casc_in_rsp_o
          ),
          $bits(
              casc_out_req_o
          )
      );
      void'($fgets(header, trace_fd));
      if (header != expected) begin
        $display("gls_top: the recording names the outputs %s", header);
        trace_broken = 1'b1;
      end
      if (trace_broken) trace_done = 1'b1;
    end
  end

  // Compare one cycle at the moment the recorder sampled it
  always @(negedge clk_i) begin
    if (trace_fd != 0) begin
      #(HalfPeriod - 10);
      if (trace_done) begin
        extra_cycles++;
      end else if ($fscanf(trace_fd, "%h %h\n", recorded_inputs, recorded_outputs) != 2) begin
        if (!$feof(trace_fd)) begin
          $display("gls_top: line %0d of the recording cannot be read", compared_cycles + 3);
          trace_broken = 1'b1;
        end
        trace_done = 1'b1;
        extra_cycles++;
      end else begin
        compared_cycles++;
        if (inputs != recorded_inputs) input_cycles++;
        if (((outputs ^ recorded_outputs) & compare_mask(recorded_outputs)) != '0) begin
          differing_cycles++;
          if (differing_cycles <= MaxReports) begin
            $display("gls_top: cycle %0d, the outputs%s differ from the RTL run", compared_cycles,
                     differing_ports((outputs ^ recorded_outputs) & compare_mask(recorded_outputs)
                     ));
          end
        end
      end
    end
  end

  // Sum up the comparison for the gate-level script
  final begin
    if (trace_fd != 0) begin
      if (!trace_done && $fscanf(trace_fd, "%h %h\n", recorded_inputs, recorded_outputs) == 2) begin
        extra_cycles++;
        $display("gls_top: the run ended before the recording");
        trace_broken = 1'b1;
      end
      $display(
          "gls_top: %0d cycles compared with the RTL run, %0d with differing outputs, %0d with differing inputs, %0d past its end, recording %0s",
          compared_cycles, differing_cycles, input_cycles, extra_cycles,
          trace_broken ? "broken" : "read whole");
      $fclose(trace_fd);
    end
  end

  // Refuse a build other than the reduced one
  initial begin
    if (Cfg != SzbCfgReduced) $fatal(1, "the netlist is the reduced build");
  end

  // Report a force on the transmit codes
  always @(posedge clk_i) begin
    if (tx_code != '0 || tx_hv != '0) begin
      $error("the testbench forced tx_code or tx_hv, which the netlist does not have");
    end
  end

endmodule
