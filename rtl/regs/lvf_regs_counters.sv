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

  localparam int unsigned MIDDLE_W = PERF_WORD_W - PERF_INCREMENT_W;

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

  // Add a small step in three parts. The carry into the high word takes a
  // flag of bits 31:4 all ones, which the counting adders read from a
  // register, because synthesis rippled a 60-bit carry and missed the clock.
  function automatic perf_count_t add_step(perf_count_t value, logic middle_ones,
                                           perf_increment_t step);
    logic [PERF_INCREMENT_W:0] low;
    logic [MIDDLE_W-1:0] middle;
    logic [PERF_WORD_W-1:0] high;
    low = {1'b0, value[PERF_INCREMENT_W-1:0]} + {1'b0, step};
    middle = value[PERF_WORD_W-1:PERF_INCREMENT_W] + MIDDLE_W'(low[PERF_INCREMENT_W]);
    high = value[PERF_COUNT_W-1:PERF_WORD_W] + PERF_WORD_W'(low[PERF_INCREMENT_W] && middle_ones);
    return {high, middle, low[PERF_INCREMENT_W-1:0]};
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

  // Select the addressed counter and its increment
  perf_count_t     addressed;
  perf_increment_t addressed_increment;

  always_comb begin
    addressed = '0;
    addressed_increment = '0;
    for (int k = 0; k < PERF_COUNTERS; k++) begin
      if (write_index == PERF_INDEX_W'(k)) begin
        addressed = count[k];
        addressed_increment = increment_q[k];
      end
    end
  end

  // Add the increment to the written word. One adder serves every counter,
  // because only the addressed one can be written.
  perf_count_t written;
  perf_count_t written_sum;

  assign written = merge_write(addressed, write_bytes, write_data);
  assign written_sum = add_step(
      written, &written[PERF_WORD_W-1:PERF_INCREMENT_W], addressed_increment
  );

  // Add, wrapping at 64 bits, and flag the counters whose bits 31:4 are all
  // ones. The write picks its sum last, after the adders.
  logic [PERF_COUNTERS-1:0] middle_ones_q;

  for (genvar k = 0; k < PERF_COUNTERS; k++) begin : g_counter
    perf_count_t stepped;
    perf_count_t count_next;

    assign stepped = add_step(count[k], middle_ones_q[k], increment_q[k]);
    assign count_next = (write && (write_index == PERF_INDEX_W'(k))) ? written_sum : stepped;

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        count[k] <= '0;
        middle_ones_q[k] <= 1'b0;
      end else begin
        count[k] <= count_next;
        middle_ones_q[k] <= &count_next[PERF_WORD_W-1:PERF_INCREMENT_W];
      end
    end
  end

endmodule
