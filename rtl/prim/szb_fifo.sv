// Synchronous FIFO, first-word fall-through

module szb_fifo #(
    parameter int unsigned Depth = 8,
    parameter int unsigned Width = 16,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  push_i,
    input  logic [     Width-1:0] wdata_i,
    output logic                  full_o,
    input  logic                  pop_i,
    output logic [     Width-1:0] rdata_o,
    output logic                  empty_o,
    output logic [CountWidth-1:0] count_o
);

  logic [Width-1:0] mem_q[Depth];
  logic [PtrWidth-1:0] wptr_q;
  logic [PtrWidth-1:0] rptr_q;
  logic [CountWidth-1:0] count_q;
  logic do_push;
  logic do_pop;

  assign do_push = push_i && !full_o;
  assign do_pop  = pop_i && !empty_o;
  assign full_o  = (count_q == CountWidth'(Depth));
  assign empty_o = (count_q == '0);
  assign count_o = count_q;
  assign rdata_o = mem_q[rptr_q];

  // Advance a pointer with wrap
  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    if (ptr == PtrWidth'(Depth - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  // Pointers and occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q  <= '0;
      rptr_q  <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      wptr_q  <= '0;
      rptr_q  <= '0;
      count_q <= '0;
    end else begin
      if (do_push) begin
        wptr_q <= next_ptr(wptr_q);
      end
      if (do_pop) begin
        rptr_q <= next_ptr(rptr_q);
      end
      count_q <= count_q + CountWidth'(do_push) - CountWidth'(do_pop);
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (do_push && !clear_i) begin
      mem_q[wptr_q] <= wdata_i;
    end
  end

`ifndef SYNTHESIS
  property p_no_overflow;
    @(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o || clear_i;
  endproperty
  property p_no_underflow;
    @(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o || clear_i;
  endproperty
  property p_count_bound;
    @(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(Depth);
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);
  a_no_underflow :
  assert property (p_no_underflow);
  a_count_bound :
  assert property (p_count_bound);
`endif

endmodule
