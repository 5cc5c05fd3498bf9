// Performance counter definitions

package lvf_perf_pkg;

  import lvf_pkg::*;

  // Counter numbers, in register order
  localparam int unsigned PERF_CYCLES = 0;
  localparam int unsigned PERF_OPS_DELIVERED = 1;
  localparam int unsigned PERF_BACKEND_STALL_CYCLES = 2;
  localparam int unsigned PERF_EMPTY_CYCLES = 3;
  localparam int unsigned PERF_BLOCKS_PREDICTED = 4;
  localparam int unsigned PERF_S2_OVERRIDES = 5;
  localparam int unsigned PERF_S3_OVERRIDES = 6;
  localparam int unsigned PERF_MISPREDICTS = 7;
  localparam int unsigned PERF_FLUSHES = 8;
  localparam int unsigned PERF_IFU_REDIRECTS = 9;
  localparam int unsigned PERF_ICACHE_LOOKUPS = 15;
  localparam int unsigned PERF_ICACHE_MISSES = 16;
  localparam int unsigned PERF_ITLB_LOOKUPS = 17;
  localparam int unsigned PERF_ITLB_MISSES = 18;
  localparam int unsigned PERF_WALKS = 19;
  localparam int unsigned PERF_UOP_LOOKUPS = 20;
  localparam int unsigned PERF_UOP_HITS = 21;
  localparam int unsigned PERF_PREFETCHES = 22;
  localparam int unsigned PERF_ICACHE_PARITY_ERRORS = 23;
  localparam int unsigned PERF_UOP_PARITY_ERRORS = 24;
  localparam int unsigned PERF_COUNTERS = 25;

  // IFU redirect counters, one per reason code from 9 on
  localparam int unsigned IFU_REASONS = 6;

  localparam int unsigned PERF_INDEX_W = 5;
  localparam int unsigned PERF_COUNT_W = 64;
  localparam int unsigned PERF_WORD_W = 32;
  localparam int unsigned PERF_INCREMENT_W = 4;

  typedef logic [PERF_COUNT_W-1:0] perf_count_t;
  typedef logic [PERF_INCREMENT_W-1:0] perf_increment_t;
  typedef logic [PERF_INDEX_W-1:0] perf_index_t;

  // Events tapped at the top level, one field per event in this cycle
  typedef struct packed {
    logic [DELIVER_LANES-1:0] delivered;
    logic                     backend_stall;
    logic                     empty;
    logic                     block;
    logic                     s2_override;
    logic                     s3_override;
    logic                     mispredict;
    logic                     flush;
    logic [IFU_REASONS-1:0]   ifu_redirect;
  } top_events_t;

endpackage
