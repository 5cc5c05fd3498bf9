// Pseudo-LRU testbench

module lvf_plru_tb;

  localparam int unsigned Configs = 8;
  localparam int unsigned Ways[Configs] = '{2, 3, 4, 5, 8, 12, 48, 64};
  localparam int unsigned CycleLimit = 1000;

  logic               clk;
  logic [Configs-1:0] done;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Place one harness for each way count
  for (genvar i = 0; i < Configs; i++) begin : gen_plru
    lvf_plru_harness #(
        .WAYS(Ways[i])
    ) u_harness (
        .clk (clk),
        .done(done[i])
    );
  end

  // Wait for all harnesses, with a cycle watchdog
  initial begin
    int unsigned cycles;
    cycles = 0;
    while (&done !== 1'b1) begin
      @(posedge clk);
      cycles++;
      if (cycles == CycleLimit) begin
        $fatal(1, "watchdog: harnesses not done after %0d cycles", CycleLimit);
      end
    end
    $display("lvf_plru_tb: done after %0d cycles", cycles);
    $finish;
  end

endmodule
