// Pipelined integer square root

module szb_sqrt #(
    parameter  int unsigned InWidth  = 54,
    localparam int unsigned OutWidth = InWidth / 2
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                valid_i,
    input  logic [ InWidth-1:0] radicand_i,
    output logic                valid_o,
    output logic [OutWidth-1:0] root_o
);

  localparam int unsigned RemWidth = OutWidth + 2;

  logic                valid_q    [OutWidth+1];
  logic [ InWidth-1:0] radicand_q [OutWidth+1];
  logic [OutWidth-1:0] root_q     [OutWidth+1];
  logic [RemWidth-1:0] remainder_q[OutWidth+1];

  assign valid_q[0]     = valid_i;
  assign radicand_q[0]  = radicand_i;
  assign root_q[0]      = '0;
  assign remainder_q[0] = '0;

  // Resolve one root bit per stage, most significant first
  for (genvar i = 0; i < OutWidth; i++) begin : g_stage
    localparam int unsigned Bit = OutWidth - 1 - i;

    logic [RemWidth-1:0] shifted;
    logic [RemWidth-1:0] trial;
    logic [  RemWidth:0] difference;

    assign shifted = {remainder_q[i][RemWidth-3:0], radicand_q[i][2*Bit+1-:2]};
    assign trial = RemWidth'({root_q[i], 2'b01});
    assign difference = {1'b0, shifted} - {1'b0, trial};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i+1] <= 1'b0;
      end else begin
        valid_q[i+1] <= valid_q[i];
      end
    end

    always_ff @(posedge clk_i) begin
      radicand_q[i+1] <= radicand_q[i];
      if (!difference[RemWidth]) begin
        remainder_q[i+1] <= difference[RemWidth-1:0];
        root_q[i+1] <= {root_q[i][OutWidth-2:0], 1'b1};
      end else begin
        remainder_q[i+1] <= shifted;
        root_q[i+1] <= {root_q[i][OutWidth-2:0], 1'b0};
      end
    end
  end

  assign valid_o = valid_q[OutWidth];
  assign root_o  = root_q[OutWidth];

`ifndef SYNTHESIS
  // Assertions sample the asynchronous reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (InWidth % 2 == 0)
    else $fatal(1, "szb_sqrt needs an even input width");
  end

  // Root is the exact floor square root
  localparam int unsigned CheckWidth = InWidth + 2;
  logic [CheckWidth-1:0] root_square;
  logic [CheckWidth-1:0] next_square;
  logic [CheckWidth-1:0] radicand_out;

  assign root_square  = CheckWidth'(root_o) * CheckWidth'(root_o);
  assign next_square  = root_square + (CheckWidth'(root_o) << 1) + 1'b1;
  assign radicand_out = CheckWidth'(radicand_q[OutWidth]);

  property p_root_exact;
    @(posedge clk_i) disable iff (!rst_ni)
      valid_o |-> root_square <= radicand_out && next_square > radicand_out;
  endproperty
  a_root_exact :
  assert property (p_root_exact);
`endif

endmodule
