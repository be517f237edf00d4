// Coarse delay

module szb_cdly #(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull
) (
    input logic                                                                     clk_i,
    input logic                                                                     rst_ni,
    input szb_pkg::szb_time_t                                                       time_i,
    // Only the start frame of the firing is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input szb_pkg::szb_firing_t                                                     firing_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                                     elem_valid_i,
    input logic signed          [    Cfg.NumChannels-1:0][szb_pkg::SampleWidth-1:0] elem_sample_i,
    input logic                 [szb_pkg::FrameWidth-1:0]                           elem_index_i,
    input logic                                                                     elem_error_i,
    input szb_pkg::szb_rec_e                                                        dly_kind_i,
    input szb_pkg::szb_line_t                                                       dly_line_i,
    input szb_pkg::szb_tap_t    [    Cfg.NumChannels-1:0][        Cfg.NumBeams-1:0] dly_tap_i,

    output logic                                                       win_valid_o,
    output szb_pkg::szb_line_t                                         win_line_o,
    output szb_pkg::szb_win_t  [Cfg.NumChannels-1:0][Cfg.NumBeams-1:0] win_o,
    output logic               [   Cfg.NumBeams-1:0]                   win_delay_range_o,
    output logic                                                       win_rx_error_o,
    output logic                                                       delay_range_o
);

  import szb_pkg::*;

  localparam int unsigned NumChannels = Cfg.NumChannels;
  localparam int unsigned NumBeams = Cfg.NumBeams;
  localparam int unsigned AddrWidth = $clog2(Cfg.RingDepth);
  localparam int unsigned BeamWidth = (NumBeams > 1) ? $clog2(NumBeams) : 1;
  // Positions relative to T_k reach L + m, beyond the 16-bit delay range
  localparam int unsigned PosWidth = 20;
  // Window around q, from q - 3 to q + 4
  localparam int unsigned WindowLag = 3;
  localparam int unsigned MinDistance = WindowTaps;
  localparam int unsigned MaxDistance = Cfg.RingDepth - 1;
  localparam logic [SlotWidth-1:0] LastSlot = SlotWidth'(SlotsPerFrame - 1);

  typedef logic signed [PosWidth-1:0] pos_t;
  typedef logic [AddrWidth-1:0] addr_t;

  logic [SlotWidth-1:0] slot;
  logic frame_start;
  logic frame_end;

  // Record and firing state
  logic [FrameWidth-1:0] start_frame_q;
  addr_t origin_addr_q;
  szb_rec_e kind_q;
  szb_line_t line_q;
  pos_t newest_rel;
  pos_t ahead_q;
  pos_t low_q;
  pos_t high_q;
  addr_t low_addr_q;
  addr_t high_addr_q;
  logic span_error_q;
  logic [FrameWidth-1:0] span_offset;
  logic prime_shift_q;
  logic follow;

  // Read schedule
  szb_rec_e issue_kind;
  logic [FrameWidth-1:0] issue_newest;
  addr_t issue_offset;
  addr_t issue_base;
  logic issue;
  logic [BeamWidth-1:0] issue_beam;
  logic issue_second;
  logic [SlotWidth-1:0] issue_slot;
  logic [SlotWidth-1:0] read_slot;
  logic pending_q;
  logic [BeamWidth-1:0] pending_beam_q;
  logic pending_second_q;
  logic load_q;
  logic [BeamWidth-1:0] load_beam_q;
  logic load_second_q;

  // Outputs
  logic [NumChannels-1:0][NumBeams-1:0] elem_range;
  logic win_valid_q;
  szb_line_t win_line_q;
  logic [NumBeams-1:0] win_range;
  logic win_rx_error_q;

  assign slot = time_i.slot;
  assign span_offset = elem_index_i - start_frame_q;
  assign frame_start = (slot == '0);
  assign frame_end = (slot == LastSlot);
  assign follow = (kind_q == RecSample) && !line_q.first;

  // Latch T_k and the receive errors in the line span
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_frame_q <= '0;
      origin_addr_q <= '0 - addr_t'(WindowLag);
      span_error_q  <= 1'b0;
    end else if (firing_i.valid) begin
      start_frame_q <= firing_i.start_frame;
      origin_addr_q <= addr_t'(firing_i.start_frame) - addr_t'(WindowLag);
      span_error_q  <= 1'b0;
    end else if (elem_valid_i && elem_error_i && frame_start && !span_offset[FrameWidth-1]) begin
      span_error_q <= 1'b1;
    end
  end

  // Capture the record with its ring bounds, as positions relative to T_k
  // and as window addresses
  assign newest_rel = pos_t'(dly_line_i.newest - start_frame_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q <= RecIdle;
      line_q <= '0;
      ahead_q <= '0;
      low_q <= '0;
      high_q <= '0;
      low_addr_q <= '0;
      high_addr_q <= '0;
    end else if (frame_start) begin
      kind_q <= dly_kind_i;
      line_q <= dly_line_i;
      ahead_q <= newest_rel + pos_t'(WindowLag);
      low_q <= newest_rel + pos_t'(WindowLag) - pos_t'(MaxDistance);
      high_q <= newest_rel + pos_t'(WindowLag) - pos_t'(MinDistance);
      low_addr_q <= addr_t'(dly_line_i.newest) - addr_t'(MaxDistance);
      high_addr_q <= addr_t'(dly_line_i.newest) - addr_t'(MinDistance);
    end
  end

  // Schedule the reads: two per beam, slots 1 to 8, or 2 to 9 for the first
  // priming record, whose addresses need the captured delays
  always_comb begin
    logic [SlotWidth-1:0] first_slot;
    logic wanted;
    issue_kind = frame_start ? dly_kind_i : kind_q;
    issue_newest = frame_start ? dly_line_i.newest : line_q.newest;
    first_slot = (issue_kind == RecPrime0) ? SlotWidth'(2) : SlotWidth'(1);
    issue_slot = slot + SlotWidth'(1);
    read_slot = issue_slot - first_slot;
    issue_beam = BeamWidth'(read_slot >> 1);
    issue_second = read_slot[0];
    unique case (issue_kind)
      RecPrime0, RecPrime1, RecPrime2, RecPrime3: wanted = 1'b1;
      RecSample: wanted = !(frame_start ? dly_line_i.first : line_q.first);
      default: wanted = 1'b0;
    endcase
    issue = wanted && !frame_end && (issue_slot >= first_slot)
        && (read_slot < SlotWidth'(2 * NumBeams));
  end

  // Offset the read from the window's oldest sample. Priming walks the
  // window two samples per record, and a depth reads the two samples after
  // the previous window.
  always_comb begin
    addr_t first_offset;
    unique case (issue_kind)
      RecPrime1: first_offset = addr_t'(2);
      RecPrime2: first_offset = addr_t'(4);
      RecPrime3: first_offset = addr_t'(6);
      RecSample: first_offset = addr_t'(WindowTaps - 1);
      default:   first_offset = '0;
    endcase
    issue_offset = first_offset + addr_t'(issue_second);
    issue_base   = addr_t'(issue_newest) + issue_offset;
  end

  // Follow the reads to their data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      pending_beam_q <= '0;
      pending_second_q <= 1'b0;
      load_q <= 1'b0;
      load_beam_q <= '0;
      load_second_q <= 1'b0;
    end else begin
      pending_q <= issue;
      pending_beam_q <= issue_beam;
      pending_second_q <= issue_second;
      load_q <= pending_q;
      load_beam_q <= pending_beam_q;
      load_second_q <= pending_second_q;
    end
  end

  // Shift the first primed samples once their last read has landed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prime_shift_q <= 1'b0;
    end else if (frame_end) begin
      prime_shift_q <= (kind_q == RecPrime0);
    end else if (slot == SlotWidth'(1)) begin
      prime_shift_q <= 1'b0;
    end
  end

  // Elements. An element sample arrives only in slot 0 (asserted below), so
  // the ring write strobe is the registered sample valid alone, which reaches
  // the ring address multiplexer and enables of every element early.
  for (genvar e = 0; e < NumChannels; e++) begin : g_elem
    szb_cdly_elem #(
        .Cfg     (Cfg),
        .PosWidth(PosWidth)
    ) u_elem (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .write_i       (elem_valid_i),
        .write_addr_i  (elem_index_i[AddrWidth-1:0]),
        .write_data_i  (elem_sample_i[e]),
        .capture_i     (frame_start),
        .tap_i         (dly_tap_i[e]),
        .eval_i        (slot == SlotWidth'(1)),
        .kind_i        (kind_q),
        .follow_i      (follow),
        .ahead_i       (ahead_q),
        .low_i         (low_q),
        .high_i        (high_q),
        .low_addr_i    (low_addr_q),
        .high_addr_i   (high_addr_q),
        .origin_addr_i (origin_addr_q),
        .issue_i       (issue),
        .issue_first_i (issue_kind == RecPrime0),
        .issue_base_i  (issue_base),
        .issue_beam_i  (issue_beam),
        .issue_second_i(issue_second),
        .load_i        (load_q),
        .load_beam_i   (load_beam_q),
        .load_second_i (load_second_q),
        .end_i         (frame_end),
        .prime_shift_i (prime_shift_q && slot == SlotWidth'(1)),
        .win_o         (win_o[e]),
        .range_o       (elem_range[e]),
        .start_frame_i (start_frame_q),
        .write_index_i (elem_index_i),
        .issue_newest_i(issue_newest),
        .issue_offset_i(issue_offset)
    );
  end

  // Collect the range flags per beam
  always_comb begin
    win_range = '0;
    for (int e = 0; e < NumChannels; e++) begin
      win_range |= elem_range[e];
    end
  end

  // Present the windows in slot 0 of the next frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid_q <= 1'b0;
      win_line_q <= '0;
      win_rx_error_q <= 1'b0;
    end else begin
      win_valid_q <= frame_end && (kind_q == RecSample);
      if (frame_end && kind_q == RecSample) begin
        win_line_q <= line_q;
        win_rx_error_q <= line_q.last && span_error_q;
      end
    end
  end

  assign win_valid_o = win_valid_q;
  assign win_line_o = win_line_q;
  assign win_delay_range_o = win_range;
  assign win_rx_error_o = win_rx_error_q;
  assign delay_range_o = win_valid_q && (win_range != '0);

`ifndef SYNTHESIS
  // Each assertion is one expression, which the formal flow can read as well
  /* verilator lint_off SYNCASYNCNET */

  // Records and windows keep to their slots
  assert property (@(posedge clk_i) !rst_ni || !win_valid_o || slot == '0);
  assert property (@(posedge clk_i) !rst_ni || !elem_valid_i || frame_start);
  assert property (@(posedge clk_i) !rst_ni || !elem_valid_i || elem_index_i == time_i.frame);

  // Priming comes in order and ends in the frame before its depth
  assert property (@(posedge clk_i)
      !rst_ni || !frame_start || dly_kind_i != RecPrime1 || kind_q == RecPrime0);
  assert property (@(posedge clk_i)
      !rst_ni || !frame_start || dly_kind_i != RecPrime2 || kind_q == RecPrime1);
  assert property (@(posedge clk_i)
      !rst_ni || !frame_start || dly_kind_i != RecPrime3 || kind_q == RecPrime2);
  assert property (@(posedge clk_i)
      !rst_ni || !frame_start || dly_kind_i != RecSample || !dly_line_i.first
      || kind_q == RecPrime3);
  assert property (@(posedge clk_i)
      !rst_ni || !frame_start || dly_kind_i == RecIdle
      || dly_line_i.newest == time_i.frame + FrameWidth'(RecSample) - FrameWidth'(dly_kind_i));

  // Depths after the first follow one another in consecutive frames
  assert property (@(posedge clk_i)
      !rst_ni || !frame_start || dly_kind_i != RecSample || dly_line_i.first
      || kind_q == RecSample && dly_line_i.newest == line_q.newest + 1);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
