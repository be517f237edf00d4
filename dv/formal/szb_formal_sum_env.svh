// Summation proof environment

  // Configuration sized by the including harness's NumBeams and NumSlices
  localparam szb_cfg_t Cfg = '{
      NumChannels: 8 * NumSlices,
      NumLanes: 2,
      NumBeams: NumBeams,
      RingDepth: 1024,
      NumTxProfiles: 16,
      NumRxProfiles: 16,
      ImageWords: 4096,
      ListDepth: 16,
      AxiAddrWidth: 40,
      AxiDataWidth: 128,
      AxiIdWidth: 4,
      OutBufBeats: 16,
      ApbAddrWidth: 18,
      AccDepth: 16
  };
  localparam int unsigned GapWidth = $clog2(SlotsPerFrame);

  // Start in reset, for the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb assume (rst_ni == started_q);

  // Frame the partials and the load
  // A partial comes at most once per frame and never while the firing's profile loads, and
  // the load bus streams only between the firing and load_done (Internal interfaces, Firing
  // and load bus).
  logic loading_q;
  logic [GapWidth-1:0] gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loading_q <= 1'b0;
      gap_q     <= '0;
    end else begin
      if (firing_i.valid) begin
        loading_q <= 1'b1;
      end else if (load_done_i) begin
        loading_q <= 1'b0;
      end
      if (part_valid_i) begin
        gap_q <= GapWidth'(SlotsPerFrame - 1);
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (part_valid_i) assume (gap_q == '0 && !loading_q && !firing_i.valid);
      if (load_i.valid || load_done_i) assume (loading_q && !firing_i.valid);
    end
  end
