// Pipelined adder tree over the slice partials

module szb_sum_tree #(
    parameter int unsigned NumInputs = 16,
    parameter int unsigned InputWidth = 20,
    localparam int unsigned Levels = (NumInputs > 1) ? $clog2(NumInputs) : 0,
    localparam int unsigned OutputWidth = InputWidth + Levels
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                          valid_i,
    input  logic        [  NumInputs-1:0][InputWidth-1:0] data_i,
    output logic                                          valid_o,
    output logic signed [OutputWidth-1:0]                 sum_o
);

  localparam int unsigned Leaves = 1 << Levels;

  for (genvar l = 0; l <= Levels; l++) begin : g_level
    localparam int unsigned Nodes = Leaves >> l;
    logic valid;
    logic signed [OutputWidth-1:0] node[Nodes];

    if (l == 0) begin : g_leaves
      // Sign-extend the inputs and pad to a power of two
      assign valid = valid_i;
      for (genvar n = 0; n < Nodes; n++) begin : g_node
        if (n < NumInputs) begin : g_input
          logic signed [InputWidth-1:0] leaf;
          assign leaf = data_i[n];
          assign node[n] = OutputWidth'(leaf);
        end else begin : g_pad
          assign node[n] = '0;
        end
      end
    end else begin : g_add
      // Add one level per stage
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid <= 1'b0;
          node  <= '{default: '0};
        end else begin
          valid <= g_level[l-1].valid;
          if (g_level[l-1].valid) begin
            for (int n = 0; n < Nodes; n++) begin
              node[n] <= g_level[l-1].node[2*n] + g_level[l-1].node[2*n+1];
            end
          end
        end
      end
    end
  end

  assign valid_o = g_level[Levels].valid;
  assign sum_o   = g_level[Levels].node[0];

endmodule
