// Fine delay and apodization

module szb_fdly #(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull,
    localparam int unsigned NumSlices = Cfg.NumChannels / szb_pkg::ElemsPerSlice
) (
    input logic                                                       clk_i,
    input logic                                                       rst_ni,
    // Only the slot of the time base is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input szb_pkg::szb_time_t                                         time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                       win_valid_i,
    input szb_pkg::szb_line_t                                         win_line_i,
    input szb_pkg::szb_win_t  [Cfg.NumChannels-1:0][Cfg.NumBeams-1:0] win_i,
    input logic               [   Cfg.NumBeams-1:0]                   win_delay_range_i,
    input logic                                                       win_rx_error_i,

    output logic part_valid_o,
    output szb_pkg::szb_line_t part_line_o,
    output logic signed [NumSlices-1:0][Cfg.NumBeams-1:0][szb_pkg::PartialWidth-1:0] part_sum_o,
    output logic [Cfg.NumBeams-1:0] part_delay_range_o,
    output logic part_rx_error_o
);

  import szb_pkg::*;

  localparam int unsigned NumBeams = Cfg.NumBeams;
  localparam int unsigned ElemWidth = $clog2(ElemsPerSlice);
  localparam logic [SlotWidth-1:0] LastElemSlot = SlotWidth'(ElemsPerSlice - 1);

  logic run_q;
  logic issue;
  logic [ElemWidth-1:0] elem;

  // Line state of the frame in the slices and of the frame at the output
  szb_line_t line_q;
  logic [NumBeams-1:0] range_q;
  logic rx_error_q;
  szb_line_t tail_line_q;
  logic [NumBeams-1:0] tail_range_q;
  logic tail_rx_error_q;

  logic [NumSlices-1:0] slice_done;
  logic signed [NumSlices-1:0][NumBeams-1:0][PartialWidth-1:0] slice_part;

  logic part_valid_q;
  szb_line_t part_line_q;
  logic signed [NumSlices-1:0][NumBeams-1:0][PartialWidth-1:0] part_sum_q;
  logic [NumBeams-1:0] part_range_q;
  logic part_rx_error_q;

  // Walk the eight elements in slots 0 to 7
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else if (win_valid_i) begin
      run_q <= 1'b1;
    end else if (time_i.slot == LastElemSlot) begin
      run_q <= 1'b0;
    end
  end

  assign issue = win_valid_i || (run_q && time_i.slot <= LastElemSlot);
  assign elem  = time_i.slot[ElemWidth-1:0];

  // Keep the line record until the partials are out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
      range_q <= '0;
      rx_error_q <= 1'b0;
      tail_line_q <= '0;
      tail_range_q <= '0;
      tail_rx_error_q <= 1'b0;
    end else begin
      if (win_valid_i) begin
        line_q <= win_line_i;
        range_q <= win_delay_range_i;
        rx_error_q <= win_rx_error_i;
      end
      if (issue && elem == ElemWidth'(ElemsPerSlice - 1)) begin
        tail_line_q <= line_q;
        tail_range_q <= range_q;
        tail_rx_error_q <= rx_error_q;
      end
    end
  end

  // Slices
  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    szb_fdly_slice #(
        .Cfg(Cfg)
    ) u_slice (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .issue_i(issue),
        .elem_i (elem),
        .win_i  (win_i[s*ElemsPerSlice+:ElemsPerSlice]),
        .done_o (slice_done[s]),
        .part_o (slice_part[s])
    );
  end

  // Register the partials of every slice
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= 1'b0;
      part_line_q <= '0;
      part_sum_q <= '0;
      part_range_q <= '0;
      part_rx_error_q <= 1'b0;
    end else begin
      part_valid_q <= slice_done[0];
      if (slice_done[0]) begin
        part_line_q <= tail_line_q;
        part_sum_q <= slice_part;
        part_range_q <= tail_range_q;
        part_rx_error_q <= tail_rx_error_q;
      end
    end
  end

  assign part_valid_o = part_valid_q;
  assign part_line_o = part_line_q;
  assign part_sum_o = part_sum_q;
  assign part_delay_range_o = part_range_q;
  assign part_rx_error_o = part_rx_error_q;

`ifndef SYNTHESIS
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */

  // Windows arrive in slot 0, at most once per frame
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_valid_i |-> time_i.slot == '0);

  // Slices move in step
  assert property (@(posedge clk_i) disable iff (!rst_ni) slice_done == {NumSlices{slice_done[0]}});

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
