// Line framing of proof inputs

module szb_formal_line_frame
  import szb_pkg::*;
#(
    parameter int unsigned NumBeams  = 1,
    parameter int unsigned SampleGap = 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  szb_beam_t [NumBeams-1:0] beam_i,
    output logic      [NumBeams-1:0] open_o
);

  localparam int unsigned GapWidth = $clog2(SampleGap + 1);

  // Track the open line and the cycles to the next sample of each beam
  logic [NumBeams-1:0][GapWidth-1:0] gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_o <= '0;
      gap_q  <= '0;
    end else begin
      for (int beam = 0; beam < NumBeams; beam++) begin
        if (beam_i[beam].valid) begin
          open_o[beam] <= !beam_i[beam].last;
          gap_q[beam]  <= GapWidth'(SampleGap - 1);
        end else if (gap_q[beam] != '0) begin
          gap_q[beam] <= gap_q[beam] - 1'b1;
        end
      end
    end
  end

  // Space the samples and start a line only after the last one ended
  always_comb begin
    for (int beam = 0; beam < NumBeams; beam++) begin
      if (rst_ni && beam_i[beam].valid) begin
        assume (gap_q[beam] == '0);
        assume (beam_i[beam].first == !open_o[beam]);
      end
    end
  end

endmodule
