// Coarse delay ring and taps of one element

module szb_cdly_elem #(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull,
    parameter int unsigned PosWidth = 20,
    localparam int unsigned NumBeams = Cfg.NumBeams,
    localparam int unsigned AddrWidth = $clog2(Cfg.RingDepth),
    localparam int unsigned BeamWidth = (NumBeams > 1) ? $clog2(NumBeams) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Ring write
    input logic                            write_i,
    input logic [           AddrWidth-1:0] write_addr_i,
    input logic [szb_pkg::SampleWidth-1:0] write_data_i,

    // Record capture and evaluation
    input logic                             capture_i,
    input szb_pkg::szb_tap_t [NumBeams-1:0] tap_i,
    input logic                             eval_first_i,
    input logic                             eval_sample_i,
    input logic                             follow_i,
    input logic signed       [PosWidth-1:0] ahead_i,

    // First priming read: ring bounds, their window addresses and the
    // address of index T_k - 3
    input logic signed [ PosWidth-1:0] low_i,
    input logic signed [ PosWidth-1:0] high_i,
    input logic        [AddrWidth-1:0] low_addr_i,
    input logic        [AddrWidth-1:0] high_addr_i,
    input logic        [AddrWidth-1:0] origin_addr_i,

    // Read issue for the next cycle and data capture per beam
    input logic                 issue_i,
    input logic                 issue_first_i,
    input logic [AddrWidth-1:0] issue_base_i,
    input logic [BeamWidth-1:0] issue_beam_i,
    input logic                 issue_second_i,
    input logic [ NumBeams-1:0] load_first_i,
    input logic [ NumBeams-1:0] load_second_i,

    // Frame end by record kind and deferred priming shift
    input logic end_prime_i,
    input logic end_sample_i,
    input logic end_follow_i,
    input logic prime_shift_i,

    output szb_pkg::szb_win_t [NumBeams-1:0] win_o,
    output logic              [NumBeams-1:0] range_o,

    // Absolute indices for the ring assertions
    input logic [szb_pkg::FrameWidth-1:0] start_frame_i,
    input logic [szb_pkg::FrameWidth-1:0] write_index_i,
    input logic [szb_pkg::FrameWidth-1:0] issue_newest_i,
    input logic [          AddrWidth-1:0] issue_offset_i
);

  import szb_pkg::*;

  typedef logic signed [PosWidth-1:0] pos_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [BeamWidth-1:0] beam_t;

  // A back read sits the window's width plus one before the forward read of
  // its slot, and the second back read is one further back
  localparam int unsigned BackSkip = WindowTaps + 1;

  logic signed [NumBeams-1:0][DelayWidth-1:0] delay;
  addr_t [NumBeams-1:0] distance;
  logic [NumBeams-1:0] back_first;
  logic [NumBeams-1:0] back_second;
  logic [SampleWidth-1:0] ram_rdata;

  // Taps
  for (genvar b = 0; b < NumBeams; b++) begin : g_tap
    szb_cdly_tap #(
        .Cfg     (Cfg),
        .PosWidth(PosWidth)
    ) u_tap (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .capture_i    (capture_i),
        .tap_i        (tap_i[b]),
        .eval_first_i (eval_first_i),
        .eval_sample_i(eval_sample_i),
        .follow_i     (follow_i),
        .ahead_i      (ahead_i),
        .load_first_i (load_first_i[b]),
        .load_second_i(load_second_i[b]),
        .load_data_i  (ram_rdata),
        .end_prime_i  (end_prime_i),
        .end_sample_i (end_sample_i),
        .end_follow_i (end_follow_i),
        .prime_shift_i(prime_shift_i),
        .delay_o      (delay[b]),
        .distance_o   (distance[b]),
        .back_first_o (back_first[b]),
        .back_second_o(back_second[b]),
        .win_o        (win_o[b]),
        .range_o      (range_o[b])
    );
  end

  // Pick the read address of the next cycle. The first priming read clamps
  // the requested delay into the ring, every later read counts back from the
  // record's newest index by the tap's ring distance. The shared base of the
  // later reads already includes the second read of a beam.
  logic signed [DelayWidth-1:0] issue_delay;
  addr_t low_read;
  addr_t high_read;
  addr_t inside_read;
  addr_t read_addr_d;

  assign issue_delay = delay[issue_beam_i];
  assign low_read = low_addr_i + addr_t'(issue_second_i);
  assign high_read = high_addr_i + addr_t'(issue_second_i);
  assign inside_read = origin_addr_i + addr_t'(issue_delay) + addr_t'(issue_second_i);

  always_comb begin
    if (!issue_first_i) begin
      read_addr_d = issue_base_i - distance[issue_beam_i];
    end else if (pos_t'(issue_delay) < low_i) begin
      read_addr_d = low_read;
    end else if (pos_t'(issue_delay) > high_i) begin
      read_addr_d = high_read;
    end else begin
      read_addr_d = inside_read;
    end
  end

  logic  read_q;
  addr_t read_addr_q;
  beam_t read_beam_q;
  logic  read_second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      read_addr_q <= '0;
      read_beam_q <= '0;
      read_second_q <= 1'b0;
    end else begin
      read_q <= issue_i;
      if (issue_i) begin
        read_addr_q   <= read_addr_d;
        read_beam_q   <= beam_t'(issue_beam_i);
        read_second_q <= issue_second_i;
      end
    end
  end

  // Turn the read back when the tap's window may move back. The tap decides
  // in the read cycle itself, because the first read of a depth is issued
  // before the tap has captured the depth's delay.
  logic  read_back;
  addr_t back_addr;

  assign read_back = read_second_q ? back_second[read_beam_q] : back_first[read_beam_q];
  assign back_addr = read_addr_q - addr_t'(BackSkip) - addr_t'({read_second_q, 1'b0});

  // Ring, written in slot 0 and read in the other slots
  addr_t ram_addr;

  always_comb begin
    if (write_i) begin
      ram_addr = write_addr_i;
    end else if (read_back) begin
      ram_addr = back_addr;
    end else begin
      ram_addr = read_addr_q;
    end
  end

  szb_ram_1p #(
      .Depth(Cfg.RingDepth),
      .Width(SampleWidth)
  ) u_ring (
      .clk_i  (clk_i),
      .req_i  (write_i || read_q),
      .we_i   (write_i),
      .addr_i (ram_addr),
      .wdata_i(write_data_i),
      .rdata_o(ram_rdata)
  );

`ifndef SYNTHESIS
  // Shadow the absolute index of every read
  localparam int unsigned MaxDistance = Cfg.RingDepth - 1;

  logic [FrameWidth-1:0] newest_q;
  logic                  newest_valid_q;
  logic [FrameWidth-1:0] read_index_q;
  logic [FrameWidth-1:0] issue_index;
  logic [FrameWidth-1:0] read_index;
  pos_t                  first_position;

  always_comb begin
    first_position = pos_t'(issue_delay);
    if (first_position < low_i) first_position = low_i;
    if (first_position > high_i) first_position = high_i;
    if (issue_first_i) begin
      issue_index = start_frame_i + FrameWidth'(first_position) - FrameWidth'(3)
          + FrameWidth'(issue_second_i);
    end else begin
      issue_index = issue_newest_i - FrameWidth'(distance[issue_beam_i])
          + FrameWidth'(issue_offset_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_q <= '0;
      newest_valid_q <= 1'b0;
      read_index_q <= '0;
    end else begin
      if (write_i) begin
        newest_q <= write_index_i;
        newest_valid_q <= 1'b1;
      end
      if (issue_i) begin
        read_index_q <= issue_index;
      end
    end
  end

  assign read_index = read_back
      ? read_index_q - FrameWidth'(BackSkip) - FrameWidth'({read_second_q, 1'b0}) : read_index_q;

  // Count the reads of each tap in the frame, which the write starts
  logic [NumBeams-1:0][1:0] reads_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q <= '0;
    end else if (write_i) begin
      reads_q <= '0;
    end else if (read_q && reads_q[read_beam_q] != 2'd3) begin
      reads_q[read_beam_q] <= reads_q[read_beam_q] + 2'd1;
    end
  end

  // Assertions sample the reset as a signal or in their disable condition
  /* verilator lint_off SYNCASYNCNET */

  // A read never overtakes the write: the sample it reads is written and not
  // yet overwritten. The formal flow reads no implication, so the property is
  // also written as one expression, and the implication is left out there.
  a_read_behind_write_expr :
  assert property (@(posedge clk_i)
      !rst_ni || !read_q || newest_valid_q && (newest_q - read_index) <= FrameWidth'(MaxDistance));
`ifndef FORMAL
  a_read_behind_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_q |-> newest_valid_q && (newest_q - read_index) <= FrameWidth'(MaxDistance));
`endif

  // Read addresses match the shadow index
  assert property (@(posedge clk_i) !rst_ni || !read_q || ram_addr == read_index[AddrWidth-1:0]);

  // At most two reads per tap and frame
  a_two_reads :
  assert property (@(posedge clk_i) !rst_ni || !read_q || reads_q[read_beam_q] < 2'd2);

  // Write and read never meet on the port
  assert property (@(posedge clk_i) !rst_ni || !(write_i && read_q));

  // At most one fetched sample lands per cycle
  logic [2*NumBeams-1:0] landing;

  assign landing = {load_first_i, load_second_i};

  assert property (@(posedge clk_i) !rst_ni || (landing & (landing - 1'b1)) == '0);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
