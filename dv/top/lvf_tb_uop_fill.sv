// fence.i while a micro-op fill writes its lines

`define LVF_TB_UOP_STATE tb.dut.u_ifu.u_uop_cache.u_state

module lvf_tb_uop_fill
  import lvf_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rd_valid,
    input logic rd_fence_i
);

  localparam int Ways = 8;
  localparam int Blocks = 2;
  localparam int WindowShift = 5;
  localparam int SetMask = 31;

  // Knobs
  bit        enabled = 0;

  // State
  int        block_set[Blocks];
  bit        ready = 0;
  logic [Ways-1:0] valid_now[Blocks];
  logic [Ways-1:0] valid_last[Blocks];
  logic [Ways-1:0] valid_before[Blocks];
  int        samples = 0;
  longint    fences = 0;
  longint    reached[Blocks];
  bit        checked = 0;
  int        verbosity = 0;
  int        last_rise[Blocks];

  initial begin
    void'($value$plusargs("uop_fill_reach=%d", enabled));
    void'($value$plusargs("uop_fill_verbose=%d", verbosity));
    foreach (reached[i]) reached[i] = 0;
  end

  function automatic void setup();
    for (int block = 0; block < Blocks; block++) begin
      longint pc = lvf_symbol($sformatf("fill_block_%0d", block));
      if (pc == 0) tb_error($sformatf("uop_fill: the program has no symbol fill_block_%0d", block));
      block_set[block] = int'(pc >> WindowShift) & SetMask;
    end
    ready = 1;
  endfunction

  // A fence.i in cycle c that meets a fill between its two line writes: one
  // way of the block's set became valid by a write in cycle c - 1 and none by
  // a write in cycle c - 2, so line 1 was due in cycle c. A write shows in
  // the valid flops one cycle later, and this process samples them one cycle
  // after that.
  always @(posedge clk) begin
    if (enabled && !ready) setup();
    if (enabled && tb.backend.done && !checked) report();
    if (!enabled || !rst_n) begin
      samples = 0;
    end else begin
      for (int block = 0; block < Blocks; block++) begin
        valid_before[block] = valid_last[block];
        valid_last[block] = valid_now[block];
        for (int way = 0; way < Ways; way++)
          valid_now[block][way] = `LVF_TB_UOP_STATE.valid_q[Ways * block_set[block] + way];
      end
      samples++;
      for (int block = 0; block < Blocks; block++)
        if ((valid_now[block] & ~valid_last[block]) != '0) last_rise[block] = samples;
      if (rd_valid && rd_fence_i && samples >= 3) begin
        fences++;
        if (verbosity > 0)
          $display("uop_fill: fence.i at sample %0d, last rises at %0d and %0d", samples, last_rise[0], last_rise[1]);
        for (int block = 0; block < Blocks; block++) begin
          automatic logic [Ways-1:0] rose_last = valid_now[block] & ~valid_last[block];
          automatic logic [Ways-1:0] rose_before = valid_last[block] & ~valid_before[block];
          if ($countones(rose_last) == 1 && rose_before == '0) reached[block]++;
        end
      end
    end
  end

  function automatic void report();
    if (!enabled) return;
    $display("uop_fill: %0d fence.i redirects, %0d and %0d of them between the line writes of fill_block_0 and fill_block_1",
             fences, reached[0], reached[1]);
    if (reached[0] + reached[1] == 0) tb_error("uop_fill: no fence.i met a fill between its line writes");
    checked = 1;
  endfunction

  // A run that ends before the program does is a failure
  final begin
    if (enabled && !checked) $error("uop_fill: the run ended before the program did, so nothing was counted");
  end

endmodule

bind tb lvf_tb_uop_fill uop_fill (.clk(clk), .rst_n(rst_n), .rd_valid(rd_valid), .rd_fence_i(rd_fence_i));
