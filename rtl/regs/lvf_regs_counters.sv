// Performance counters

module lvf_regs_counters
  import lvf_pkg::*;
  import lvf_perf_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            freeze,
    input  logic                            clear,
    input  top_events_t                     top_events,
    input  mem_events_t                     mem_events,
    input  uop_events_t                     uop_events,
    output perf_count_t [PERF_COUNTERS-1:0] count
);

  // Register the events of this cycle unless frozen. A clear drops them,
  // together with the ones registered in the cycle before.
  logic        tick_q;
  top_events_t top_q;
  mem_events_t mem_q;
  uop_events_t uop_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || freeze) begin
      tick_q <= 1'b0;
      top_q  <= '0;
      mem_q  <= '0;
      uop_q  <= '0;
    end else begin
      tick_q <= 1'b1;
      top_q  <= top_events;
      mem_q  <= mem_events;
      uop_q  <= uop_events;
    end
  end

  // Count the delivered lanes
  perf_increment_t ops;

  always_comb begin
    ops = '0;
    for (int lane = 0; lane < DELIVER_LANES; lane++) begin
      ops = ops + perf_increment_t'(top_q.delivered[lane]);
    end
  end

  // Map the events to increments
  perf_increment_t [PERF_COUNTERS-1:0] increment;

  always_comb begin
    increment = '0;
    increment[PERF_CYCLES] = perf_increment_t'(tick_q);
    increment[PERF_OPS_DELIVERED] = ops;
    increment[PERF_BACKEND_STALL_CYCLES] = perf_increment_t'(top_q.backend_stall);
    increment[PERF_EMPTY_CYCLES] = perf_increment_t'(top_q.empty);
    increment[PERF_BLOCKS_PREDICTED] = perf_increment_t'(top_q.block);
    increment[PERF_S2_OVERRIDES] = perf_increment_t'(top_q.s2_override);
    increment[PERF_S3_OVERRIDES] = perf_increment_t'(top_q.s3_override);
    increment[PERF_MISPREDICTS] = perf_increment_t'(top_q.mispredict);
    increment[PERF_FLUSHES] = perf_increment_t'(top_q.flush);
    for (int reason = 0; reason < IFU_REASONS; reason++) begin
      increment[PERF_IFU_REDIRECTS+reason] = perf_increment_t'(top_q.ifu_redirect[reason]);
    end
    increment[PERF_ICACHE_LOOKUPS] = perf_increment_t'(mem_q.icache_lookup);
    increment[PERF_ICACHE_MISSES] = perf_increment_t'(mem_q.icache_miss);
    increment[PERF_ITLB_LOOKUPS] = perf_increment_t'(mem_q.itlb_lookup[0]) +
        perf_increment_t'(mem_q.itlb_lookup[1]);
    increment[PERF_ITLB_MISSES] = perf_increment_t'(mem_q.itlb_miss[0]) +
        perf_increment_t'(mem_q.itlb_miss[1]);
    increment[PERF_WALKS] = perf_increment_t'(mem_q.walk);
    increment[PERF_UOP_LOOKUPS] = perf_increment_t'(uop_q.lookup);
    increment[PERF_UOP_HITS] = perf_increment_t'(uop_q.hit);
    increment[PERF_PREFETCHES] = perf_increment_t'(mem_q.prefetch);
    increment[PERF_ICACHE_PARITY_ERRORS] = perf_increment_t'(mem_q.parity_error);
    increment[PERF_UOP_PARITY_ERRORS] = perf_increment_t'(uop_q.parity_error);
  end

  // Add, wrapping at 64 bits
  for (genvar k = 0; k < PERF_COUNTERS; k++) begin : g_counter
    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        count[k] <= '0;
      end else begin
        count[k] <= count[k] + PERF_COUNT_W'(increment[k]);
      end
    end
  end

endmodule
