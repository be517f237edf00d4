// CRC-32 over 32-bit words

module szb_crc32 (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        clear_i,
    input  logic        valid_i,
    input  logic [31:0] data_i,
    output logic [31:0] crc_o
);

  localparam logic [31:0] Poly = 32'hEDB8_8320;

  logic [31:0] state_q;

  // Fold one little-endian word, bit 0 first
  function automatic logic [31:0] crc_step(logic [31:0] state, logic [31:0] data);
    logic [31:0] next;
    next = state ^ data;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      next = (next >> 1) ^ (Poly & {32{next[0]}});
    end
    return next;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '1;
    end else if (clear_i) begin
      state_q <= '1;
    end else if (valid_i) begin
      state_q <= crc_step(state_q, data_i);
    end
  end

  assign crc_o = ~state_q;

`ifndef SYNTHESIS
  // Lint counts the disable condition as a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(clear_i && valid_i))
  else $error("szb_crc32: clear and valid together");
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(data_i))
  else $error("szb_crc32: unknown data");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
