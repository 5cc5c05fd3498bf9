// Hot loop throughput across instruction cache evictions

module lvf_tb_evict
  import lvf_tb_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        axi_arvalid,
    input logic        axi_arready,
    input logic [47:0] axi_araddr
);

  localparam int HOT_BLOCKS = 4;
  localparam longint WINDOW_BYTES = 32;
  localparam longint LINE_BYTES = 64;

  typedef struct {
    bit     evicted;
    longint ops;
    longint cycles;
  } pass_t;

  // Knobs
  bit        enabled = 0;
  int        skip = 2;
  real       ratio_min = 0.99;

  // State
  longint    hot_pc[HOT_BLOCKS];
  longint    evict_begin;
  longint    evict_end;
  bit        ready = 0;
  int        last_item = -1;
  bit        in_pass = 0;
  bit        evict_seen = 0;
  pass_t     current;
  longint    first_cycle;
  longint    last_cycle;
  pass_t     passes[$];
  longint    hot_reads = 0;
  longint    other_reads = 0;

  initial begin
    void'($value$plusargs("evict_measure=%d", enabled));
    void'($value$plusargs("evict_skip=%d", skip));
    void'($value$plusargs("evict_ratio_min=%f", ratio_min));
  end

  // Read the hot blocks and the eviction chain from the program
  function automatic void setup();
    for (int block = 0; block < HOT_BLOCKS; block++) begin
      hot_pc[block] = lvf_symbol($sformatf("hot_%0d", block));
      if (hot_pc[block] == 0) tb_error($sformatf("evict: the program has no symbol hot_%0d", block));
    end
    evict_begin = lvf_symbol("evict_chain");
    evict_end = lvf_symbol("evict_end");
    if (evict_begin == 0 || evict_end == 0) tb_error("evict: the program has no evict_chain or evict_end");
    ready = 1;
  endfunction

  function automatic bit in_hot_window(longint pc);
    foreach (hot_pc[block]) if (pc >= hot_pc[block] && pc < hot_pc[block] + WINDOW_BYTES) return 1;
    return 0;
  endfunction

  function automatic bit in_hot_line(longint address);
    foreach (hot_pc[block]) if ((address & ~(LINE_BYTES - 1)) == (hot_pc[block] & ~(LINE_BYTES - 1))) return 1;
    return 0;
  endfunction

  function automatic void close_pass();
    current.cycles = last_cycle - first_cycle + 1;
    passes.push_back(current);
    in_pass = 0;
  endfunction

  // Follow the correct-path ops in program order
  function automatic void delivered(int handle, longint pc, int flags, longint now);
    int item;
    if (!enabled || !(flags & OP_CORRECT)) return;
    if (!ready) setup();
    item = lvf_op_item(handle);
    if (item <= last_item) return;
    last_item = item;

    if (in_hot_window(pc)) begin
      if (!in_pass) begin
        in_pass = 1;
        current = '{evict_seen, 0, 0};
        evict_seen = 0;
        first_cycle = now;
      end
      current.ops++;
      last_cycle = now;
    end else begin
      if (in_pass) close_pass();
      if (pc >= evict_begin && pc < evict_end) evict_seen = 1;
    end
  endfunction

  // Count the reads of hot lines once the warm-up passes are over
  always @(posedge clk) begin
    if (enabled && rst_n && axi_arvalid && axi_arready && passes.size() >= skip) begin
      if (ready && in_hot_line(longint'(axi_araddr))) begin
        hot_reads++;
        $display("evict: read of hot line %h in pass %0d", axi_araddr, passes.size());
      end else begin
        other_reads++;
      end
    end
  end

  function automatic void report();
    real sum[2];
    int count[2];
    if (!enabled) return;
    if (in_pass) close_pass();
    sum = '{0.0, 0.0};
    count = '{0, 0};
    foreach (passes[i]) begin
      real rate = real'(passes[i].ops) / real'(passes[i].cycles);
      $display("evict: pass %0d %s: %0d ops in %0d cycles, %.3f ops per cycle%s", i,
               passes[i].evicted ? "after eviction" : "no eviction", passes[i].ops, passes[i].cycles, rate,
               i < skip ? " (warm-up)" : "");
      if (i < skip) continue;
      sum[passes[i].evicted] += rate;
      count[passes[i].evicted]++;
    end
    if (count[0] == 0 || count[1] == 0) begin
      tb_error($sformatf("evict: %0d passes with eviction and %0d without after warm-up, need both", count[1],
                         count[0]));
      return;
    end
    begin
      real plain = sum[0] / count[0];
      real evicted = sum[1] / count[1];
      $display("evict: hot loop %.3f ops per cycle after eviction, %.3f without, ratio %.4f, target at least %.2f",
               evicted, plain, evicted / plain, ratio_min);
      $display("evict: %0d reads of hot lines and %0d other reads after warm-up, target 0 of hot lines", hot_reads,
               other_reads);
      if (evicted / plain < ratio_min) tb_error("evict: the hot loop is slower after eviction");
      if (hot_reads != 0) tb_error("evict: hot lines were read again while the micro-op cache held them");
      if (other_reads == 0) tb_error("evict: no line was read after warm-up, so nothing was evicted");
    end
  endfunction

endmodule
