// Pseudo-LRU testbench

module lvf_plru_tb;

  localparam int unsigned Configs = 8;
  localparam int unsigned Ways[Configs] = '{2, 3, 4, 5, 8, 12, 48, 64};
  localparam int unsigned CycleLimit = 1000;

  logic               clk;
  logic [Configs-1:0] done;

  lvf_tb_runner #(
      .NAME       ("lvf_plru_tb"),
      .HARNESSES  (Configs),
      .CYCLE_LIMIT(CycleLimit)
  ) u_runner (
      .clk (clk),
      .done(done)
  );

  // Place one harness for each way count
  for (genvar i = 0; i < Configs; i++) begin : gen_plru
    lvf_plru_harness #(
        .WAYS(Ways[i])
    ) u_harness (
        .clk (clk),
        .done(done[i])
    );
  end

endmodule
