// Clock, watchdog and step of the configuration unit testbenches

// A testbench sets Watchdog and includes szb_unit_check.svh before this file.
logic clk;
longint unsigned cycle;

initial begin
  clk   = 1'b0;
  cycle = 0;
  forever #1 clk = ~clk;
end

// Stop a run that hangs
always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > Watchdog) check_abort($sformatf("watchdog after %0d cycles", cycle));
end

// Wait for falling edges
task automatic step(input int unsigned count = 1);
  repeat (count) @(negedge clk);
endtask
