// RAM wrapper testbench

module lvf_sram_tb;

  localparam int unsigned Configs1rw = 7;
  localparam int unsigned Configs1r1w = 5;
  localparam int unsigned Depth1rw[Configs1rw] = '{16, 100, 256, 64, 1024, 4096, 200};
  localparam int unsigned Width1rw[Configs1rw] = '{8, 20, 32, 300, 70, 39, 45};
  localparam int unsigned Depth1r1w[Configs1r1w] = '{32, 128, 64, 256, 100};
  localparam int unsigned Width1r1w[Configs1r1w] = '{16, 64, 100, 46, 70};
  localparam int unsigned CycleLimit = 200000;

  logic                   clk;
  logic [ Configs1rw-1:0] done_1rw;
  logic [Configs1r1w-1:0] done_1r1w;

  lvf_tb_runner #(
      .NAME       ("lvf_sram_tb"),
      .HARNESSES  (Configs1rw + Configs1r1w),
      .CYCLE_LIMIT(CycleLimit)
  ) u_runner (
      .clk (clk),
      .done({done_1r1w, done_1rw})
  );

  // Place one harness for each shape
  for (genvar i = 0; i < Configs1rw; i++) begin : gen_1rw
    lvf_sram_1rw_harness #(
        .DEPTH(Depth1rw[i]),
        .WIDTH(Width1rw[i])
    ) u_harness (
        .clk (clk),
        .done(done_1rw[i])
    );
  end

  for (genvar i = 0; i < Configs1r1w; i++) begin : gen_1r1w
    lvf_sram_1r1w_harness #(
        .DEPTH(Depth1r1w[i]),
        .WIDTH(Width1r1w[i])
    ) u_harness (
        .clk (clk),
        .done(done_1r1w[i])
    );
  end

endmodule
