// Burst limit proof harness

module szb_burst_limit_formal
  import szb_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input szb_safe_limits_t            limits_i,
    input logic             [3:0][1:0] code_i,
    input logic             [1:0]      hv_i,
    input logic                        firing_start_i,
    input logic                        holdoff_i,
    input logic                        enable_i,
    input logic                        kick_i,
    input logic                        clear_i
);

  // Four channels are enough: every check is per channel or global
  localparam szb_cfg_t Cfg = '{
      NumChannels: 4,
      NumLanes: 1,
      NumBeams: 1,
      RingDepth: 1024,
      NumTxProfiles: 1,
      NumRxProfiles: 1,
      ImageWords: 1024,
      ListDepth: 16,
      AxiAddrWidth: 40,
      AxiDataWidth: 128,
      AxiIdWidth: 4,
      OutBufBeats: 16,
      ApbAddrWidth: 18,
      AccDepth:     16
  };

  // The burst check and its output count, a_burst_limit_formal and
  // a_burst_count_formal, are in szb_safe. The outputs are observed there.
  szb_safe_formal_env #(
      .Cfg(Cfg)
  ) u_env (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .limits_i      (limits_i),
      .code_i        (code_i),
      .hv_i          (hv_i),
      .firing_start_i(firing_start_i),
      .holdoff_i     (holdoff_i),
      .enable_i      (enable_i),
      .kick_i        (kick_i),
      .clear_i       (clear_i),
      .pulser_o      (),
      .hv_sel_o      (),
      .fault_o       ()
  );

endmodule
