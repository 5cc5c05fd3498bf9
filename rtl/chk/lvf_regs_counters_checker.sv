// Performance counter checker

module lvf_regs_counters_checker
  import lvf_pkg::*;
  import lvf_perf_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            freeze,
    input logic                            clear,
    input logic                            write,
    input perf_index_t                     write_index,
    input logic                            write_high,
    input logic        [  PERF_WORD_W-1:0] write_data,
    input logic        [PERF_WORD_W/8-1:0] write_strobe,
    input top_events_t                     top_events,
    input mem_events_t                     mem_events,
    input uop_events_t                     uop_events,
    input perf_count_t [PERF_COUNTERS-1:0] count,
    input logic        [PERF_COUNTERS-1:0] middle_ones
);

  // Expected increment of each counter for this cycle's events
  perf_count_t [PERF_COUNTERS-1:0] expected;

  always_comb begin
    expected = '0;
    expected[PERF_CYCLES] = PERF_COUNT_W'(1);
    expected[PERF_OPS_DELIVERED] = PERF_COUNT_W'($countones(top_events.delivered));
    expected[PERF_BACKEND_STALL_CYCLES] = PERF_COUNT_W'(top_events.backend_stall);
    expected[PERF_EMPTY_CYCLES] = PERF_COUNT_W'(top_events.empty);
    expected[PERF_BLOCKS_PREDICTED] = PERF_COUNT_W'(top_events.block);
    expected[PERF_S2_OVERRIDES] = PERF_COUNT_W'(top_events.s2_override);
    expected[PERF_S3_OVERRIDES] = PERF_COUNT_W'(top_events.s3_override);
    expected[PERF_MISPREDICTS] = PERF_COUNT_W'(top_events.mispredict);
    expected[PERF_FLUSHES] = PERF_COUNT_W'(top_events.flush);
    for (int reason = 0; reason < IFU_REASONS; reason++) begin
      expected[PERF_IFU_REDIRECTS+reason] = PERF_COUNT_W'(top_events.ifu_redirect[reason]);
    end
    expected[PERF_ICACHE_LOOKUPS] = PERF_COUNT_W'(mem_events.icache_lookup);
    expected[PERF_ICACHE_MISSES] = PERF_COUNT_W'(mem_events.icache_miss);
    expected[PERF_ITLB_LOOKUPS] = PERF_COUNT_W'($countones(mem_events.itlb_lookup));
    expected[PERF_ITLB_MISSES] = PERF_COUNT_W'($countones(mem_events.itlb_miss));
    expected[PERF_WALKS] = PERF_COUNT_W'(mem_events.walk);
    expected[PERF_UOP_LOOKUPS] = PERF_COUNT_W'(uop_events.lookup);
    expected[PERF_UOP_HITS] = PERF_COUNT_W'(uop_events.hit);
    expected[PERF_PREFETCHES] = PERF_COUNT_W'(mem_events.prefetch);
    expected[PERF_ICACHE_PARITY_ERRORS] = PERF_COUNT_W'(mem_events.parity_error);
    expected[PERF_UOP_PARITY_ERRORS] = PERF_COUNT_W'(uop_events.parity_error);
  end

  // Event rules
  a_delivered_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      top_events.delivered != '0 |-> top_events.delivered[0] &&
      ((top_events.delivered & (top_events.delivered + 1'b1)) == '0))
  else $error("delivered lanes not contiguous from lane 0");

  a_delivery_states_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {top_events.delivered[0], top_events.backend_stall, top_events.empty}
  ))
  else $error("a cycle is both a transfer, a stall and an empty cycle");

  a_one_override :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(top_events.s2_override && top_events.s3_override))
  else $error("s2 and s3 overrides taken in one cycle");

  a_one_ifu_reason :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(top_events.ifu_redirect))
  else $error("IFU redirect counted under two reasons");

  a_ifu_redirect_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      top_events.ifu_redirect != '0 |-> !top_events.s2_override && !top_events.s3_override &&
      !top_events.block)
  else $error("IFU redirect counted with an override or an enqueue");

  a_miss_is_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_events.icache_miss |-> mem_events.icache_lookup)
  else $error("instruction cache miss without a lookup");

  a_itlb_miss_is_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mem_events.itlb_miss & ~mem_events.itlb_lookup) == '0)
  else $error("ITLB miss without a lookup");

  a_itlb_second_after_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_events.itlb_lookup[1] |-> mem_events.itlb_lookup[0])
  else $error("second ITLB lookup without the first");

  a_uop_hit_is_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) uop_events.hit |-> uop_events.lookup)
  else $error("micro-op cache hit without a lookup");

  // Counter rules
  a_zero_after_reset :
  assert property (@(posedge clk) !rst_n |=> count == '0)
  else $error("counters not cleared by reset");

  a_zero_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> count == '0 ##1 count == '0)
  else $error("counters not cleared, or the events before the clear added");

  // Value of each counter after this cycle's write, before the increment
  perf_count_t [PERF_COUNTERS-1:0] written;

  always_comb begin
    written = count;
    for (int b = 0; b < PERF_WORD_W / 8; b++) begin
      if (write && write_strobe[b] && (int'(write_index) < PERF_COUNTERS)) begin
        written[write_index][(write_high?PERF_WORD_W : 0)+8*b+:8] = write_data[8*b+:8];
      end
    end
  end

  for (genvar k = 0; k < PERF_COUNTERS; k++) begin : g_counter
    a_middle_ones :
    assert property (@(posedge clk) disable iff (!rst_n)
        middle_ones[k] == (&count[k][PERF_WORD_W-1:PERF_INCREMENT_W]))
    else $error("counter %0d: flag of bits 31:4 all ones is wrong", k);

    a_step :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n, 2
    ) && $past(
        rst_n
    ) && !$past(
        clear, 2
    ) && !$past(
        clear
    ) |-> count[k] == $past(
        written[k]
    ) + ($past(
        freeze, 2
    ) ? '0 : $past(
        expected[k], 2
    )))
    else $error("counter %0d did not add the events of two cycles before", k);
  end

endmodule
