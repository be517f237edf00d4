// Unit test checks and verdict

// A testbench sets UnitName and UnitErrorsShown, then includes this file in its module.
// It can give its verdict on checks_made when it has no count of its own.
int errors = 0;
longint checks_made = 0;

// Count an error and print the first ones
function automatic void check_fail(string message);
  errors++;
  if (errors <= UnitErrorsShown) $display("%s: ERROR %s", UnitName, message);
endfunction

// Count the check, and an error unless the condition holds
function automatic void check(bit condition, string message);
  checks_made++;
  if (!condition) check_fail(message);
endfunction

// Stop at once on a fault that leaves nothing to check
function automatic void check_abort(string message);
  $display("%s: FAIL %s", UnitName, message);
  $fatal(1, "%s: FAIL", UnitName);
endfunction

// Pass only when something was checked and no error was counted
task automatic check_verdict(longint checked);
  if (errors == 0 && checked > 0) begin
    $display("%s: PASS, %0d checked", UnitName, checked);
    $finish;
  end else begin
    $display("%s: FAIL, %0d checked, %0d errors", UnitName, checked, errors);
    $fatal(1, "%s: FAIL", UnitName);
  end
endtask
