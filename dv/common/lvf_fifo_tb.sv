// FIFO testbench

module lvf_fifo_tb;

  localparam int unsigned Configs = 5;
  localparam int unsigned Depth[Configs] = '{1, 2, 3, 4, 17};
  localparam int unsigned Width[Configs] = '{8, 1, 40, 70, 16};
  localparam int unsigned CycleLimit = 100000;

  logic               clk;
  logic [Configs-1:0] done;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Place one harness for each depth
  for (genvar i = 0; i < Configs; i++) begin : gen_fifo
    lvf_fifo_harness #(
        .DEPTH(Depth[i]),
        .WIDTH(Width[i])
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
    $display("lvf_fifo_tb: done after %0d cycles", cycles);
    $finish;
  end

endmodule
