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

    // Record capture and shared bounds
    input logic                              capture_i,
    input szb_pkg::szb_tap_t [ NumBeams-1:0] tap_i,
    input logic              [AddrWidth-1:0] start_addr_i,
    input logic signed       [ PosWidth-1:0] low_i,
    input logic signed       [ PosWidth-1:0] high_i,
    input logic              [AddrWidth-1:0] low_addr_i,
    input logic              [AddrWidth-1:0] high_addr_i,

    // Position pipeline
    input logic follow_i,
    input logic inner_en_i,
    input logic clamp_en_i,
    input logic good_en_i,

    // Read issue for the next cycle and data capture
    input logic                              issue_i,
    input szb_pkg::szb_rec_e                 issue_kind_i,
    input logic              [BeamWidth-1:0] issue_beam_i,
    input logic                              issue_second_i,
    input logic                              load_i,
    input logic              [BeamWidth-1:0] load_beam_i,
    input logic                              load_second_i,

    // Frame end and deferred priming shift
    input logic              end_i,
    input szb_pkg::szb_rec_e end_kind_i,
    input logic              prime_shift_i,

    output szb_pkg::szb_win_t [NumBeams-1:0] win_o,
    output logic              [NumBeams-1:0] range_o,

    // Shadow indices for the ring assertions
    input logic [szb_pkg::FrameWidth-1:0] start_frame_i,
    input logic [szb_pkg::FrameWidth-1:0] write_index_i
);

  import szb_pkg::*;

  typedef logic signed [PosWidth-1:0] pos_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic signed [SampleWidth-1:0] sample_t;

  // Compare against both limits at once, which needs low <= high
  function automatic pos_t clamp(pos_t value, pos_t low, pos_t high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Tap record, held for the frame
  pos_t    [   NumBeams-1:0]                  delay_q;
  addr_t   [   NumBeams-1:0]                  delay_addr_q;
  logic    [   NumBeams-1:0][ PhaseWidth-1:0] phase_q;
  logic    [   NumBeams-1:0][WeightWidth-1:0] weight_q;

  // Tap state
  pos_t    [   NumBeams-1:0]                  inner_q;
  pos_t    [   NumBeams-1:0]                  next_q;
  logic    [   NumBeams-1:0]                  good_q;
  pos_t    [   NumBeams-1:0]                  position_q;
  addr_t   [   NumBeams-1:0]                  ahead_addr_q;
  sample_t [   NumBeams-1:0][            3:0] window_q;
  sample_t [   NumBeams-1:0][            1:0] fetch_q;
  sample_t [   NumBeams-1:0][            1:0] fetch_d;
  logic    [   NumBeams-1:0][ PhaseWidth-1:0] phase_out_q;
  logic    [   NumBeams-1:0][WeightWidth-1:0] weight_out_q;
  logic    [   NumBeams-1:0]                  range_q;

  // Ring port
  logic                                       read_q;
  addr_t                                      read_addr_q;
  addr_t                                      read_addr_d;
  addr_t                                      ram_addr;
  logic    [SampleWidth-1:0]                  ram_rdata;

  // Capture the record. The tap data registers carry no reset because every
  // frame loads them before they are used, which saves the larger reset flops.
  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      for (int b = 0; b < NumBeams; b++) begin
        delay_q[b] <= {{(PosWidth - DelayWidth) {tap_i[b].delay[DelayWidth-1]}}, tap_i[b].delay};
        delay_addr_q[b] <= start_addr_i + addr_t'(tap_i[b].delay) - addr_t'(1);
        phase_q[b] <= tap_i[b].phase;
        weight_q[b] <= tap_i[b].weight;
      end
    end
  end

  // Follow the requested delay within the window and ring limits
  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NumBeams; b++) begin
      if (inner_en_i) begin
        inner_q[b] <= follow_i ? clamp(delay_q[b], position_q[b], position_q[b] + pos_t'(2)) :
            delay_q[b];
      end
      if (clamp_en_i) begin
        next_q[b] <= clamp(inner_q[b], low_i, high_i);
      end
      if (good_en_i) begin
        good_q[b] <= (next_q[b] == delay_q[b]);
      end
    end
  end

  // Pick the read address of the next cycle
  always_comb begin
    addr_t base;
    pos_t  delay;
    delay = delay_q[issue_beam_i];
    unique case (issue_kind_i)
      RecPrime0: begin
        if (delay < low_i) base = low_addr_i;
        else if (delay > high_i) base = high_addr_i;
        else base = delay_addr_q[issue_beam_i];
      end
      RecPrime1: base = ahead_addr_q[issue_beam_i] - addr_t'(2);
      default:   base = ahead_addr_q[issue_beam_i];
    endcase
    read_addr_d = base + addr_t'(issue_second_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      read_addr_q <= '0;
    end else begin
      read_q <= issue_i;
      if (issue_i) begin
        read_addr_q <= read_addr_d;
      end
    end
  end

  // Ring, written in slot 0 and read in the other slots
  assign ram_addr = write_i ? write_addr_i : read_addr_q;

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

  // Collect the fetched samples
  always_comb begin
    fetch_d = fetch_q;
    if (load_i) begin
      fetch_d[load_beam_i][load_second_i] = sample_t'(ram_rdata);
    end
  end

  always_ff @(posedge clk_i) begin
    fetch_q <= fetch_d;
  end

  // Shift the windows, which are data loaded by every line's priming
  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NumBeams; b++) begin
      if (prime_shift_i) begin
        window_q[b] <= {fetch_q[b], window_q[b][3:2]};
      end

      if (end_i && end_kind_i == RecPrime1) begin
        window_q[b] <= {fetch_d[b], window_q[b][3:2]};
      end

      if (end_i && end_kind_i == RecSample) begin
        unique case (2'(next_q[b] - position_q[b]))
          2'd1: window_q[b] <= {fetch_d[b][0], window_q[b][3:1]};
          2'd2: window_q[b] <= {fetch_d[b], window_q[b][3:2]};
          default: ;
        endcase
        phase_out_q[b]  <= phase_q[b];
        weight_out_q[b] <= good_q[b] ? weight_q[b] : '0;
      end
    end
  end

  // Update the tap state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= '0;
      ahead_addr_q <= '0;
      range_q <= '0;
    end else begin
      for (int b = 0; b < NumBeams; b++) begin
        if (end_i && end_kind_i == RecSample) begin
          range_q[b] <= !good_q[b] && (weight_q[b] != '0);
        end

        if (end_i && (end_kind_i == RecSample || end_kind_i == RecPrime0)) begin
          position_q[b]   <= next_q[b];
          ahead_addr_q[b] <= start_addr_i + addr_t'(next_q[b]) + addr_t'(3);
        end
      end
    end
  end

  // Drive the windows
  for (genvar b = 0; b < NumBeams; b++) begin : g_out
    assign win_o[b].samples = window_q[b];
    assign win_o[b].phase   = phase_out_q[b];
    assign win_o[b].weight  = weight_out_q[b];
  end

  assign range_o = range_q;

`ifndef SYNTHESIS
  // Shadow the absolute index of every read
  logic [FrameWidth-1:0] newest_q;
  logic [FrameWidth-1:0] read_index_q;
  logic                  newest_valid_q;
  pos_t                  issue_position;

  always_comb begin
    pos_t delay;
    delay = delay_q[issue_beam_i];
    unique case (issue_kind_i)
      RecPrime0: issue_position = clamp(delay, low_i, high_i) - pos_t'(1);
      RecPrime1: issue_position = position_q[issue_beam_i] + pos_t'(1);
      default:   issue_position = position_q[issue_beam_i] + pos_t'(3);
    endcase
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
        read_index_q <= start_frame_i + FrameWidth'(issue_position) + FrameWidth'(issue_second_i);
      end
    end
  end

  // A read never overtakes the write. Both checks are single expressions so
  // that the formal flow, which reads no implication, can prove them as well.
  assert property (@(posedge clk_i)
      !rst_ni || !read_q
      || newest_valid_q && (newest_q - read_index_q) <= FrameWidth'(Cfg.RingDepth - 1));

  // Read addresses match the shadow index
  assert property (@(posedge clk_i)
      !rst_ni || !read_q || read_addr_q == read_index_q[AddrWidth-1:0]);

  // Write and read never meet on the port
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write_i && read_q));

  // Positions advance by zero to two samples
  for (genvar b = 0; b < NumBeams; b++) begin : g_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        end_i && end_kind_i == RecSample && follow_i
        |-> next_q[b] >= position_q[b] && next_q[b] <= position_q[b] + pos_t'(2));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        end_i && end_kind_i == RecSample && !follow_i |-> next_q[b] == position_q[b]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        end_i && end_kind_i != RecIdle |-> next_q[b] >= low_i && next_q[b] <= high_i);
  end
`endif

endmodule
