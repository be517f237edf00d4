// Reset synchronizer

module szb_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic restart_i,
    output logic rst_no,
    output logic restart_rst_no
);

  logic meta_q;
  logic sync_q;
  logic restart_q;

  // Assert at once, release after two edges. The restart output takes the same first stage,
  // so that both outputs leave the block reset in the same cycle, and a restart request holds
  // it low for the next cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q    <= 1'b0;
      sync_q    <= 1'b0;
      restart_q <= 1'b0;
    end else begin
      meta_q    <= 1'b1;
      sync_q    <= meta_q;
      restart_q <= meta_q && !restart_i;
    end
  end

  assign rst_no = sync_q;
  assign restart_rst_no = restart_q;

`ifndef SYNTHESIS
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */

  // The restart output follows the block reset out of it, and a request for exactly one cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(sync_q) |-> $rose(restart_q));

  assert property (@(posedge clk_i) disable iff (!sync_q) restart_i |=> !restart_q);

  assert property (@(posedge clk_i) disable iff (!sync_q) !restart_q |-> $past(restart_i));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
