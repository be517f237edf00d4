// Profile validator

module szb_valid #(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   start_i,
    input  logic                                                   group_swap_i,
    input  logic                      [                       7:0] probe_id_i,
    input  szb_pkg::szb_safe_limits_t                              safe_limits_i,
    input  logic                      [                      23:0] duty_used_i,
    output logic                                                   img_req_o,
    output logic                      [$clog2(Cfg.ImageWords)-1:0] img_addr_o,
    input  logic                      [                      31:0] img_rdata_i,
    output logic                                                   list_req_o,
    output logic                      [                      11:0] list_index_o,
    input  logic                      [                      63:0] list_rdata_i,
    output logic                                                   busy_o,
    output logic                                                   done_o,
    output szb_pkg::szb_val_code_e                                 code_o,
    output logic                                                   swap_ok_o
);

  import szb_pkg::*;
  import szb_valid_pkg::*;

  localparam int unsigned AddrWidth = $clog2(Cfg.ImageWords);
  localparam int unsigned UsedWords = image_used_words(Cfg);
  localparam int unsigned RxBase = rx_base(Cfg);
  localparam int unsigned NumElems = Cfg.NumChannels;
  localparam int unsigned ElemWidth = $clog2(NumElems);
  localparam int unsigned MapWords = NumElems / 4;
  localparam int unsigned MaskWords = (NumElems + 31) / 32;
  localparam int unsigned MaskBits = 32 * MaskWords;
  localparam int unsigned MaskIndexWidth = $clog2(MaskBits);
  localparam int unsigned TxWidth = $clog2(Cfg.NumTxProfiles);
  localparam int unsigned RxWidth = $clog2(Cfg.NumRxProfiles);
  localparam int unsigned BeamWidth = (Cfg.NumBeams > 1) ? $clog2(Cfg.NumBeams) : 1;
  localparam int unsigned HeadWords = RxWordAperture + MaskWords;
  localparam int unsigned OffsetWidth = 14;
  localparam int unsigned WalkWidth = 7;
  localparam int unsigned BurstWidth = 20;
  localparam int unsigned DelayWords = NumElems / 2;
  localparam int unsigned TxTailWords = TxWordOffset + 1 - TxWordWave;
  localparam int unsigned TxReadWords = MaskWords + DelayWords + TxTailWords;

  typedef enum logic [3:0] {
    StIdle,
    StScan,
    StScanWait,
    StMap,
    StTx,
    StRxSelect,
    StRxHead,
    StRxLaunch,
    StRxCompute,
    StRxStream,
    StRxDrain,
    StFinish
  } state_e;

  typedef enum logic [2:0] {
    ReadScan,
    ReadMap,
    ReadTx,
    ReadHead,
    ReadPosition
  } read_e;

  // Image read: request register, bank RAM, word register
  typedef struct packed {
    logic                   valid;
    read_e                  kind;
    logic [OffsetWidth-1:0] offset;
    logic [BeamWidth-1:0]   beam;
    logic [TxWidth-1:0]     tx;
    logic                   in_aperture;
  } read_t;

  state_e                             state_q;
  logic                               clear;
  logic                               clear_q;
  logic                               busy_q;
  szb_safe_limits_t                   limits_q;

  // Image read pipeline
  read_t                              issue_read;
  logic             [  AddrWidth-1:0] issue_addr;
  read_t            [ReadLatency-1:0] read_q;
  logic             [  AddrWidth-1:0] read_addr_q;
  logic             [           31:0] word_q;
  read_t                              word_read;
  logic                               reads_ahead;
  logic                               reads_pending;
  logic                               tx_reads_pending;

  // Walk counters
  logic             [  AddrWidth-1:0] scan_addr_q;
  logic             [  WalkWidth-1:0] word_count_q;
  logic             [    TxWidth-1:0] tx_index_q;
  logic             [    RxWidth-1:0] rx_index_q;
  logic             [  ElemWidth-1:0] elem_q;
  logic             [  BeamWidth-1:0] beam_q;

  // Header, mask and map, and the copies that other parts read
  logic             [           31:0] magic;
  logic             [            7:0] probe;
  logic             [            7:0] tx_count;
  logic             [            7:0] rx_count;
  logic             [           12:0] length;
  logic             [           31:0] image_crc_word;
  logic             [           31:0] list_crc_word;
  logic                               list_start;
  logic             [   MaskBits-1:0] elem_ok;
  logic                               map_bad;
  logic             [            7:0] tx_count_q;
  logic             [            7:0] rx_count_q;
  logic             [           12:0] length_q;
  logic                               list_start_q;
  logic             [   MaskBits-1:0] elem_ok_q;

  assign clear = start_i && state_q == StIdle;
  assign word_read = read_q[ReadLatency-1];

  // Take the start, the limits and the header copies into registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q      <= 1'b0;
      limits_q     <= '0;
      tx_count_q   <= '0;
      rx_count_q   <= '0;
      length_q     <= '0;
      list_start_q <= 1'b0;
      elem_ok_q    <= '0;
    end else begin
      clear_q      <= clear;
      limits_q     <= safe_limits_i;
      tx_count_q   <= tx_count;
      rx_count_q   <= rx_count;
      length_q     <= length;
      list_start_q <= list_start;
      elem_ok_q    <= elem_ok;
    end
  end

  szb_valid_head #(
      .Cfg(Cfg)
  ) u_head (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_q),
      .scan_valid_i    (word_read.valid && word_read.kind == ReadScan),
      .map_valid_i     (word_read.valid && word_read.kind == ReadMap),
      .offset_i        (word_read.offset),
      .word_i          (word_q),
      .magic_o         (magic),
      .probe_o         (probe),
      .tx_count_o      (tx_count),
      .rx_count_o      (rx_count),
      .length_o        (length),
      .image_crc_word_o(image_crc_word),
      .list_crc_word_o (list_crc_word),
      .list_start_o    (list_start),
      .elem_ok_o       (elem_ok),
      .map_bad_o       (map_bad)
  );

  // Walk control
  logic                               last_word;
  logic                               work_done;

  // Failed checks
  logic                               masked_q;
  logic                               ring_bad_q;

  // List port: request register, bank RAM, entry register
  logic                               list_req_q;
  logic [                 11:0]       list_index_q;
  logic                               list_ram_q;
  logic [                 63:0]       list_word_q;

  // List pass
  logic                               pass_list_req;
  logic [                 11:0]       pass_list_index;
  logic                               list_busy;
  logic [                 31:0]       list_crc;
  logic                               list_format_bad;
  logic [Cfg.NumTxProfiles-1:0]       used_tx;
  logic [Cfg.NumRxProfiles-1:0]       used_rx;
  logic [Cfg.NumTxProfiles-1:0][19:0] list_tx_pri;
  logic [Cfg.NumTxProfiles-1:0][19:0] tx_pri_q;
  logic                               list_group_bad;
  logic                               row_re_q;
  logic                               row_valid_q;
  logic [                  2:0]       row_beams;
  logic [                 19:0]       row_pri;
  logic                               row_grouped;
  logic [Cfg.NumTxProfiles-1:0]       row_pairs;
  logic [                  2:0]       beam_count_q;
  logic [                 19:0]       pri_min_q;
  logic                               grouped_q;
  logic [Cfg.NumTxProfiles-1:0]       pairs_q;

  szb_valid_list #(
      .Cfg(Cfg)
  ) u_list (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (list_start_q),
      .length_i     (length_q),
      .tx_count_i   (tx_count_q),
      .rx_count_i   (rx_count_q),
      .list_req_o   (pass_list_req),
      .list_index_o (pass_list_index),
      .list_rdata_i (list_word_q),
      .busy_o       (list_busy),
      .crc_o        (list_crc),
      .format_bad_o (list_format_bad),
      .used_tx_o    (used_tx),
      .used_rx_o    (used_rx),
      .tx_pri_o     (list_tx_pri),
      .group_bad_o  (list_group_bad),
      .row_re_i     (row_re_q),
      .row_index_i  (rx_index_q),
      .row_beams_o  (row_beams),
      .row_pri_o    (row_pri),
      .row_grouped_o(row_grouped),
      .row_pairs_o  (row_pairs)
  );

  // Read the row of a used receive profile as it is selected, and hold it for the profile
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_re_q     <= 1'b0;
      row_valid_q  <= 1'b0;
      beam_count_q <= '0;
      pri_min_q    <= '0;
      grouped_q    <= 1'b0;
      pairs_q      <= '0;
      tx_pri_q     <= '0;
    end else begin
      row_re_q    <= state_q == StRxSelect && used_rx[rx_index_q];
      row_valid_q <= row_re_q;
      if (row_valid_q) begin
        beam_count_q <= row_beams;
        pri_min_q    <= row_pri;
        grouped_q    <= row_grouped;
        pairs_q      <= row_pairs;
      end
      tx_pri_q <= list_tx_pri;
    end
  end

  // Image CRC with words 4 and 5 taken as zero
  logic        image_crc_valid;
  logic [31:0] image_crc_data;
  logic [31:0] image_crc;

  assign image_crc_valid = word_read.valid && word_read.kind == ReadScan;
  assign image_crc_data  = (word_read.offset == 14'd4 || word_read.offset == 14'd5) ? '0 : word_q;

  szb_crc32 u_image_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear),
      .valid_i(image_crc_valid),
      .data_i (image_crc_data),
      .crc_o  (image_crc)
  );

  // Direction unit shared by the plane waves and the beams
  logic                        wave_table_busy;
  logic                        cordic_start;
  logic signed [         15:0] cordic_angle;
  logic                        cordic_busy;
  logic signed [UnitWidth-1:0] cordic_sin;
  logic signed [UnitWidth-1:0] cordic_cos;
  logic                        rx_cordic_start;
  logic signed [         15:0] rx_cordic_angle;
  logic                        tx_cordic_start;
  logic signed [         15:0] tx_cordic_angle;

  assign cordic_start = rx_cordic_start || tx_cordic_start;
  assign cordic_angle = rx_cordic_start ? rx_cordic_angle : tx_cordic_angle;

  szb_valid_cordic u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(cordic_start),
      .angle_i(cordic_angle),
      .busy_o (cordic_busy),
      .sin_o  (cordic_sin),
      .cos_o  (cordic_cos)
  );

  // Receive profile setup and checks
  logic                                               launch;
  logic                                               launch_q;
  logic                                               rx_busy;
  logic            [    MaskBits-1:0]                 aperture;
  szb_valid_prof_t                                    geom_profile;
  szb_valid_beam_t [Cfg.NumBeams-1:0]                 geom_beams;
  szb_valid_prof_t                                    profile_q;
  szb_valid_beam_t [Cfg.NumBeams-1:0]                 beams_q;
  logic                                               rx_format_bad;
  logic                                               rx_masked;
  logic                                               speed_bad;
  logic                                               fnumber_bad;
  logic                                               pri_bad;
  logic                                               unsupported;
  logic                                               rx_group_bad;
  logic            [            15:0]                 rx_speed;
  logic            [            15:0]                 depth_start;
  logic            [            15:0]                 depth_count;
  logic            [            15:0]                 speed_q;
  logic            [            15:0]                 depth_start_q;
  logic            [            15:0]                 depth_count_q;
  logic signed     [Cfg.NumBeams-1:0][LimitWidth-1:0] wave_oldest;
  logic signed     [Cfg.NumBeams-1:0][LimitWidth-1:0] wave_newest;
  logic signed     [Cfg.NumBeams-1:0][LimitWidth-1:0] wave_oldest_q;
  logic signed     [Cfg.NumBeams-1:0][LimitWidth-1:0] wave_newest_q;

  // Launch once the last head word is in the word register. The last plane wave of the
  // transmit walk may still hold the direction unit.
  assign launch = state_q == StRxLaunch && !reads_ahead && !wave_table_busy;

  szb_valid_rx #(
      .Cfg(Cfg)
  ) u_rx (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_q),
      .word_valid_i  (word_read.valid && word_read.kind == ReadHead),
      .word_index_i  (word_read.offset[4:0]),
      .word_i        (word_q),
      .launch_i      (launch_q),
      .beam_count_i  (beam_count_q),
      .pri_min_i     (pri_min_q),
      .elem_ok_i     (elem_ok_q),
      .grouped_i     (grouped_q),
      .wave_oldest_i (wave_oldest_q),
      .wave_newest_i (wave_newest_q),
      .cordic_start_o(rx_cordic_start),
      .cordic_angle_o(rx_cordic_angle),
      .cordic_busy_i (cordic_busy),
      .cordic_sin_i  (cordic_sin),
      .cordic_cos_i  (cordic_cos),
      .busy_o        (rx_busy),
      .aperture_o    (aperture),
      .profile_o     (geom_profile),
      .beams_o       (geom_beams),
      .format_bad_o  (rx_format_bad),
      .masked_o      (rx_masked),
      .speed_bad_o   (speed_bad),
      .fnumber_bad_o (fnumber_bad),
      .pri_bad_o     (pri_bad),
      .unsupported_o (unsupported),
      .group_bad_o   (rx_group_bad),
      .speed_o       (rx_speed),
      .start_o       (depth_start),
      .count_o       (depth_count)
  );

  // Hold the receive constants and the transmit additions between their parts. Each settles
  // before the stage that reads it, so the copies follow in every cycle without an enable.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_q      <= 1'b0;
      profile_q     <= '0;
      beams_q       <= '0;
      speed_q       <= '0;
      depth_start_q <= '0;
      depth_count_q <= '0;
      wave_oldest_q <= '0;
      wave_newest_q <= '0;
    end else begin
      launch_q      <= launch;
      profile_q     <= geom_profile;
      beams_q       <= geom_beams;
      speed_q       <= rx_speed;
      depth_start_q <= depth_start;
      depth_count_q <= depth_count;
      wave_oldest_q <= wave_oldest;
      wave_newest_q <= wave_newest;
    end
  end

  // Transmit profile checks
  logic                                         tx_busy;
  logic                                         tx_limit_bad;
  logic                                         tx_end_bad;
  logic [Cfg.NumTxProfiles-1:0][BurstWidth-1:0] tx_burst;
  logic [       BurstWidth-1:0]                 tx_burst_peak;
  logic [Cfg.NumTxProfiles-1:0][BurstWidth-1:0] burst_q;
  logic [       BurstWidth-1:0]                 burst_peak_q;

  szb_valid_tx #(
      .Cfg(Cfg)
  ) u_tx (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_q),
      .word_valid_i  (word_read.valid && word_read.kind == ReadTx),
      .word_index_i  (word_read.offset[6:0]),
      .word_profile_i(word_read.tx),
      .word_i        (word_q),
      .pri_i         (tx_pri_q),
      .burst_max_i   (limits_q.burst_max),
      .hv_max_i      (limits_q.hv_max),
      .busy_o        (tx_busy),
      .limit_bad_o   (tx_limit_bad),
      .end_bad_o     (tx_end_bad),
      .burst_o       (tx_burst),
      .burst_peak_o  (tx_burst_peak)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q      <= '0;
      burst_peak_q <= '0;
    end else begin
      burst_q      <= tx_burst;
      burst_peak_q <= tx_burst_peak;
    end
  end

  // Transmit wave checks and the transmit terms of each pair that names the receive profile.
  // The transmit terms start in the cycle after the receive setup is seen done, and in that
  // cycle the wave unit still shows the beams done of the last profile, so the stream waits.
  logic pair_start;
  logic pair_start_q;
  logic pair_busy;
  logic [2:0] pair_beams_done;
  logic wave_bad;
  logic stream_ready;

  assign pair_start   = state_q == StRxCompute && !launch_q && !rx_busy && !wave_table_busy;
  assign stream_ready = !pair_start_q && 32'(pair_beams_done) > 32'(beam_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_start_q <= 1'b0;
    end else begin
      pair_start_q <= pair_start;
    end
  end

  szb_valid_wave #(
      .Cfg(Cfg)
  ) u_wave (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_q),
      .word_valid_i  (word_read.valid && word_read.kind == ReadTx),
      .word_index_i  (word_read.offset[6:0]),
      .word_profile_i(word_read.tx),
      .word_i        (word_q),
      .cordic_start_o(tx_cordic_start),
      .cordic_angle_o(tx_cordic_angle),
      .cordic_busy_i (cordic_busy),
      .cordic_sin_i  (cordic_sin),
      .cordic_cos_i  (cordic_cos),
      .pair_start_i  (pair_start_q),
      .beam_count_i  (beam_count_q),
      .pairs_i       (pairs_q),
      .scale_i       (profile_q.scale),
      .speed_i       (speed_q),
      .depth_start_i (depth_start_q),
      .depth_count_i (depth_count_q),
      .beams_i       (beams_q),
      .table_busy_o  (wave_table_busy),
      .pair_busy_o   (pair_busy),
      .beams_done_o  (pair_beams_done),
      .oldest_o      (wave_oldest),
      .newest_o      (wave_newest),
      .wave_bad_o    (wave_bad)
  );

  // Duty walk once the burst lengths are known
  logic duty_pending_q;
  logic duty_start;
  logic duty_start_q;
  logic duty_busy;
  logic duty_list_bad;
  logic [1:0] duty_idle_q;
  logic duty_list_req;
  logic [11:0] duty_list_index;
  logic [DutyWidth-1:0] duty_opening;

  assign duty_start = duty_pending_q && !tx_reads_pending && !tx_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      duty_pending_q <= 1'b0;
    end else if (state_q == StTx && tx_index_q == TxWidth'(Cfg.NumTxProfiles - 1) &&
                 !(used_tx[tx_index_q] && !last_word)) begin
      duty_pending_q <= 1'b1;
    end else if (duty_start) begin
      duty_pending_q <= 1'b0;
    end
  end

  szb_valid_duty #(
      .Cfg(Cfg)
  ) u_duty (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (duty_start_q),
      .length_i    (length_q),
      .burst_i     (burst_q),
      .burst_peak_i(burst_peak_q),
      .block_log2_i(limits_q.duty_block_log2),
      .blocks_i    (limits_q.duty_blocks),
      .duty_max_i  (limits_q.duty_max),
      .list_req_o  (duty_list_req),
      .list_index_o(duty_list_index),
      .list_rdata_i(list_word_q),
      .busy_o      (duty_busy),
      .list_bad_o  (duty_list_bad),
      .opening_o   (duty_opening)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      duty_start_q <= 1'b0;
      duty_idle_q  <= '0;
    end else begin
      duty_start_q <= duty_start;
      duty_idle_q  <= {duty_idle_q[0], !duty_pending_q && !duty_start_q && !duty_busy};
    end
  end

  // Old-bank firings before the swap, each of up to two bursts: 2, or 17 in group mode
  logic                 group_swap_q;
  logic [DutyWidth-1:0] old_firings_q;
  logic [DutyWidth-1:0] swap_base_q;
  logic [DutyWidth-1:0] swap_total_q;
  logic                 swap_bad;
  logic                 swap_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_swap_q  <= 1'b0;
      old_firings_q <= '0;
    end else begin
      if (clear) begin
        group_swap_q <= group_swap_i;
      end
      if (group_swap_q) begin
        old_firings_q <= DutyWidth'({limits_q.burst_max, 5'b0}) +
            DutyWidth'({limits_q.burst_max, 1'b0});
      end else begin
        old_firings_q <= DutyWidth'({limits_q.burst_max, 2'b0});
      end
    end
  end

  // Add the live estimate to the opening and the old-bank firings. The commit logic counts
  // the sequencer's boundaries from the cycle of the estimate that this sum holds, so no
  // boundary falls between the sample and the count. The estimate arrives late in the cycle
  // from the safety unit, so the other two terms are added a cycle ahead. The opening is
  // final three cycles before the result, which leaves the base and the flag in time.
  assign swap_bad = swap_total_q > DutyWidth'(limits_q.duty_max);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_base_q  <= '0;
      swap_total_q <= '0;
      swap_bad_q   <= 1'b0;
    end else begin
      swap_base_q  <= duty_opening + old_firings_q;
      swap_total_q <= swap_base_q + DutyWidth'(duty_used_i);
      swap_bad_q   <= swap_bad;
    end
  end

  // The list pass ends before the duty walk starts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_req_q   <= 1'b0;
      list_index_q <= '0;
      list_ram_q   <= 1'b0;
      list_word_q  <= '0;
    end else begin
      list_req_q   <= pass_list_req || duty_list_req;
      list_index_q <= duty_list_req ? duty_list_index : pass_list_index;
      list_ram_q   <= list_req_q;
      if (list_ram_q) begin
        list_word_q <= list_rdata_i;
      end
    end
  end

  assign list_req_o   = list_req_q;
  assign list_index_o = list_index_q;

  // Ring range pipeline
  logic geom_valid;
  logic geom_accept;
  logic stream_issue;
  logic geom_busy;
  logic oldest_fail;
  logic newest_fail;

  assign stream_issue = stream_ready && geom_accept;
  assign geom_valid   = word_read.valid && word_read.kind == ReadPosition && word_read.in_aperture;

  szb_valid_geom #(
      .Cfg(Cfg)
  ) u_geom (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .accept_o     (geom_accept),
      .valid_i      (geom_valid),
      .beam_i       (word_read.beam),
      .position_i   (word_q),
      .profile_i    (profile_q),
      .beams_i      (beams_q),
      .busy_o       (geom_busy),
      .oldest_fail_o(oldest_fail),
      .newest_fail_o(newest_fail)
  );

  // Transmit profile words: enables, delays, waveform, control
  logic [WalkWidth-1:0] tx_offset;

  always_comb begin
    if (word_count_q < WalkWidth'(MaskWords)) begin
      tx_offset = WalkWidth'(TxWordEnable) + word_count_q;
    end else if (word_count_q < WalkWidth'(MaskWords + DelayWords)) begin
      tx_offset = word_count_q - WalkWidth'(MaskWords);
    end else begin
      tx_offset = word_count_q + WalkWidth'(TxWordWave - MaskWords - DelayWords);
    end
  end

  // Issue side of the image reads
  always_comb begin
    issue_read             = '0;
    issue_read.kind        = ReadScan;
    issue_read.beam        = beam_q;
    issue_read.tx          = tx_index_q;
    issue_read.in_aperture = aperture[MaskIndexWidth'(elem_q)];
    issue_addr             = '0;
    unique case (state_q)
      StScan: begin
        issue_read.valid  = 1'b1;
        issue_addr        = scan_addr_q;
        issue_read.offset = OffsetWidth'(scan_addr_q);
      end
      StMap: begin
        issue_read.valid  = 1'b1;
        issue_read.kind   = ReadMap;
        issue_addr        = AddrWidth'(ImgMapBase) + AddrWidth'(word_count_q);
        issue_read.offset = OffsetWidth'(word_count_q);
      end
      StTx: begin
        issue_read.valid = used_tx[tx_index_q];
        issue_read.kind = ReadTx;
        issue_read.offset = OffsetWidth'(tx_offset);
        issue_addr = AddrWidth'(ImgTxBase) + AddrWidth'({tx_index_q, 7'b0}) + AddrWidth'(tx_offset);
      end
      StRxHead: begin
        issue_read.valid = 1'b1;
        issue_read.kind = ReadHead;
        issue_addr = AddrWidth'(RxBase) + AddrWidth'({rx_index_q, 6'b0}) + AddrWidth'(word_count_q);
        issue_read.offset = OffsetWidth'(word_count_q);
      end
      StRxStream: begin
        issue_read.valid  = stream_issue;
        issue_read.kind   = ReadPosition;
        issue_addr        = AddrWidth'(ImgPositionBase) + AddrWidth'(elem_q);
        issue_read.offset = OffsetWidth'(elem_q);
      end
      default: ;
    endcase
  end

  // Register the request, follow it through the RAM and register the word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q      <= '0;
      read_addr_q <= '0;
      word_q      <= '0;
    end else begin
      read_q      <= {read_q[ReadLatency-2:0], issue_read};
      read_addr_q <= issue_addr;
      if (read_q[ReadLatency-2].valid) begin
        word_q <= img_rdata_i;
      end
    end
  end

  assign img_req_o  = read_q[0].valid;
  assign img_addr_o = read_addr_q;

  always_comb begin
    reads_ahead = 1'b0;
    tx_reads_pending = 1'b0;
    for (int s = 0; s < ReadLatency; s++) begin
      if (s < ReadLatency - 1 && read_q[s].valid) begin
        reads_ahead = 1'b1;
      end
      if (read_q[s].valid && read_q[s].kind == ReadTx) begin
        tx_reads_pending = 1'b1;
      end
    end
  end

  assign reads_pending = reads_ahead || word_read.valid;

  // Walk through the bank

  assign work_done = !reads_pending && !geom_busy && !tx_busy && !wave_table_busy &&
      !pair_busy && (&duty_idle_q);

  assign last_word = (state_q == StMap) ? (word_count_q == WalkWidth'(MapWords - 1)) :
      (state_q == StTx) ? (word_count_q == WalkWidth'(TxReadWords - 1)) :
      (word_count_q == WalkWidth'(HeadWords - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      scan_addr_q  <= '0;
      word_count_q <= '0;
      tx_index_q   <= '0;
      rx_index_q   <= '0;
      elem_q       <= '0;
      beam_q       <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q     <= StScan;
            scan_addr_q <= '0;
            tx_index_q  <= '0;
            rx_index_q  <= '0;
          end
        end
        StScan: begin
          scan_addr_q <= scan_addr_q + 1'b1;
          if (scan_addr_q == AddrWidth'(UsedWords - 1)) begin
            state_q <= StScanWait;
          end
        end
        StScanWait: begin
          if (!reads_pending && !list_start && !list_start_q && !list_busy) begin
            state_q      <= StMap;
            word_count_q <= '0;
          end
        end
        StMap: begin
          word_count_q <= word_count_q + 1'b1;
          if (last_word) begin
            state_q      <= StTx;
            word_count_q <= '0;
          end
        end
        StTx: begin
          // Step to the next used transmit profile
          if (used_tx[tx_index_q] && !last_word) begin
            word_count_q <= word_count_q + 1'b1;
          end else begin
            word_count_q <= '0;
            tx_index_q   <= tx_index_q + 1'b1;
            if (tx_index_q == TxWidth'(Cfg.NumTxProfiles - 1)) begin
              state_q <= StRxSelect;
            end
          end
        end
        StRxSelect: begin
          word_count_q <= '0;
          if (used_rx[rx_index_q]) begin
            state_q <= StRxHead;
          end else if (rx_index_q == RxWidth'(Cfg.NumRxProfiles - 1)) begin
            state_q <= StFinish;
          end else begin
            rx_index_q <= rx_index_q + 1'b1;
          end
        end
        StRxHead: begin
          word_count_q <= word_count_q + 1'b1;
          if (last_word) begin
            state_q <= StRxLaunch;
          end
        end
        StRxLaunch: begin
          if (launch) begin
            state_q <= StRxCompute;
          end
        end
        StRxCompute: begin
          elem_q <= '0;
          beam_q <= '0;
          if (pair_start) begin
            state_q <= (beam_count_q == '0) ? StRxDrain : StRxStream;
          end
        end
        StRxStream: begin
          if (stream_issue) begin
            elem_q <= elem_q + 1'b1;
          end
          if (stream_issue && elem_q == ElemWidth'(NumElems - 1)) begin
            beam_q <= beam_q + 1'b1;
            if (32'(beam_q) + 1 >= 32'(beam_count_q)) begin
              state_q <= StRxDrain;
            end
          end
        end
        StRxDrain: begin
          if (!reads_pending && !geom_busy && !pair_start_q && !pair_busy) begin
            if (rx_index_q == RxWidth'(Cfg.NumRxProfiles - 1)) begin
              state_q <= StFinish;
            end else begin
              rx_index_q <= rx_index_q + 1'b1;
              state_q    <= StRxSelect;
            end
          end
        end
        StFinish: begin
          if (work_done) begin
            state_q <= StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // Checks
  logic tx_masked;
  logic [ElemWidth-1:0] tx_enable_index;

  assign tx_enable_index = ElemWidth'(word_read.offset - OffsetWidth'(TxWordEnable));
  assign tx_masked = word_read.valid && word_read.kind == ReadTx &&
      word_read.offset >= OffsetWidth'(TxWordEnable) &&
      word_read.offset < OffsetWidth'(TxWordEnable + MaskWords) &&
      |(word_q & ~elem_ok[32*tx_enable_index+:32]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      masked_q   <= 1'b0;
      ring_bad_q <= 1'b0;
    end else if (clear) begin
      masked_q   <= 1'b0;
      ring_bad_q <= 1'b0;
    end else begin
      if (tx_masked) begin
        masked_q <= 1'b1;
      end
      if (oldest_fail || newest_fail) begin
        ring_bad_q <= 1'b1;
      end
    end
  end

  // Lowest failing code
  localparam int unsigned NumCodes = 18;
  logic [NumCodes-1:0] failed;
  szb_val_code_e code;

  always_comb begin
    failed = '0;
    failed[ValBadMagic] = magic != ImageMagic;
    failed[ValBadImageCrc] = image_crc != image_crc_word;
    failed[ValBadListCrc] = list_crc != list_crc_word;
    failed[ValBadFormat] = rx_format_bad || list_format_bad ||
        tx_count == '0 || rx_count == '0 ||
        32'(tx_count) > Cfg.NumTxProfiles || 32'(rx_count) > Cfg.NumRxProfiles ||
        length == '0 || length > 13'd4096;
    failed[ValBadMap] = map_bad;
    failed[ValMaskedElement] = masked_q || rx_masked;
    failed[ValBadSpeed] = speed_bad;
    failed[ValBadFnumber] = fnumber_bad;
    failed[ValRingRange] = ring_bad_q;
    failed[ValBadPri] = pri_bad || tx_end_bad;
    failed[ValBadProbe] = probe != probe_id_i;
    failed[ValUnsupported] = unsupported;
    failed[ValTxLimit] = tx_limit_bad;
    failed[ValDuty] = duty_list_bad || swap_bad_q;
    failed[ValBadGroup] = list_group_bad || rx_group_bad;
    failed[ValBadWave] = wave_bad;
    code = ValPass;
    for (int c = NumCodes - 1; c >= 1; c--) begin
      if (failed[c]) begin
        code = szb_val_code_e'(5'(c));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
      code_o <= ValPass;
      busy_q <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (state_q == StFinish && work_done) begin
        done_o <= 1'b1;
        code_o <= code;
        busy_q <= 1'b0;
      end else if (clear) begin
        busy_q <= 1'b1;
      end
    end
  end

  assign busy_o = busy_q;

  // Keep the duty across a swap of a pass live, so that a leaf can take it at every boundary.
  // The swap term stays in the sum until the next start, and the sum follows the estimate.
  logic pass_held;
  logic pass_held_q;
  logic swap_ok_q;

  always_comb begin
    pass_held = pass_held_q;
    if (clear) begin
      pass_held = 1'b0;
    end else if (state_q == StFinish && work_done) begin
      pass_held = code == ValPass;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_held_q <= 1'b0;
      swap_ok_q   <= 1'b0;
    end else begin
      pass_held_q <= pass_held;
      swap_ok_q   <= pass_held && !swap_bad;
    end
  end

  assign swap_ok_o = swap_ok_q;

  // The watchdog limit belongs to the safety unit alone
  logic unused_watchdog;
  assign unused_watchdog = ^limits_q.watchdog_timeout;

`ifndef SYNTHESIS
  // Lint counts the disable condition as a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o)
  else $error("szb_valid: start while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> !busy_o)
  else $error("szb_valid: done while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o == (state_q != StIdle))
  else $error("szb_valid: busy apart from the walk");
  assert property (@(posedge clk_i) disable iff (!rst_ni) img_req_o |-> 32'(img_addr_o) < UsedWords)
  else $error("szb_valid: read beyond the used image");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_o |-> !list_busy && !geom_busy && !tx_busy && !duty_busy)
  else $error("szb_valid: done with work in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read_q[ReadLatency-2].valid |-> !$isunknown(
      img_rdata_i
  ))
  else $error("szb_valid: unknown image word");
  assert property (@(posedge clk_i) disable iff (!rst_ni) list_ram_q |-> !$isunknown(list_rdata_i))
  else $error("szb_valid: unknown list entry");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rx_cordic_start && tx_cordic_start))
  else $error("szb_valid: beam and plane wave start the direction unit together");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pass_list_req && duty_list_req))
  else $error("szb_valid: list pass and duty walk read together");
  assert property (@(posedge clk_i) disable iff (!rst_ni) stream_issue |-> !pair_start_q)
  else $error("szb_valid: element read before the transmit terms started");
  assert property (@(posedge clk_i) disable iff (!rst_ni) swap_ok_o |-> !busy_o)
  else $error("szb_valid: swap margin shown during a validation");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_o && code_o == ValPass |-> pass_held_q)
  else $error("szb_valid: pass not held");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
