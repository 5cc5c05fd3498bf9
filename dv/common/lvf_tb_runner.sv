// Harness clock and completion

module lvf_tb_runner #(
    parameter string       NAME        = "lvf_tb",
    parameter int unsigned HARNESSES   = 1,
    parameter int unsigned CYCLE_LIMIT = 1000
) (
    output logic                 clk,
    input  logic [HARNESSES-1:0] done
);

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Wait for all harnesses, with a cycle watchdog
  initial begin
    int unsigned cycles;
    cycles = 0;
    while (&done !== 1'b1) begin
      @(posedge clk);
      cycles++;
      if (cycles == CYCLE_LIMIT) begin
        $fatal(1, "watchdog: harnesses not done after %0d cycles", CYCLE_LIMIT);
      end
    end
    $display("%s: done after %0d cycles", NAME, cycles);
    $finish;
  end

endmodule
