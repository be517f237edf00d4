// Transmit channel group on one waveform port

module szb_txbf_group
  import szb_pkg::*;
#(
    localparam int unsigned GroupSize = 8,
    localparam int unsigned SegmentIndexWidth = $clog2(TxSegments),
    localparam int unsigned SegmentWidth = 16
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           launch_i,
    input  logic                                           cut_i,
    input  logic [        GroupSize-1:0][TxDelayWidth-1:0] delay_i,
    input  logic [        GroupSize-1:0]                   enable_i,
    input  logic [     SegmentWidth-1:0]                   first_segment_i,
    input  logic [$clog2(GroupSize)-1:0]                   turn_i,
    output logic [SegmentIndexWidth-1:0]                   port_addr_o,
    input  logic [     SegmentWidth-1:0]                   port_data_i,
    output logic [        GroupSize-1:0][             1:0] code_o,
    output logic [        GroupSize-1:0]                   busy_o
);

  localparam int unsigned DurationWidth = 14;
  localparam logic [SegmentIndexWidth-1:0] LastSegment = '1;

  logic [GroupSize-1:0] wait_q;
  logic [GroupSize-1:0][TxDelayWidth-1:0] count_q;
  logic [GroupSize-1:0] play_q;
  logic [GroupSize-1:0][SegmentIndexWidth-1:0] segment_q;
  logic [GroupSize-1:0][DurationWidth-1:0] remain_q;
  logic [GroupSize-1:0][1:0] code_q;
  logic [GroupSize-1:0][SegmentWidth-1:0] next_q;
  logic [GroupSize-1:0] next_valid_q;
  logic [GroupSize-1:0] fetch;

  // Cycles left after the first, with short segments stretched to the minimum
  function automatic logic [DurationWidth-1:0] remain_after_first(
      logic [DurationWidth-1:0] duration);
    if (duration < DurationWidth'(TxSegmentMin)) begin
      return DurationWidth'(TxSegmentMin - 1);
    end
    return duration - 1'b1;
  endfunction

  // Serve the channel whose turn it is with its next segment
  assign port_addr_o = segment_q[turn_i] + 1'b1;

  for (genvar j = 0; j < GroupSize; j++) begin : g_fetch
    assign fetch[j] = (turn_i == j) && play_q[j] && !next_valid_q[j]
        && (segment_q[j] != LastSegment);
  end

  // Count out the delay, then step through the segments
  for (genvar j = 0; j < GroupSize; j++) begin : g_channel
    logic [SegmentWidth-1:0] next_segment;

    assign next_segment = next_valid_q[j] ? next_q[j] : port_data_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[j]       <= 1'b0;
        count_q[j]      <= '0;
        play_q[j]       <= 1'b0;
        segment_q[j]    <= '0;
        remain_q[j]     <= '0;
        code_q[j]       <= PulseClamp;
        next_q[j]       <= '0;
        next_valid_q[j] <= 1'b0;
      end else if (cut_i) begin
        wait_q[j]       <= 1'b0;
        play_q[j]       <= 1'b0;
        code_q[j]       <= PulseClamp;
        next_valid_q[j] <= 1'b0;
      end else if (launch_i) begin
        wait_q[j]       <= enable_i[j] && (first_segment_i[DurationWidth-1:0] != '0);
        count_q[j]      <= delay_i[j];
        play_q[j]       <= 1'b0;
        code_q[j]       <= PulseClamp;
        next_valid_q[j] <= 1'b0;
      end else if (wait_q[j]) begin
        if (count_q[j] == '0) begin
          wait_q[j]    <= 1'b0;
          play_q[j]    <= 1'b1;
          segment_q[j] <= '0;
          remain_q[j]  <= remain_after_first(first_segment_i[DurationWidth-1:0]);
          code_q[j]    <= first_segment_i[SegmentWidth-1-:2];
        end else begin
          count_q[j] <= count_q[j] - 1'b1;
        end
      end else if (play_q[j]) begin
        if (remain_q[j] != '0) begin
          remain_q[j] <= remain_q[j] - 1'b1;
          if (fetch[j]) begin
            next_q[j]       <= port_data_i;
            next_valid_q[j] <= 1'b1;
          end
        end else if (segment_q[j] == LastSegment || (next_segment[DurationWidth-1:0] == '0)) begin
          play_q[j]       <= 1'b0;
          code_q[j]       <= PulseClamp;
          next_valid_q[j] <= 1'b0;
        end else begin
          segment_q[j]    <= segment_q[j] + 1'b1;
          remain_q[j]     <= remain_after_first(next_segment[DurationWidth-1:0]);
          code_q[j]       <= next_segment[SegmentWidth-1-:2];
          next_valid_q[j] <= 1'b0;
        end
      end
    end
  end

  assign code_o = code_q;
  assign busy_o = wait_q | play_q;

`ifndef SYNTHESIS
  // The next segment is at hand whenever a segment ends
  for (genvar j = 0; j < GroupSize; j++) begin : g_assert
    property p_next_in_time;
      @(posedge clk_i) disable iff (!rst_ni)
        play_q[j] && remain_q[j] == '0 && segment_q[j] != LastSegment && !cut_i && !launch_i
          |-> next_valid_q[j] || fetch[j];
    endproperty
    a_next_in_time :
    assert property (p_next_in_time);

    // A channel is never waiting and playing at once
    property p_one_phase;
      @(posedge clk_i) disable iff (!rst_ni) !(wait_q[j] && play_q[j]);
    endproperty
    a_one_phase :
    assert property (p_one_phase);

    // An idle channel drives clamp
    property p_idle_clamp;
      @(posedge clk_i) disable iff (!rst_ni) !play_q[j] |-> code_q[j] == PulseClamp;
    endproperty
    a_idle_clamp :
    assert property (p_idle_clamp);
  end
`endif

endmodule
