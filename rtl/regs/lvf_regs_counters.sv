// Performance counters

module lvf_regs_counters
  import lvf_pkg::*;
  import lvf_perf_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            freeze,
    input  logic                            clear,
    input  logic                            write,
    input  perf_index_t                     write_index,
    input  logic                            write_high,
    input  logic        [  PERF_WORD_W-1:0] write_data,
    input  logic        [PERF_WORD_W/8-1:0] write_strobe,
    input  top_events_t                     top_events,
    input  mem_events_t                     mem_events,
    input  uop_events_t                     uop_events,
    output perf_count_t [PERF_COUNTERS-1:0] count
);

  localparam int unsigned HIGH_W = PERF_COUNT_W - PERF_INCREMENT_W;

  // Count the delivered lanes
  perf_increment_t ops;

  always_comb begin
    ops = '0;
    for (int lane = 0; lane < DELIVER_LANES; lane++) begin
      ops = ops + perf_increment_t'(top_events.delivered[lane]);
    end
  end

  // Map the events to increments
  perf_increment_t [PERF_COUNTERS-1:0] increment;

  always_comb begin
    increment = '0;
    increment[PERF_CYCLES] = perf_increment_t'(1);
    increment[PERF_OPS_DELIVERED] = ops;
    increment[PERF_BACKEND_STALL_CYCLES] = perf_increment_t'(top_events.backend_stall);
    increment[PERF_EMPTY_CYCLES] = perf_increment_t'(top_events.empty);
    increment[PERF_BLOCKS_PREDICTED] = perf_increment_t'(top_events.block);
    increment[PERF_S2_OVERRIDES] = perf_increment_t'(top_events.s2_override);
    increment[PERF_S3_OVERRIDES] = perf_increment_t'(top_events.s3_override);
    increment[PERF_MISPREDICTS] = perf_increment_t'(top_events.mispredict);
    increment[PERF_FLUSHES] = perf_increment_t'(top_events.flush);
    for (int reason = 0; reason < IFU_REASONS; reason++) begin
      increment[PERF_IFU_REDIRECTS+reason] = perf_increment_t'(top_events.ifu_redirect[reason]);
    end
    increment[PERF_ICACHE_LOOKUPS] = perf_increment_t'(mem_events.icache_lookup);
    increment[PERF_ICACHE_MISSES] = perf_increment_t'(mem_events.icache_miss);
    increment[PERF_ITLB_LOOKUPS] = perf_increment_t'(mem_events.itlb_lookup[0]) +
        perf_increment_t'(mem_events.itlb_lookup[1]);
    increment[PERF_ITLB_MISSES] = perf_increment_t'(mem_events.itlb_miss[0]) +
        perf_increment_t'(mem_events.itlb_miss[1]);
    increment[PERF_WALKS] = perf_increment_t'(mem_events.walk);
    increment[PERF_UOP_LOOKUPS] = perf_increment_t'(uop_events.lookup);
    increment[PERF_UOP_HITS] = perf_increment_t'(uop_events.hit);
    increment[PERF_PREFETCHES] = perf_increment_t'(mem_events.prefetch);
    increment[PERF_ICACHE_PARITY_ERRORS] = perf_increment_t'(mem_events.parity_error);
    increment[PERF_UOP_PARITY_ERRORS] = perf_increment_t'(uop_events.parity_error);
  end

  // Register the increments of this cycle unless frozen. A clear drops them,
  // together with the ones registered in the cycle before.
  perf_increment_t [PERF_COUNTERS-1:0] increment_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || freeze) begin
      increment_q <= '0;
    end else begin
      increment_q <= increment;
    end
  end

  // Add a small step. The carry into the upper bits is spread by a log-depth
  // prefix of their all-ones runs, because a ripple through 60 bits misses
  // the clock.
  function automatic perf_count_t add_step(perf_count_t value, perf_increment_t step);
    logic [PERF_INCREMENT_W:0] low;
    logic [HIGH_W-1:0] high;
    logic [HIGH_W-1:0] ones;
    logic [HIGH_W-1:0] ones_next;
    logic [HIGH_W-1:0] carry;
    low  = {1'b0, value[PERF_INCREMENT_W-1:0]} + {1'b0, step};
    high = value[PERF_COUNT_W-1:PERF_INCREMENT_W];
    ones = high;
    for (int span = 1; span < HIGH_W; span = span * 2) begin
      ones_next = ones;
      for (int b = span; b < HIGH_W; b++) begin
        ones_next[b] = ones[b] && ones[b-span];
      end
      ones = ones_next;
    end
    carry = {ones[HIGH_W-2:0], 1'b1} & {HIGH_W{low[PERF_INCREMENT_W]}};
    return {high ^ carry, low[PERF_INCREMENT_W-1:0]};
  endfunction

  // Merge the written bytes into the word they address
  logic [PERF_COUNT_W/8-1:0] write_bytes;

  assign write_bytes = write_high ? {write_strobe, (PERF_WORD_W / 8)'(0)} : {(PERF_WORD_W / 8)'(0), write_strobe};

  function automatic perf_count_t merge_write(perf_count_t value, logic [PERF_COUNT_W/8-1:0] bytes,
                                              logic [PERF_WORD_W-1:0] data);
    perf_count_t merged;
    merged = value;
    for (int b = 0; b < PERF_COUNT_W / 8; b++) begin
      if (bytes[b]) begin
        merged[8*b+:8] = data[8*(b%(PERF_WORD_W/8))+:8];
      end
    end
    return merged;
  endfunction

  // Add, wrapping at 64 bits. A written word takes the increment too.
  for (genvar k = 0; k < PERF_COUNTERS; k++) begin : g_counter
    perf_count_t base;

    assign base = (write && (write_index == PERF_INDEX_W'(k))) ? merge_write(
        count[k], write_bytes, write_data
    ) : count[k];

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        count[k] <= '0;
      end else begin
        count[k] <= add_step(base, increment_q[k]);
      end
    end
  end

endmodule
