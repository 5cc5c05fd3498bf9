// FIFO testbench

module lvf_fifo_tb;

  localparam int unsigned Configs = 5;
  localparam int unsigned Depth[Configs] = '{1, 2, 3, 4, 17};
  localparam int unsigned Width[Configs] = '{8, 1, 40, 70, 16};
  localparam int unsigned CycleLimit = 100000;

  logic               clk;
  logic [Configs-1:0] done;

  lvf_tb_runner #(
      .NAME       ("lvf_fifo_tb"),
      .HARNESSES  (Configs),
      .CYCLE_LIMIT(CycleLimit)
  ) u_runner (
      .clk (clk),
      .done(done)
  );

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

endmodule
