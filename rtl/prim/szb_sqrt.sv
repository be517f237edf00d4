// Pipelined integer square root

module szb_sqrt #(
    parameter  int unsigned RootWidth    = 27,
    parameter  int unsigned TagWidth     = 1,
    parameter  int unsigned BitsPerStage = 1,
    localparam int unsigned InWidth      = 2 * RootWidth
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 valid_i,
    input  logic [  InWidth-1:0] radicand_i,
    input  logic [ TagWidth-1:0] tag_i,
    output logic                 busy_o,
    output logic                 valid_o,
    output logic [RootWidth-1:0] root_o,
    output logic [ TagWidth-1:0] tag_o
);

  localparam int unsigned RemWidth = RootWidth + 2;

  // Split the step arrays, because grouped steps chain their elements without a register
  logic                 valid_s    [RootWidth+1]  /* verilator split_var */;
  logic [  InWidth-1:0] radicand_s [RootWidth+1]  /* verilator split_var */;
  logic [RootWidth-1:0] root_s     [RootWidth+1]  /* verilator split_var */;
  logic [ RemWidth-1:0] remainder_s[RootWidth+1]  /* verilator split_var */;
  logic [ TagWidth-1:0] tag_s      [RootWidth+1]  /* verilator split_var */;
  logic [RootWidth-1:0] held;

  assign valid_s[0]     = valid_i;
  assign radicand_s[0]  = radicand_i;
  assign root_s[0]      = '0;
  assign remainder_s[0] = '0;
  assign tag_s[0]       = tag_i;

  // Resolve one root bit per step, most significant first
  for (genvar i = 0; i < RootWidth; i++) begin : g_bit
    localparam int unsigned Bit = RootWidth - 1 - i;
    localparam bit Registered = ((i + 1) % BitsPerStage == 0) || (i == RootWidth - 1);

    logic [RemWidth-1:0] shifted;
    logic [RemWidth-1:0] trial;
    logic [RemWidth:0] difference;
    logic [RemWidth-1:0] remainder_next;
    logic [RootWidth-1:0] root_next;

    assign shifted = {remainder_s[i][RemWidth-3:0], radicand_s[i][2*Bit+1-:2]};
    assign trial = RemWidth'({root_s[i], 2'b01});
    assign difference = {1'b0, shifted} - {1'b0, trial};
    assign remainder_next = difference[RemWidth] ? shifted : difference[RemWidth-1:0];
    assign root_next = {root_s[i][RootWidth-2:0], !difference[RemWidth]};

    if (Registered) begin : g_register
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_s[i+1] <= 1'b0;
        end else begin
          valid_s[i+1] <= valid_s[i];
        end
      end

      // Data follow the valid bit, so they need no reset
      always_ff @(posedge clk_i) begin
        radicand_s[i+1]  <= radicand_s[i];
        remainder_s[i+1] <= remainder_next;
        root_s[i+1]      <= root_next;
        tag_s[i+1]       <= tag_s[i];
      end

      assign held[i] = valid_s[i+1];
    end else begin : g_pass
      assign valid_s[i+1]     = valid_s[i];
      assign radicand_s[i+1]  = radicand_s[i];
      assign remainder_s[i+1] = remainder_next;
      assign root_s[i+1]      = root_next;
      assign tag_s[i+1]       = tag_s[i];
      assign held[i]          = 1'b0;
    end
  end

  // Report roots in flight
  assign busy_o  = |held;
  assign valid_o = valid_s[RootWidth];
  assign root_o  = root_s[RootWidth];
  assign tag_o   = tag_s[RootWidth];

`ifndef SYNTHESIS
  // Assertions sample the asynchronous reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (RootWidth >= 2 && BitsPerStage >= 1)
    else $fatal(1, "szb_sqrt needs a root of two or more bits and one or more bits per stage");
  end

  // Root is the exact floor square root
  localparam int unsigned CheckWidth = InWidth + 2;
  logic [CheckWidth-1:0] root_square;
  logic [CheckWidth-1:0] next_square;
  logic [CheckWidth-1:0] radicand_out;

  assign root_square  = CheckWidth'(root_o) * CheckWidth'(root_o);
  assign next_square  = root_square + (CheckWidth'(root_o) << 1) + 1'b1;
  assign radicand_out = CheckWidth'(radicand_s[RootWidth]);

  property p_root_exact;
    @(posedge clk_i) disable iff (!rst_ni)
      valid_o |-> root_square <= radicand_out && next_square > radicand_out;
  endproperty
  a_root_exact :
  assert property (p_root_exact);

  // Busy covers every root still in the pipeline
  property p_busy_output;
    @(posedge clk_i) disable iff (!rst_ni) valid_o |-> busy_o;
  endproperty
  a_busy_output :
  assert property (p_busy_output);
`endif

endmodule
