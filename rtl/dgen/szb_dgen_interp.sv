// Interpolation slice

module szb_dgen_interp #(
    parameter  int unsigned NumBeams    = 4,
    parameter  int unsigned RootLanes   = 4,
    parameter  int unsigned ElemWidth   = 7,
    parameter  int unsigned SliceIndex  = 0,
    parameter  int unsigned AccumWidth  = 28,
    parameter  int unsigned StepWidth   = 16,
    localparam int unsigned Elems       = szb_pkg::ElemsPerSlice,
    localparam int unsigned WeightWidth = szb_pkg::WeightWidth,
    localparam int unsigned LaneBeams   = NumBeams / RootLanes,
    localparam int unsigned GroupWidth  = LaneBeams > 1 ? $clog2(LaneBeams) : 1
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                write_valid_i,
    input  logic                                                write_init_i,
    input  logic                                                write_bank_i,
    input  logic              [GroupWidth-1:0]                  write_group_i,
    input  logic              [ ElemWidth-1:0]                  write_elem_i,
    input  logic              [ RootLanes-1:0][ AccumWidth-1:0] write_accum_i,
    input  logic              [ RootLanes-1:0][  StepWidth-1:0] write_step_i,
    input  logic              [ RootLanes-1:0][WeightWidth-1:0] write_weight_i,
    input  logic              [     Elems-1:0]                  advance_i,
    input  logic                                                advance_bank_i,
    input  logic                                                load_i,
    input  logic                                                load_bank_i,
    input  logic                                                load_zero_i,
    output szb_pkg::szb_tap_t [     Elems-1:0][   NumBeams-1:0] tap_o
);

  import szb_pkg::*;

  localparam int unsigned LocalWidth = $clog2(Elems);

  logic     [ AccumWidth-1:0]               accum_q [Elems][NumBeams];
  logic     [  StepWidth-1:0]               step_q  [    2][   Elems] [NumBeams];
  logic     [WeightWidth-1:0]               weight_q[    2][   Elems] [NumBeams];
  szb_tap_t [      Elems-1:0][NumBeams-1:0] tap_q;

  localparam int unsigned SliceWidth = ElemWidth - LocalWidth;

  logic                  write_hit;
  logic                  write_fill;
  logic [LocalWidth-1:0] write_local;
  logic [SliceWidth-1:0] write_slice;

  assign write_slice = write_elem_i[ElemWidth-1:LocalWidth];
  assign write_hit   = write_valid_i && write_slice == SliceWidth'(SliceIndex);
  assign write_local = write_elem_i[LocalWidth-1:0];
  assign write_fill  = write_hit && !write_init_i;

  // Select the element of this slot
  logic                  advance_any;
  logic [LocalWidth-1:0] advance_local;

  always_comb begin
    advance_any   = |advance_i;
    advance_local = '0;
    for (int j = 0; j < Elems; j++) begin
      if (advance_i[j]) begin
        advance_local = LocalWidth'(j);
      end
    end
  end

  for (genvar b = 0; b < NumBeams; b++) begin : g_beam
    localparam int unsigned Lane = b % RootLanes;
    localparam int unsigned Group = b / RootLanes;
    logic                  beam_hit;
    logic [AccumWidth-1:0] advanced;

    // Take the beam from its lane when its group is written
    assign beam_hit = write_hit && write_group_i == GroupWidth'(Group);

    // Advance one depth, one element per slot and one adder per beam
    assign advanced = accum_q[advance_local][b]
                      + AccumWidth'(signed'(step_q[advance_bank_i][advance_local][b]));

    for (genvar j = 0; j < Elems; j++) begin : g_elem
      always_ff @(posedge clk_i) begin
        if (beam_hit && write_init_i && write_local == LocalWidth'(j)) begin
          accum_q[j][b] <= write_accum_i[Lane];
        end else if (advance_any && advance_local == LocalWidth'(j)) begin
          accum_q[j][b] <= advanced;
        end
      end

      // Fill the bank of the next segment
      for (genvar k = 0; k < 2; k++) begin : g_bank
        always_ff @(posedge clk_i) begin
          if (beam_hit && write_fill && write_local == LocalWidth'(j) && write_bank_i == k[0]) begin
            step_q[k][j][b]   <= write_step_i[Lane];
            weight_q[k][j][b] <= write_weight_i[Lane];
          end
        end
      end

      // Present all taps together
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          tap_q[j][b] <= '0;
        end else if (load_i) begin
          tap_q[j][b].delay  <= accum_q[j][b][AccumWidth-1-:DelayWidth];
          tap_q[j][b].phase  <= accum_q[j][b][AccumWidth-1-DelayWidth-:PhaseWidth];
          tap_q[j][b].weight <= load_zero_i ? '0 : weight_q[load_bank_i][j][b];
        end
      end
    end
  end

  assign tap_o = tap_q;

`ifndef SYNTHESIS
  // Assertions sample the asynchronous reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  // At most one element advances per cycle
  property p_advance_onehot;
    @(posedge clk_i) disable iff (!rst_ni) $onehot0(
        advance_i
    );
  endproperty
  a_advance_onehot :
  assert property (p_advance_onehot);

  // Every write names a group of the lanes' beams
  property p_write_group;
    @(posedge clk_i) disable iff (!rst_ni) write_valid_i |-> int'(write_group_i) < LaneBeams;
  endproperty
  a_write_group :
  assert property (p_write_group);

  // Outputs never change while an element advances
  property p_load_apart;
    @(posedge clk_i) disable iff (!rst_ni) load_i |-> advance_i == '0;
  endproperty
  a_load_apart :
  assert property (p_load_apart);

  // The running bank is never written
  property p_bank_apart;
    @(posedge clk_i) disable iff (!rst_ni)
      write_fill && advance_i != '0 |-> write_bank_i != advance_bank_i;
  endproperty
  a_bank_apart :
  assert property (p_bank_apart);
`endif

endmodule
