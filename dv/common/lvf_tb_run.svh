// Unit testbench clock, run state and verdict

// The including module declares clk and ERROR_LIMIT.

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Run state

  string           test_name;
  int unsigned     seed;
  int unsigned     errors;
  longint unsigned cycle;

  function automatic void fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
    if (errors >= ERROR_LIMIT) begin
      $display("FAIL %s seed %0d: stopping after %0d errors", test_name, seed, errors);
      $fatal(1, "error limit");
    end
  endfunction

  function automatic void require(string name, longint unsigned count, longint unsigned minimum);
    if (count < minimum)
      fail($sformatf("scenario %s reached %0d times, at least %0d needed", name, count, minimum));
    else $display("%s: scenario %s reached %0d times", test_name, name, count);
  endfunction

  // Read the test name and seed
  function automatic void read_run_args(string default_test);
    if (!$value$plusargs("test=%s", test_name)) test_name = default_test;
    if (!$value$plusargs("seed=%d", seed)) seed = lvf_tb_common_pkg::run_seed;
  endfunction

  // Print the verdict
  function automatic void report_verdict();
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d: %0d errors", test_name, seed, errors);
  endfunction
