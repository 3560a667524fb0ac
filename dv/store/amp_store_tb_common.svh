// Verdict, watchdog and random helpers shared by the unit testbenches. The including module
// declares clk and WatchdogCycles.

// ---------------------------------------------------------------------------
// RESULT
// ---------------------------------------------------------------------------
int unsigned errors = 0;
string first_error = "";
longint cycle = 0;
int unsigned seed = 1;
string test_name = "all";

function automatic void fail(string text);
  if (errors == 0) first_error = text;
  errors++;
  $display("ERROR: cycle %0d: %s", cycle, text);
  if (errors >= 20) begin
    $display("TEST FAILED: %0d errors, first at %s", errors, first_error);
    $fatal(1, "too many errors");
  end
endfunction

task automatic finish_test();
  if (errors == 0) begin
    $display("TEST PASSED");
    $finish;
  end else begin
    $display("TEST FAILED: %0d errors, first at %s", errors, first_error);
    $fatal(1, "test failed");
  end
endtask

initial begin : watchdog
  longint unsigned limit;
  if (!$value$plusargs("cycles=%d", limit)) limit = WatchdogCycles;
  repeat (limit) @(posedge clk);
  $display("TEST FAILED: watchdog after %0d cycles", limit);
  $fatal(1, "watchdog");
end

// ---------------------------------------------------------------------------
// CYCLES
// ---------------------------------------------------------------------------
// The monitor of the including module checks and updates the models once per
// clock and counts monitor_count; stimulus waits for it, so every step sees
// the models with the cycle just ended applied.
bit in_reset = 1'b1;
longint monitor_count = 0;

task automatic step();
  longint target = monitor_count + 1;
  wait (monitor_count == target);
endtask

// ---------------------------------------------------------------------------
// RANDOM VALUES
// ---------------------------------------------------------------------------
function automatic int unsigned random_below(int unsigned limit);
  return (limit == 0) ? 0 : $urandom % limit;
endfunction

function automatic bit chance(int unsigned percent);
  return ($urandom % 100) < percent;
endfunction

function automatic logic [255:0] random_bits();
  logic [255:0] value;
  for (int i = 0; i < 8; i++) value[32*i+:32] = $urandom;
  return value;
endfunction
