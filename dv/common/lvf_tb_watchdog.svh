// Unit testbench cycle watchdog

// The including module declares WATCHDOG_CYCLES and includes lvf_tb_run.svh.
// Include this after the main initial block, because the order of the initial
// blocks sets the random seed each one draws.

  // Cycle watchdog
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = WATCHDOG_CYCLES;
    wait (cycle >= limit);
    $error("watchdog: %0d cycles", limit);
    $display("FAIL %s seed %0d: watchdog", test_name, seed);
    $fatal(1, "watchdog");
  end
