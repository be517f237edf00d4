// Pulser clamp proof harness

module szb_pulser_clamp_formal
  import szb_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input szb_time_t                   time_i,
    input szb_firing_t                 firing_i,
    input szb_load_t                   load_i,
    input szb_safe_limits_t            limits_i,
    input logic                        holdoff_i,
    input logic                        enable_i,
    input logic                        kick_i,
    input logic                        clear_i
);

  // One channel group of eight, the smallest that txbf builds
  localparam szb_cfg_t Cfg = '{
      NumChannels: 8,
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
  localparam int unsigned NumChannels = Cfg.NumChannels;

  logic [NumChannels-1:0][1:0] tx_code;
  logic [1:0] tx_hv;
  logic [NumChannels-1:0][1:0] pulser;
  logic [1:0] hv_sel;
  logic fault;

  // Transmit path and limiter, connected as in szb_top
  szb_txbf #(
      .Cfg(Cfg)
  ) u_txbf (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .time_i  (time_i),
      .firing_i(firing_i),
      .load_i  (load_i),
      .code_o  (tx_code),
      .hv_o    (tx_hv)
  );

  szb_safe_formal_env #(
      .Cfg(Cfg)
  ) u_env (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .limits_i      (limits_i),
      .code_i        (tx_code),
      .hv_i          (tx_hv),
      .firing_start_i(firing_i.valid),
      .holdoff_i     (holdoff_i),
      .enable_i      (enable_i),
      .kick_i        (kick_i),
      .clear_i       (clear_i),
      .pulser_o      (pulser),
      .hv_sel_o      (hv_sel),
      .fault_o       (fault)
  );

  // Remember the holdoff of the cycle that decided the registered outputs
  logic holdoff_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holdoff_q <= 1'b0;
    end else begin
      holdoff_q <= holdoff_i;
    end
  end

  // No pulser output is nonzero while a fault is latched or transmit is held off
  a_clamp_under_fault :
  assert property (@(posedge clk_i) !rst_ni || !fault || (pulser == '0 && hv_sel == '0));

  a_clamp_under_holdoff :
  assert property (@(posedge clk_i) !rst_ni || !holdoff_q || (pulser == '0 && hv_sel == '0));

  // Reach a holdoff and a fault while the transmit path is in mid-burst
  c_holdoff_in_burst :
  cover property (@(posedge clk_i) rst_ni && holdoff_i && pulser != '0);

  c_fault_in_burst :
  cover property (@(posedge clk_i) rst_ni && fault && tx_code != '0);

endmodule
