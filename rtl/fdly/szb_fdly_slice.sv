// Fine delay slice of eight elements

module szb_fdly_slice #(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull,
    localparam int unsigned NumBeams = Cfg.NumBeams,
    localparam int unsigned ElemWidth = $clog2(szb_pkg::ElemsPerSlice)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                                         issue_i,
    input logic              [             ElemWidth-1:0]               elem_i,
    input szb_pkg::szb_win_t [szb_pkg::ElemsPerSlice-1:0][NumBeams-1:0] win_i,

    output logic                                                  done_o,
    output logic signed [NumBeams-1:0][szb_pkg::PartialWidth-1:0] part_o
);

  import szb_pkg::*;

  localparam logic [ElemWidth-1:0] LastElem = ElemWidth'(ElemsPerSlice - 1);

  szb_win_t [NumBeams-1:0] select_q;
  logic select_valid_q;
  logic select_first_q;
  logic select_last_q;

  logic [NumBeams-1:0] contrib_valid;
  logic [NumBeams-1:0] contrib_first;
  logic [NumBeams-1:0] contrib_last;
  logic signed [ContribWidth-1:0] contrib[NumBeams];

  logic signed [PartialWidth-1:0] part_q[NumBeams];
  logic done_q;

  // Select the element of this slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_valid_q <= 1'b0;
      select_first_q <= 1'b0;
      select_last_q  <= 1'b0;
    end else begin
      select_valid_q <= issue_i;
      select_first_q <= issue_i && (elem_i == '0);
      select_last_q  <= issue_i && (elem_i == LastElem);
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      select_q <= win_i[elem_i];
    end
  end

  // Interpolators, one per beam
  for (genvar b = 0; b < NumBeams; b++) begin : g_beam
    szb_fdly_interp u_interp (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (select_valid_q),
        .first_i  (select_first_q),
        .last_i   (select_last_q),
        .samples_i(select_q[b].samples),
        .phase_i  (select_q[b].phase),
        .weight_i (select_q[b].weight),
        .valid_o  (contrib_valid[b]),
        .first_o  (contrib_first[b]),
        .last_o   (contrib_last[b]),
        .contrib_o(contrib[b])
    );
  end

  // Accumulate the eight elements
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q <= '{default: '0};
      done_q <= 1'b0;
    end else begin
      done_q <= contrib_valid[0] && contrib_last[0];
      for (int b = 0; b < NumBeams; b++) begin
        if (contrib_valid[b]) begin
          part_q[b] <= contrib_first[b] ? PartialWidth'(contrib[b])
                                        : part_q[b] + PartialWidth'(contrib[b]);
        end
      end
    end
  end

  assign done_o = done_q;
  for (genvar b = 0; b < NumBeams; b++) begin : g_part
    assign part_o[b] = part_q[b];
  end

  // Check that eight full-scale contributions fit the partial sum
  if (ElemsPerSlice * (1 << (ContribWidth - 1)) > (1 << (PartialWidth - 1))) begin : g_width_check
    $error("partial sum too narrow for the slice");
  end

`ifndef SYNTHESIS
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */

  // Elements arrive in order, one per cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_i && elem_i != LastElem |=> issue_i && elem_i == $past(
      elem_i
  ) + 1'b1);

  // Beams move in step
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      contrib_valid == {NumBeams{contrib_valid[0]}}
      && contrib_first == {NumBeams{contrib_first[0]}}
      && contrib_last == {NumBeams{contrib_last[0]}});

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
