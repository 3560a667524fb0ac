// Clock, error count, watchdog and final verdict shared by the front-end testbenches.
// The including module declares ClockPeriod, WatchdogCycles and clk.

initial clk = 1'b0;
always #(ClockPeriod / 2) clk = ~clk;

int unsigned     errors = 0;
longint unsigned cycle = 0;
string           first_error;

// Errors are printed and counted here and raised once at the end, because Verilator
// stops at the first $error and would leave no verdict line.
function automatic void fail(input string message);
  errors++;
  if (errors == 1) first_error = message;
  if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
endfunction

always @(posedge clk) cycle <= cycle + 1;

initial begin : watchdog
  repeat (WatchdogCycles) @(posedge clk);
  $display("TEST FAILED: watchdog expired");
  $fatal(1, "watchdog");
end

task automatic finish_test();
  if (errors == 0) begin
    $display("TEST PASSED");
    $finish;
  end else begin
    $display("TEST FAILED: %s", first_error);
    $fatal(1, "%0d errors", errors);
  end
endtask
