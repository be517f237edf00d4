// Clock, watchdog and checks shared by the unit testbenches

logic clk;
int unsigned failures;
longint unsigned cycle;

initial begin
  clk = 1'b0;
  failures = 0;
  cycle = 0;
  forever #1 clk = ~clk;
end

// Stop a run that hangs
always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > Watchdog) begin
    $display("FAIL: watchdog after %0d cycles", cycle);
    $fatal(1);
  end
end

task automatic check(input bit ok, input string what);
  if (ok) begin
    $display("ok   %s", what);
  end else begin
    $display("FAIL %s", what);
    failures++;
  end
endtask

task automatic step(input int unsigned count = 1);
  repeat (count) @(negedge clk);
endtask

// Report the failures and end the run
task automatic finish_test(input string name);
  $display("%s: %0d failures", name, failures);
  if (failures != 0) begin
    $display("FAIL");
    $fatal(1);
  end
  $display("PASS");
  $finish;
endtask
