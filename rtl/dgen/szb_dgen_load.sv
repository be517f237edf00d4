// Profile words of the delay generator

module szb_dgen_load #(
    parameter int unsigned NumBeams  = 4,
    parameter int unsigned NumElems  = 128,
    parameter int unsigned FnumWidth = 8
) (
    input  logic                                                                      clk_i,
    input  logic                                                                      rst_ni,
    input  szb_pkg::szb_load_t                                                        load_i,
    output logic               [                      15:0]                           speed_o,
    output logic               [             FnumWidth-1:0]                           fnum_o,
    output logic               [   szb_pkg::DepthWidth-1:0]                           start_o,
    output logic               [   szb_pkg::DepthWidth-1:0]                           count_o,
    output logic               [                      15:0]                           latency_o,
    output logic               [              NumBeams-1:0][                    15:0] origin_x_o,
    output logic               [              NumBeams-1:0][                    15:0] origin_z_o,
    output logic               [              NumBeams-1:0][                    15:0] angle_o,
    output logic               [              NumBeams-1:0][                    23:0] offset_o,
    output logic               [              NumElems-1:0]                           enable_o,
    output logic               [szb_pkg::WindowEntries-1:0][szb_pkg::WeightWidth-1:0] window_o,
    output szb_pkg::szb_wave_e                                                        wave_kind_o,
    output logic               [                      15:0]                           wave_angle_o,
    output logic               [                      15:0]                           source_x_o,
    output logic               [                      15:0]                           source_z_o,
    output logic               [                      23:0]                           wave_offset_o
);

  import szb_pkg::*;

  logic      [             15:0]                  speed_q;
  logic      [    FnumWidth-1:0]                  fnum_q;
  logic      [   DepthWidth-1:0]                  start_q;
  logic      [   DepthWidth-1:0]                  count_q;
  logic      [             15:0]                  latency_q;
  logic      [     NumBeams-1:0][           15:0] origin_x_q;
  logic      [     NumBeams-1:0][           15:0] origin_z_q;
  logic      [     NumBeams-1:0][           15:0] angle_q;
  logic      [     NumBeams-1:0][           23:0] offset_q;
  logic      [     NumElems-1:0]                  enable_q;
  logic      [WindowEntries-1:0][WeightWidth-1:0] window_q;
  szb_wave_e                                      wave_kind_q;
  logic      [             15:0]                  wave_angle_q;
  logic      [             15:0]                  source_x_q;
  logic      [             15:0]                  source_z_q;
  logic      [             23:0]                  wave_offset_q;

  logic                                           profile_hit;
  logic                                           wave_hit;
  logic      [LoadAddrWidth-1:0]                  profile_word;
  logic                                           window_hit;

  assign profile_hit = load_i.valid && load_i.addr >= LoadAddrWidth'(LoadRxBase);
  assign profile_word = load_i.addr - LoadAddrWidth'(LoadRxBase);
  assign wave_hit     = load_i.valid && load_i.addr >= LoadAddrWidth'(LoadTxBase + TxWordKind)
                        && load_i.addr <= LoadAddrWidth'(LoadTxBase + TxWordOffset);
  assign window_hit   = load_i.valid && load_i.addr >= LoadAddrWidth'(ImgWindowBase)
                        && load_i.addr < LoadAddrWidth'(ImgWindowBase + WindowEntries / 2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      speed_q       <= '0;
      fnum_q        <= '0;
      start_q       <= '0;
      count_q       <= '0;
      latency_q     <= '0;
      origin_x_q    <= '0;
      origin_z_q    <= '0;
      angle_q       <= '0;
      offset_q      <= '0;
      enable_q      <= '0;
      window_q      <= '0;
      wave_kind_q   <= WaveFocused;
      wave_angle_q  <= '0;
      source_x_q    <= '0;
      source_z_q    <= '0;
      wave_offset_q <= '0;
    end else begin
      if (profile_hit) begin
        if (profile_word == LoadAddrWidth'(RxWordSpeed)) begin
          speed_q <= load_i.data[15:0];
          fnum_q  <= load_i.data[23:16];
        end
        if (profile_word == LoadAddrWidth'(RxWordDepth)) begin
          start_q <= load_i.data[15:0];
          count_q <= load_i.data[31:16];
        end
        if (profile_word == LoadAddrWidth'(RxWordLatency)) begin
          latency_q <= load_i.data[15:0];
        end
        for (int b = 0; b < NumBeams; b++) begin
          if (profile_word == LoadAddrWidth'(RxWordBeam + RxWordsPerBeam * b)) begin
            origin_x_q[b] <= load_i.data[15:0];
            origin_z_q[b] <= load_i.data[31:16];
          end
          if (profile_word == LoadAddrWidth'(RxWordBeam + RxWordsPerBeam * b + 1)) begin
            angle_q[b] <= load_i.data[15:0];
          end
          if (profile_word == LoadAddrWidth'(RxWordBeam + RxWordsPerBeam * b + 2)) begin
            offset_q[b] <= load_i.data[23:0];
          end
        end
        for (int w = 0; w < (NumElems + 31) / 32; w++) begin
          if (profile_word == LoadAddrWidth'(RxWordAperture + w)) begin
            for (int i = 0; i < 32; i++) begin
              if (32 * w + i < NumElems) begin
                enable_q[32*w+i] <= load_i.data[i];
              end
            end
          end
        end
      end
      if (wave_hit) begin
        if (load_i.addr == LoadAddrWidth'(LoadTxBase + TxWordKind)) begin
          wave_kind_q <= szb_wave_e'(load_i.data[1:0]);
        end
        if (load_i.addr == LoadAddrWidth'(LoadTxBase + TxWordAngle)) begin
          wave_angle_q <= load_i.data[15:0];
        end
        if (load_i.addr == LoadAddrWidth'(LoadTxBase + TxWordSource)) begin
          source_x_q <= load_i.data[15:0];
          source_z_q <= load_i.data[31:16];
        end
        if (load_i.addr == LoadAddrWidth'(LoadTxBase + TxWordOffset)) begin
          wave_offset_q <= load_i.data[23:0];
        end
      end
      if (window_hit) begin
        for (int w = 0; w < WindowEntries / 2; w++) begin
          if (load_i.addr == LoadAddrWidth'(ImgWindowBase + w)) begin
            window_q[2*w]   <= load_i.data[15:0];
            window_q[2*w+1] <= load_i.data[31:16];
          end
        end
      end
    end
  end

  assign speed_o       = speed_q;
  assign fnum_o        = fnum_q;
  assign start_o       = start_q;
  assign count_o       = count_q;
  assign latency_o     = latency_q;
  assign origin_x_o    = origin_x_q;
  assign origin_z_o    = origin_z_q;
  assign angle_o       = angle_q;
  assign offset_o      = offset_q;
  assign enable_o      = enable_q;
  assign window_o      = window_q;
  assign wave_kind_o   = wave_kind_q;
  assign wave_angle_o  = wave_angle_q;
  assign source_x_o    = source_x_q;
  assign source_z_o    = source_z_q;
  assign wave_offset_o = wave_offset_q;

`ifndef SYNTHESIS
  // Assertions sample the asynchronous reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  // The validator rejects wave kind 3, so a loaded image never carries it
  property p_wave_kind;
    @(posedge clk_i) disable iff (!rst_ni)
      load_i.valid && load_i.addr == LoadAddrWidth'(LoadTxBase + TxWordKind)
      |-> load_i.data[1:0] != 2'd3;
  endproperty
  a_wave_kind :
  assert property (p_wave_kind);
`endif

endmodule
