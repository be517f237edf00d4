// DMA free buffer pool

module szb_dma_pool
  import szb_dma_pkg::*;
#(
    parameter int unsigned Depth = MaxPoolDepth
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,
    input  logic                         fetch_push_i,
    input  buffer_t                      fetch_buffer_i,
    input  logic                         return_push_i,
    input  buffer_t                      return_buffer_i,
    input  logic                         pop_i,
    output logic                         valid_o,
    output buffer_t                      head_o,
    output logic    [PoolCountWidth-1:0] count_o
);

  localparam int unsigned PtrWidth = $clog2(Depth);

  buffer_t entry_q[Depth];
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [PoolCountWidth-1:0] count_q;
  logic [PtrWidth-1:0] second_ptr;
  logic [PtrWidth-1:0] write_next;

  // Advance a pointer with wrap
  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    if (ptr == PtrWidth'(Depth - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  assign valid_o = (count_q != '0);
  assign head_o = entry_q[read_ptr_q];
  assign count_o = count_q;
  assign second_ptr = fetch_push_i ? next_ptr(write_ptr_q) : write_ptr_q;
  assign write_next = return_push_i ? next_ptr(second_ptr) : second_ptr;

  // Pointers and occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (clear_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      write_ptr_q <= write_next;
      read_ptr_q <= pop_i ? next_ptr(read_ptr_q) : read_ptr_q;
      count_q <= count_q + PoolCountWidth'(fetch_push_i) + PoolCountWidth'(return_push_i)
          - PoolCountWidth'(pop_i);
    end
  end

  // Store up to two buffers per cycle
  always_ff @(posedge clk_i) begin
    if (fetch_push_i && !clear_i) begin
      entry_q[write_ptr_q] <= fetch_buffer_i;
    end
    if (return_push_i && !clear_i) begin
      entry_q[second_ptr] <= return_buffer_i;
    end
  end

`ifndef SYNTHESIS
  // Pool never overflows or underflows
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !clear_i |-> (32'(count_q) + 32'(fetch_push_i) + 32'(return_push_i) - 32'(pop_i)
      <= Depth));
  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> valid_o);
`endif

endmodule
