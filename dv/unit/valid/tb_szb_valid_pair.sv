// Transmit term pipeline testbench

module tb_szb_valid_pair;

  import szb_pkg::*;
  import szb_valid_pkg::*;

  localparam szb_cfg_t Cfg = SzbCfgReduced;
  localparam int unsigned NumTx = Cfg.NumTxProfiles;
  localparam int unsigned Watchdog = 1024;

  localparam string UnitName = "pair";
  localparam int UnitErrorsShown = 20;
  `include "szb_unit_check.svh"

  logic                                                clk;
  logic                                                rst_n;
  logic                                                clear;
  logic                                                start;
  logic            [             2:0]                  beam_count;
  logic            [       NumTx-1:0]                  pairs;
  logic            [       NumTx-1:0][            1:0] kind;
  logic signed     [       NumTx-1:0][  UnitWidth-1:0] table_a;
  logic signed     [       NumTx-1:0][  UnitWidth-1:0] table_b;
  logic            [       NumTx-1:0][SourceWidth-1:0] magnitude;
  logic signed     [       NumTx-1:0][ LimitWidth-1:0] offset;
  logic            [  ScaleWidth-1:0]                  scale;
  logic            [            15:0]                  speed;
  logic            [            15:0]                  depth_start;
  logic            [            15:0]                  depth_count;
  szb_valid_beam_t [Cfg.NumBeams-1:0]                  beams;
  logic                                                busy;
  logic            [             2:0]                  beams_done;
  logic signed     [Cfg.NumBeams-1:0][ LimitWidth-1:0] oldest;
  logic signed     [Cfg.NumBeams-1:0][ LimitWidth-1:0] newest;
  logic                                                unused_beams;

  // Only beam 0 carries a vector
  assign unused_beams = ^{oldest[Cfg.NumBeams-1:1], newest[Cfg.NumBeams-1:1], source_root,
                          source_profile};
  logic                                source_bad;

  logic                                wave_re;
  logic            [$clog2(NumTx)-1:0] wave_raddr;
  szb_valid_wave_t                     wave_rdata;
  logic                                source_valid;
  logic            [  SourceWidth-1:0] source_root;
  logic            [$clog2(NumTx)-1:0] source_profile;

  szb_valid_pair #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .clear_i         (clear),
      .start_i         (start),
      .beam_count_i    (beam_count),
      .pairs_i         (pairs),
      .wave_re_o       (wave_re),
      .wave_raddr_o    (wave_raddr),
      .wave_i          (wave_rdata),
      .source_valid_i  (1'b0),
      .source_square_i ('0),
      .source_profile_i('0),
      .source_valid_o  (source_valid),
      .source_root_o   (source_root),
      .source_profile_o(source_profile),
      .scale_i         (scale),
      .speed_i         (speed),
      .depth_start_i   (depth_start),
      .depth_count_i   (depth_count),
      .beams_i         (beams),
      .busy_o          (busy),
      .beams_done_o    (beams_done),
      .oldest_o        (oldest),
      .newest_o        (newest),
      .source_bad_o    (source_bad)
  );

  // Wave table, data one cycle after the read
  always_ff @(posedge clk) begin
    if (wave_re) begin
      wave_rdata <= '{
          kind[wave_raddr],
          table_a[wave_raddr],
          table_b[wave_raddr],
          magnitude[wave_raddr],
          offset[wave_raddr]
      };
    end
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Run every vector on one beam, with the pair at a random profile among bubbles
  initial begin
    string path;
    int fd;
    int vectors;
    int cycles;
    int slot;
    int unsigned field[16];

    rst_n = 1'b0;
    clear = 1'b0;
    start = 1'b0;
    beam_count = 3'd1;
    pairs = '0;
    kind = '0;
    table_a = '0;
    table_b = '0;
    magnitude = '0;
    offset = '0;
    scale = '0;
    speed = '0;
    depth_start = '0;
    depth_count = '0;
    beams = '0;
    vectors = 0;
    if (!$value$plusargs("vectors=%s", path)) check_abort("no +vectors= file given");
    fd = $fopen(path, "r");
    if (fd == 0) check_abort($sformatf("cannot open %s", path));
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    while ($fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
        field[0],
        field[1],
        field[2],
        field[3],
        field[4],
        field[5],
        field[6],
        field[7],
        field[8],
        field[9],
        field[10],
        field[11],
        field[12],
        field[13],
        field[14],
        field[15]
    ) == 16) begin
      // Fill the other profiles with noise that the walk must skip
      for (int t = 0; t < NumTx; t++) begin
        kind[t] = 2'($urandom_range(0, 2));
        table_a[t] = UnitWidth'($urandom);
        table_b[t] = UnitWidth'($urandom);
        magnitude[t] = SourceWidth'($urandom);
        offset[t] = LimitWidth'($urandom);
      end
      slot = $urandom_range(0, NumTx - 1);
      pairs = NumTx'(1) << slot;
      kind[slot] = 2'(field[0]);
      table_a[slot] = UnitWidth'(field[1]);
      table_b[slot] = UnitWidth'(field[2]);
      magnitude[slot] = SourceWidth'(field[3]);
      offset[slot] = offset_clamped(field[4]);
      scale = ScaleWidth'(field[5]);
      speed = 16'(field[6]);
      depth_start = 16'(field[7]);
      depth_count = 16'(field[8]);
      beams[0].origin_x = 16'(field[9]);
      beams[0].origin_z = 16'(field[10]);
      beams[0].sin = UnitWidth'(field[11]);
      beams[0].cos = UnitWidth'(field[12]);
      @(negedge clk);
      clear = 1'b1;
      start = 1'b1;
      @(negedge clk);
      clear  = 1'b0;
      start  = 1'b0;
      cycles = 0;
      while (busy && cycles < Watchdog) begin
        @(negedge clk);
        cycles++;
      end
      vectors++;
      if (busy || beams_done != 3'd1 || source_valid || newest[0] != LimitWidth'(field[13]) ||
          oldest[0] != LimitWidth'(field[14]) || source_bad != field[15][0]) begin
        check_fail($sformatf(
                   "vector %0d: newest %h expected %h, oldest %h expected %h, bound %0d expected %0d",
                   vectors,
                   newest[0],
                   LimitWidth'(field[13]),
                   oldest[0],
                   LimitWidth'(field[14]),
                   source_bad,
                   field[15][0]
                   ));
      end
    end
    $fclose(fd);
    $display("pair: %0d vectors, %0d errors", vectors, errors);
    check_verdict(vectors);
  end

  // Clamp the wave time offset as the wave table does
  function automatic logic signed [LimitWidth-1:0] offset_clamped(int unsigned word);
    if (signed'(word) > 33554431) begin
      return LimitWidth'(33554431);
    end else if (signed'(word) < -33554432) begin
      return LimitWidth'(-33554432);
    end
    return LimitWidth'(signed'(word));
  endfunction

endmodule
