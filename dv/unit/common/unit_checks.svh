// Unit testbench error count and watchdog

  // Count an error and print the first 30
  function automatic void fail(input string message);
    errors++;
    if (errors <= 30) begin
      $display("ERROR: %s", message);
    end
  endfunction

  // Stop a test that hangs
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("ERROR: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end
