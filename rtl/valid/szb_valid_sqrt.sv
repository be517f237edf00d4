// Pipelined integer square root

module szb_valid_sqrt #(
    parameter  int unsigned RootWidth = 24,
    parameter  int unsigned TagWidth  = 1,
    localparam int unsigned RadWidth  = 2 * RootWidth
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 valid_i,
    input  logic [ RadWidth-1:0] radicand_i,
    input  logic [ TagWidth-1:0] tag_i,
    output logic                 busy_o,
    output logic                 valid_o,
    output logic [RootWidth-1:0] root_o,
    output logic [ TagWidth-1:0] tag_o
);

  localparam int unsigned RemWidth = RootWidth + 2;

  // One root bit per stage, from the top
  logic                 valid_q[RootWidth+1];
  logic [ RadWidth-1:0] rest_q [RootWidth+1];
  logic [ RemWidth-1:0] rem_q  [RootWidth+1];
  logic [RootWidth-1:0] root_q [RootWidth+1];
  logic [ TagWidth-1:0] tag_q  [RootWidth+1];

  assign valid_q[0] = valid_i;
  assign rest_q[0]  = radicand_i;
  assign rem_q[0]   = '0;
  assign root_q[0]  = '0;
  assign tag_q[0]   = tag_i;

  for (genvar i = 0; i < RootWidth; i++) begin : g_stage
    logic [RemWidth-1:0] shifted;
    logic [RemWidth-1:0] trial;

    // Bring down the next two bits and try the next root bit
    assign shifted = {rem_q[i][RemWidth-3:0], rest_q[i][RadWidth-1-:2]};
    assign trial   = {root_q[i][RootWidth-1:0], 2'b01};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i+1] <= 1'b0;
      end else begin
        valid_q[i+1] <= valid_q[i];
      end
    end

    // Data follow the token, so they need no reset
    always_ff @(posedge clk_i) begin
      rest_q[i+1] <= {rest_q[i][RadWidth-3:0], 2'b00};
      tag_q[i+1]  <= tag_q[i];
      if (shifted >= trial) begin
        rem_q[i+1]  <= shifted - trial;
        root_q[i+1] <= {root_q[i][RootWidth-2:0], 1'b1};
      end else begin
        rem_q[i+1]  <= shifted;
        root_q[i+1] <= {root_q[i][RootWidth-2:0], 1'b0};
      end
    end
  end

  // Tokens in flight
  always_comb begin
    busy_o = 1'b0;
    for (int i = 1; i <= RootWidth; i++) begin
      busy_o = busy_o || valid_q[i];
    end
  end

  assign valid_o = valid_q[RootWidth];
  assign root_o  = root_q[RootWidth];
  assign tag_o   = tag_q[RootWidth];

endmodule
