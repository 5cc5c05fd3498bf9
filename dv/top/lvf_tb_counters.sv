// Performance counter checker

module lvf_tb_counters
  import lvf_tb_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic [7:0]      dlv_valid,
    input logic            dlv_ready,
    input logic [7:0][6:0] dlv_ftq_ptr,
    input logic            rd_valid,
    input logic            rd_kind,
    input logic [1:0]      rd_priv,
    input logic [3:0]      rd_satp_mode,
    input logic            ptw_req_valid,
    input logic            ptw_req_ready,
    input logic            ptw_req_id,
    input logic            axi_arvalid,
    input logic            axi_arready,
    input logic            apb_psel,
    input logic            apb_penable,
    input logic            apb_pwrite,
    input logic [11:0]     apb_paddr,
    input logic [31:0]     apb_pwdata,
    input logic [3:0]      apb_pstrb
);

  // Counter numbers and registers
  localparam int Counters = 25;
  localparam int CYCLES = 0;
  localparam int OPS_DELIVERED = 1;
  localparam int BACKEND_STALL_CYCLES = 2;
  localparam int EMPTY_CYCLES = 3;
  localparam int BLOCKS_PREDICTED = 4;
  localparam int S2_OVERRIDES = 5;
  localparam int S3_OVERRIDES = 6;
  localparam int MISPREDICTS = 7;
  localparam int FLUSHES = 8;
  localparam int IFU_FALSE_HITS = 9;
  localparam int IFU_MISSED_RETURNS = 12;
  localparam int IFU_SHORT_LINES = 14;
  localparam int ICACHE_LOOKUPS = 15;
  localparam int ICACHE_MISSES = 16;
  localparam int ITLB_LOOKUPS = 17;
  localparam int ITLB_MISSES = 18;
  localparam int WALKS = 19;
  localparam int UOP_LOOKUPS = 20;
  localparam int UOP_HITS = 21;
  localparam int PREFETCHES = 22;
  localparam int ICACHE_PARITY_ERRORS = 23;
  localparam int UOP_PARITY_ERRORS = 24;

  localparam logic [11:0] REG_PERF_CTRL = 12'h014;
  localparam logic [11:0] REG_PERF_BASE = 12'h100;
  localparam logic [11:0] REG_PERF_END = 12'h1C8;
  localparam int CTRL_PREFETCH = 1;

  // Port counts kept beside the counters, for the bounds
  localparam int AR_TRANSFERS = Counters;
  localparam int DEMAND_WALKS = Counters + 1;
  localparam int NEW_POINTERS = Counters + 2;
  localparam int Tracked = Counters + 3;

  localparam int Depth = 128;

  // Cycles after the last cycle in which a source could be active before its
  // counter must stand still, and the cycles after reset before any lookup.
  // A CTRL write acts from the next cycle, and the prefetcher then makes no
  // MSHR request at all, so its counter has no slack.
  localparam longint SETTLE_ITLB = 4;
  localparam longint SETTLE_UOP = 8;
  localparam longint SETTLE_PREFETCH = 0;
  localparam longint INIT_QUIET = 128;

  // Allowances after a clear for work started before it
  localparam longint CLEAR_READS = 4;
  localparam longint CLEAR_WALKS = 1;
  localparam longint CLEAR_ENTRIES = 64;
  localparam longint CLEAR_OVERRIDES = 2;

  typedef longint counts_t[Tracked];


  string names[Counters] = '{
      "CYCLES", "OPS_DELIVERED", "BACKEND_STALL_CYCLES", "EMPTY_CYCLES", "BLOCKS_PREDICTED", "S2_OVERRIDES",
      "S3_OVERRIDES", "MISPREDICTS", "FLUSHES", "IFU_FALSE_HITS", "IFU_MISSED_JALS", "IFU_BAD_TARGETS",
      "IFU_MISSED_RETURNS", "IFU_CUT_ENDS", "IFU_SHORT_LINES", "ICACHE_LOOKUPS", "ICACHE_MISSES", "ITLB_LOOKUPS",
      "ITLB_MISSES", "WALKS", "UOP_LOOKUPS", "UOP_HITS", "PREFETCHES", "ICACHE_PARITY_ERRORS",
      "UOP_PARITY_ERRORS"};

  // Knobs
  bit          enabled = 0;
  bit          absent = 0;
  bit          mem_absent = 0;
  bit          uop_absent = 0;
  bit          parity_clean = 1;
  int unsigned interval = 300;
  int unsigned resets = 0;
  int unsigned prefetch_toggle = 0;
  int          verbosity = 0;

  // Counts from the ports, by cycle
  longint      edge_index = 0;
  time         edge_time = 0;
  counts_t     count;
  counts_t     base;
  counts_t     history[Depth];
  longint      clear_cycle = -1;
  longint      release_cycle = 0;
  bit          in_reset = 1;
  bit          freeze = 0;
  bit          frozen_since_base = 0;
  counts_t     freeze_snapshot;
  bit          cleared_since_reset = 0;
  int          last_pointer = -1;
  logic [31:0] ctrl = CTRL_RESET;
  bit          translated = 0;
  longint      active_last[Counters];

  // Last read of each counter, for the counters that must stand still
  longint      previous_value[Counters];
  longint      previous_through[Counters];

  // Offsets left by counter writes, so that a read is the port count plus
  // the offset, and the values known while frozen
  logic [63:0] offset[Counters];
  logic [63:0] held[Counters];
  bit          held_valid[Counters];
  longint      freeze_cycle = -1;

  // Presets near a word boundary, watched until a read shows the carry or wrap
  logic [63:0] preset[Counters];
  int          preset_kind[Counters];
  int          carries_seen[Counters];
  int          wraps_seen[Counters];
  int          counter_writes = 0;
  int          strobed_writes = 0;
  int          running_presets = 0;
  int          restores = 0;
  int          buffer_write_checks = 0;
  bit          presets_first = 0;
  logic [63:0] last_raw;

  // High-word buffer
  bit          buffer_valid = 0;
  int          buffer_counter;
  logic [31:0] buffer_high;

  // Results
  bit          busy = 0;
  bit          stopping = 0;
  bit          final_only = 0;
  int          reads = 0;
  int          exact_checks = 0;
  int          bound_checks = 0;
  int          still_checks = 0;
  int          met_increment[Counters];
  int          snapshots = 0;
  int          clears = 0;
  int          freezes = 0;
  int          invalid_accesses = 0;
  int          interleaved_reads = 0;
  int          resets_done = 0;
  int          prefetch_toggles = 0;
  longint      next_reset_at = 400;
  int          steps = 0;
  longint      final_value[Counters];

  // Return 1 when the counter's source may be active in cycle edge_index
  function automatic bit source_active(int k);
    bit after_init = edge_index > release_cycle + INIT_QUIET;
    case (k)
      ITLB_LOOKUPS, ITLB_MISSES: return translated;
      UOP_LOOKUPS, UOP_HITS: return after_init && ctrl[CTRL_UOP_CACHE];
      PREFETCHES: return after_init && ctrl[CTRL_PREFETCH];
      default: return 1;
    endcase
  endfunction

  function automatic longint settle(int k);
    case (k)
      ITLB_LOOKUPS, ITLB_MISSES: return SETTLE_ITLB;
      PREFETCHES: return SETTLE_PREFETCH;
      default: return SETTLE_UOP;
    endcase
  endfunction

  function automatic bit exact_counter(int k);
    return k inside {CYCLES, OPS_DELIVERED, BACKEND_STALL_CYCLES, EMPTY_CYCLES, MISPREDICTS, FLUSHES, WALKS};
  endfunction

  // Start a counting period after reset or a clear
  function automatic void start_period(longint through);
    for (int k = 0; k < Counters; k++) begin
      previous_value[k] = 0;
      previous_through[k] = through;
      offset[k] = 0;
      held_valid[k] = 0;
      preset_kind[k] = 0;
    end
    frozen_since_base = freeze;
    last_pointer = -1;
  endfunction

  // Take this cycle's events at the ports
  always @(posedge clk) begin
    edge_index++;
    if (!rst_n) begin
      foreach (count[k]) count[k] = 0;
      foreach (base[k]) base[k] = 0;
      clear_cycle = -1;
      freeze = 0;
      freeze_cycle = -1;
      buffer_valid = 0;
      ctrl = CTRL_RESET;
      translated = 0;
      cleared_since_reset = 0;
      foreach (active_last[k]) active_last[k] = -1000;
      in_reset = 1;
    end else begin
      automatic counts_t events;
      foreach (events[k]) events[k] = 0;
      if (in_reset) begin
        release_cycle = edge_index;
        in_reset = 0;
        start_period(edge_index - 1);
      end

      events[CYCLES] = 1;
      if (dlv_valid[0] && dlv_ready) events[OPS_DELIVERED] = $countones(dlv_valid);
      if (dlv_valid[0] && !dlv_ready) events[BACKEND_STALL_CYCLES] = 1;
      if (!dlv_valid[0] && dlv_ready) events[EMPTY_CYCLES] = 1;
      if (rd_valid && !rd_kind) events[MISPREDICTS] = 1;
      if (rd_valid && rd_kind) events[FLUSHES] = 1;
      if (ptw_req_valid && ptw_req_ready) events[WALKS] = 1;
      if (ptw_req_valid && ptw_req_ready && !ptw_req_id) events[DEMAND_WALKS] = 1;
      if (axi_arvalid && axi_arready) events[AR_TRANSFERS] = 1;
      if (dlv_valid[0] && dlv_ready) begin
        for (int lane = 0; lane < 8 && dlv_valid[lane]; lane++) begin
          if (int'(dlv_ftq_ptr[lane]) != last_pointer) events[NEW_POINTERS]++;
          last_pointer = int'(dlv_ftq_ptr[lane]);
        end
      end
      for (int k = 0; k < Tracked; k++) if (k >= Counters || !freeze) count[k] += events[k];
      history[edge_index%Depth] = count;

      // The context of a redirect holds from its own cycle
      if (rd_valid) translated = rd_priv != 2'd3 && (rd_satp_mode == 4'd8 || rd_satp_mode == 4'd9);
      for (int k = 0; k < Counters; k++) if (source_active(k)) active_last[k] = edge_index;

      // Writes in this cycle act from the next one, and a clear from the end of this one
      if (apb_psel && apb_penable && apb_pwrite) begin
        if (apb_paddr >= REG_PERF_BASE && apb_paddr < REG_PERF_END && apb_paddr[1:0] == 2'b00)
          counter_write(int'(apb_paddr - REG_PERF_BASE) / 8, apb_paddr[2], apb_pwdata, apb_pstrb);
        if (apb_paddr == REG_PERF_CTRL && apb_pstrb[0]) begin
          if (apb_pwdata[1]) begin
            base = count;
            clear_cycle = edge_index;
            cleared_since_reset = 1;
            freeze = apb_pwdata[0];
            start_period(edge_index);
          end
          if (apb_pwdata[0] && !freeze && !frozen_since_base) freeze_snapshot = count;
          if (apb_pwdata[0] && (!freeze || apb_pwdata[1])) freeze_cycle = edge_index;
          if (!apb_pwdata[0]) foreach (held_valid[k]) held_valid[k] = 0;
          freeze = apb_pwdata[0];
          if (freeze) frozen_since_base = 1;
        end
        if (apb_paddr == REG_CTRL) begin
          for (int b = 0; b < 4; b++) if (apb_pstrb[b]) ctrl[8*b+:8] = apb_pwdata[8*b+:8];
          ctrl &= 32'h3FF;
        end
      end
    end
    edge_time = $time;
  end

  // The count a read in cycle m returns, from the same reset or clear
  function automatic longint expected(int k, longint m);
    if (m - 2 <= clear_cycle) return 0;
    if (m - 2 < release_cycle) return 0;
    return history[(m-2)%Depth][k] - base[k];
  endfunction

  // Apply a counter write in cycle edge_index. It replaces the strobed bytes
  // of the value at the end of the cycle before, and the increment of that
  // cycle lands on top, which the offset carries because the port count
  // already holds it. A counter known only by its bounds can be written only
  // while frozen after a read, when the value before the write is known.
  function automatic void counter_write(int k, bit high, logic [31:0] data, logic [3:0] strobe);
    logic [63:0] prior, written;
    int shift = high ? 32 : 0;
    counter_writes++;
    if (strobe != 4'hF) strobed_writes++;
    if (exact_counter(k)) begin
      prior = 64'(expected(k, edge_index)) + offset[k];
      if (held_valid[k] && prior != held[k])
        tb_error($sformatf("counters: %s held at %h while frozen, the ports give %h", names[k], held[k], prior));
    end else if (held_valid[k] && freeze) begin
      prior = held[k];
    end else begin
      tb_error($sformatf("counters: %s written in cycle %0d without a known value, the checker cannot follow it",
                         names[k], edge_index));
      return;
    end
    written = prior;
    for (int b = 0; b < 4; b++) if (strobe[b]) written[shift+8*b+:8] = data[8*b+:8];
    offset[k] += written - prior;
    if (held_valid[k]) held[k] = written;
    if (written >= 64'hFFFF_FFFF_FFFF_F000) preset_kind[k] = 2;
    else if (written >= 64'h0000_0000_FFFF_F000 && written <= 64'h0000_0000_FFFF_FFFF) preset_kind[k] = 1;
    else preset_kind[k] = 0;
    preset[k] = written;
    if (verbosity > 1)
      $display("counters: %0d %s_%s written %h strobe %b, now %h", edge_index, names[k], high ? "HI" : "LO", data,
               strobe, written);
  endfunction

  // One APB access, returning the cycle of its access phase
  task automatic access(input bit write, input logic [11:0] address, input logic [31:0] wdata,
                        input logic [3:0] strobe, output logic [31:0] rdata, output bit slverr, output longint m);
    time ended;
    if (write) tb.apb.write(address, wdata, strobe, slverr);
    else tb.apb.read(address, rdata, slverr);
    ended = $time;
    wait (edge_time == ended);
    m = edge_index;
    if (!write) reads++;
  endtask

  task automatic write_perf_ctrl(logic [31:0] value, logic [3:0] strobe = 4'hF);
    logic [31:0] unused;
    bit slverr;
    longint m;
    access(1, REG_PERF_CTRL, value, strobe, unused, slverr, m);
    if (slverr) tb_error($sformatf("counters: PERF_CTRL write of %h answered with PSLVERR", value));
  endtask

  // Check one read value against the exact count, the bounds, or the last
  // read, and return the count without the offset that writes left
  function automatic longint check_value(int k, logic [63:0] raw, longint m, string how);
    longint value = longint'(raw - offset[k]);
    longint exact = expected(k, m);
    longint cycles = expected(CYCLES, m);
    bit clear_in = cleared_since_reset;
    bit bounded = !frozen_since_base;
    string what = $sformatf("counters: %s %s read in cycle %0d", names[k], how, m);

    // A frozen counter reads exactly what it held or was written
    if (freeze && freeze_cycle >= 0 && m >= freeze_cycle + 2) begin
      if (held_valid[k]) begin
        exact_checks++;
        if (raw != held[k]) tb_error($sformatf("%s: %h while frozen, expected %h", what, raw, held[k]));
      end
      held[k] = raw;
      held_valid[k] = 1;
    end

    // Note a preset that a read has carried past or wrapped
    if (preset_kind[k] == 1 && raw > 64'h0000_0000_FFFF_FFFF && raw - preset[k] < 64'h1_0000_0000) begin
      carries_seen[k]++;
      preset_kind[k] = 0;
    end
    if (preset_kind[k] == 2 && raw < preset[k]) begin
      wraps_seen[k]++;
      preset_kind[k] = 0;
    end

    // Note a read that met an increment in its own cycle or the one before
    if (history[m%Depth][k] != history[(m-2)%Depth][k]) met_increment[k]++;

    case (k)
      CYCLES, OPS_DELIVERED, BACKEND_STALL_CYCLES, EMPTY_CYCLES, MISPREDICTS, FLUSHES: begin
        exact_checks++;
        if (value != exact)
          tb_error($sformatf("%s: %h, the ports give %0d and the writes add %h", what, raw, exact, offset[k]));
      end
      WALKS: if (!mem_absent) begin
        exact_checks++;
        if (value != exact)
          tb_error($sformatf("%s: %h, the ports give %0d and the writes add %h", what, raw, exact, offset[k]));
      end
      ICACHE_PARITY_ERRORS, UOP_PARITY_ERRORS: begin
        if (parity_clean) begin
          exact_checks++;
          if (value != 0) tb_error($sformatf("%s: %0d in a run without parity flips", what, value));
        end
      end
      default: ;
    endcase

    // Without the units that feed them, these counters must read 0
    if (mem_absent && k inside {ICACHE_LOOKUPS, ICACHE_MISSES, ITLB_LOOKUPS, ITLB_MISSES, WALKS, PREFETCHES} ||
        uop_absent && k inside {UOP_LOOKUPS, UOP_HITS, UOP_PARITY_ERRORS}) begin
      exact_checks++;
      if (value != 0) tb_error($sformatf("%s: %0d, expected 0 because its unit is absent", what, value));
      bounded = 0;
    end

    // Every event comes at most once or twice a cycle
    if (k != OPS_DELIVERED) begin
      longint limit = (k == ITLB_LOOKUPS || k == ITLB_MISSES) ? 2 * cycles : cycles;
      bound_checks++;
      if (value > limit) tb_error($sformatf("%s: %0d, above its limit of %0d from CYCLES", what, value, limit));
    end
    case (k)
      BLOCKS_PREDICTED: if (bounded) begin
        longint low = expected(NEW_POINTERS, m) - (clear_in ? CLEAR_ENTRIES : 0);
        bound_checks++;
        if (value < low) tb_error($sformatf("%s: %0d, below the %0d new FTQ pointers seen at delivery", what, value,
                                            low));
      end
      ITLB_MISSES: if (bounded) begin
        longint low = expected(DEMAND_WALKS, m) - (clear_in ? CLEAR_WALKS : 0);
        bound_checks++;
        if (value < low) tb_error($sformatf("%s: %0d, below the %0d demand walk requests", what, value, low));
      end
      PREFETCHES: begin
        longint high = expected(AR_TRANSFERS, m) + CLEAR_READS;
        bound_checks++;
        if (value > high) tb_error($sformatf("%s: %0d, above the AR transfers plus 4, %0d", what, value, high));
      end
      default: ;
    endcase

    // A counter whose source was off since its last read stands still
    if (active_last[k] + settle(k) <= previous_through[k]) begin
      still_checks++;
      if (value != previous_value[k])
        tb_error($sformatf("%s: %0d, moved from %0d although its source was off from cycle %0d", what, value,
                           previous_value[k], active_last[k] + 1));
    end
    if (value < previous_value[k])
      tb_error($sformatf("%s: %0d, below the %0d read before it", what, value, previous_value[k]));
    previous_value[k] = value;
    if (m - 2 > previous_through[k]) previous_through[k] = m - 2;
    return value;
  endfunction

  // Read a low word, and copy the high half into the buffer as the block does
  task automatic read_low(int k, output logic [31:0] low, output longint m);
    bit slverr;
    logic [63:0] full;
    access(0, REG_PERF_BASE + 12'(8 * k), 0, 0, low, slverr, m);
    if (slverr) tb_error($sformatf("counters: %s_LO read answered with PSLVERR", names[k]));
    full = 64'(expected(k, m)) + offset[k];

    // A counter known only by its bounds has counted fewer than 2**32
    // events, so the low word and the offset give its value
    if (!exact_counter(k)) begin
      logic [31:0] counted = low - offset[k][31:0];
      full = {32'b0, counted} + offset[k];
    end
    buffer_valid = 1;
    buffer_counter = k;
    buffer_high = full[63:32];
  endtask

  // Read a high word: the buffer when it holds this counter, else the current half
  task automatic read_high(int k, output logic [31:0] high);
    bit slverr;
    longint m;
    logic [63:0] full;
    logic [31:0] expect_high;
    access(0, REG_PERF_BASE + 12'(8 * k + 4), 0, 0, high, slverr, m);
    if (slverr) tb_error($sformatf("counters: %s_HI read answered with PSLVERR", names[k]));
    full = 64'(expected(k, m)) + offset[k];
    expect_high = buffer_valid && buffer_counter == k ? buffer_high : full[63:32];

    // Without the buffer, a counter known only by its bounds has its high
    // half from its last read, or one more if it carried since
    if (!(buffer_valid && buffer_counter == k) && !exact_counter(k)) begin
      logic [63:0] low_end = 64'(previous_value[k]) + offset[k];
      logic [63:0] high_end = low_end + 64'(8 * (m - previous_through[k]));
      expect_high = high == high_end[63:32] ? high_end[63:32] : low_end[63:32];
    end
    if (high != expect_high) tb_error($sformatf("counters: %s_HI reads %h, expected %h", names[k], high, expect_high));
  endtask

  // Read one counter, low word then high word, and check the 64-bit value
  task automatic read_counter(int k, bit gap, output longint value);
    logic [31:0] low, high, other;
    longint m_low;

    read_low(k, low, m_low);
    if (gap) repeat (pick(0, 6)) @(posedge clk);

    // Now and then read the high word of another counter between the halves
    if (gap && chance(20)) begin
      read_high(pick(0, Counters - 1), other);
      interleaved_reads++;
    end
    read_high(k, high);
    last_raw = {high, low};
    value = check_value(k, last_raw, m_low, "");
    if (verbosity > 1) $display("counters: %0d %s = %h", m_low, names[k], last_raw);
  endtask

  // Freeze, read every counter and check the bounds between them
  task automatic snapshot(string why);
    longint value[Counters];
    counts_t ports;
    bit bounded = !frozen_since_base;
    bit clear_in = cleared_since_reset;
    longint ifu = 0;
    write_perf_ctrl(32'h1);
    freezes++;
    ports = freeze_snapshot;
    for (int k = 0; k < Counters; k++) read_counter(k, 0, value[k]);
    for (int k = 0; k < Counters; k++) final_value[k] = value[k];
    for (int k = IFU_FALSE_HITS; k <= IFU_SHORT_LINES; k++) ifu += value[k];
    if (bounded && !mem_absent) begin
      longint ar = ports[AR_TRANSFERS] - base[AR_TRANSFERS];
      longint pointers = ports[NEW_POINTERS] - base[NEW_POINTERS];
      longint walks = ports[DEMAND_WALKS] - base[DEMAND_WALKS];
      bound_checks += 9;
      if (value[BLOCKS_PREDICTED] < pointers - (clear_in ? CLEAR_ENTRIES : 0))
        tb_error($sformatf("counters: BLOCKS_PREDICTED %0d below the %0d new FTQ pointers seen at delivery",
                           value[BLOCKS_PREDICTED], pointers));
      if (value[S2_OVERRIDES] > value[BLOCKS_PREDICTED] + (clear_in ? CLEAR_OVERRIDES : 0))
        tb_error($sformatf("counters: S2_OVERRIDES %0d above BLOCKS_PREDICTED %0d", value[S2_OVERRIDES],
                           value[BLOCKS_PREDICTED]));
      if (value[S3_OVERRIDES] > value[BLOCKS_PREDICTED] + (clear_in ? CLEAR_OVERRIDES : 0))
        tb_error($sformatf("counters: S3_OVERRIDES %0d above BLOCKS_PREDICTED %0d", value[S3_OVERRIDES],
                           value[BLOCKS_PREDICTED]));
      if (ifu > value[BLOCKS_PREDICTED] + (clear_in ? CLEAR_ENTRIES : 0))
        tb_error($sformatf("counters: the IFU redirect counters add up to %0d, above BLOCKS_PREDICTED %0d", ifu,
                           value[BLOCKS_PREDICTED]));
      if (value[ICACHE_MISSES] > value[ICACHE_LOOKUPS])
        tb_error($sformatf("counters: ICACHE_MISSES %0d above ICACHE_LOOKUPS %0d", value[ICACHE_MISSES],
                           value[ICACHE_LOOKUPS]));
      if (2 * value[ICACHE_MISSES] < ar - value[PREFETCHES] - (clear_in ? CLEAR_READS : 0))
        tb_error($sformatf("counters: ICACHE_MISSES %0d below half of %0d AR transfers minus %0d PREFETCHES",
                           value[ICACHE_MISSES], ar, value[PREFETCHES]));
      if (value[ITLB_MISSES] > value[ITLB_LOOKUPS])
        tb_error($sformatf("counters: ITLB_MISSES %0d above ITLB_LOOKUPS %0d", value[ITLB_MISSES],
                           value[ITLB_LOOKUPS]));
      if (value[ITLB_MISSES] < walks - (clear_in ? CLEAR_WALKS : 0))
        tb_error($sformatf("counters: ITLB_MISSES %0d below the %0d demand walk requests", value[ITLB_MISSES],
                           walks));
      if (value[UOP_HITS] > value[UOP_LOOKUPS])
        tb_error($sformatf("counters: UOP_HITS %0d above UOP_LOOKUPS %0d", value[UOP_HITS], value[UOP_LOOKUPS]));
    end
    snapshots++;
    $display("counters: snapshot %0d (%s) at cycle %0d: %0d cycles, %0d ops, %0d blocks, %0d IFU redirects, %0d lookups, %0d misses, %0d walks, %0d prefetches%s",
             snapshots, why, edge_index, value[CYCLES], value[OPS_DELIVERED], value[BLOCKS_PREDICTED], ifu,
             value[ICACHE_LOOKUPS], value[ICACHE_MISSES], value[WALKS], value[PREFETCHES],
             bounded ? ", bounds between counters checked" : "");
  endtask

  // Check PERF_CTRL, reads of unmapped words and writes to read-only ones
  task automatic check_access_rules();
    logic [31:0] data;
    bit slverr;
    longint m, value;
    logic [11:0] address;
    int k = pick(0, Counters - 1);

    access(0, REG_PERF_CTRL, 0, 0, data, slverr, m);
    if (slverr || data != {31'b0, freeze})
      tb_error($sformatf("counters: PERF_CTRL reads %h (error %0d), expected %h", data, slverr, {31'b0, freeze}));
    case (pick(0, 3))
      0: address = 12'h018 + 12'(4 * pick(0, 57));
      1: address = REG_PERF_END + 12'(4 * pick(0, 909));
      2: address = REG_PERF_BASE + 12'(8 * k) + 12'(pick(1, 3));
      default: address = 12'h014 + 12'(pick(1, 3));
    endcase
    access(0, address, 0, 0, data, slverr, m);
    if (data != 0 || !slverr)
      tb_error($sformatf("counters: unmapped read of %h gives %h, error %0d", address, data, slverr));
    access(1, address, 32'hFFFF_FFFF, 4'hF, data, slverr, m);
    if (!slverr) tb_error($sformatf("counters: unmapped write of %h without PSLVERR", address));

    // A counter write between the halves of a read leaves the high-word
    // buffer, and the next full read shows the written bytes
    begin
      logic [31:0] low, high;
      int j = exact_counter(k) ? k : CYCLES;
      read_low(j, low, m);
      write_counter(j, 1, $urandom, chance(50) ? 4'hF : 4'(pick(1, 15)));
      read_high(j, high);
      buffer_write_checks++;
      read_counter(j, 0, value);
    end

    // A PERF_CTRL write without byte 0 changes nothing
    access(1, REG_PERF_CTRL, 32'h3, 4'hE, data, slverr, m);
    if (slverr) tb_error("counters: PERF_CTRL write without byte 0 answered with PSLVERR");
    read_counter(CYCLES, 0, value);
    invalid_accesses += 3;
  endtask

  // Write one word of a counter
  task automatic write_counter(int k, bit high, logic [31:0] data, logic [3:0] strobe = 4'hF);
    logic [31:0] unused;
    bit slverr;
    longint m;
    access(1, REG_PERF_BASE + 12'(8 * k + (high ? 4 : 0)), data, strobe, unused, slverr, m);
    if (slverr) tb_error($sformatf("counters: %s_%s write answered with PSLVERR", names[k], high ? "HI" : "LO"));
  endtask

  // Write both words, in either order and now and then with byte strobes
  task automatic write_value(int k, logic [63:0] value);
    bit high_first = chance(50);
    logic [3:0] strobe[2];
    foreach (strobe[w]) strobe[w] = chance(25) ? 4'(pick(1, 15)) : 4'hF;
    write_counter(k, high_first, high_first ? value[63:32] : value[31:0], strobe[0]);
    write_counter(k, !high_first, high_first ? value[31:0] : value[63:32], strobe[1]);
  endtask

  // A value just below 2**32 or 2**64, by a margin the counter can cross soon
  function automatic logic [63:0] near_boundary(int k, bit top);
    int unsigned margin = k == CYCLES ? pick(4, 200) : k == OPS_DELIVERED ? pick(4, 100) : pick(1, 12);
    return (top ? 64'hFFFF_FFFF_FFFF_FFFF : 64'h0000_0000_FFFF_FFFF) - 64'(margin);
  endfunction

  // Pick an exact event counter, OPS_DELIVERED until it has carried and
  // wrapped, because it moves fastest
  function automatic int exact_event_counter();
    int choices[$] = '{OPS_DELIVERED, BACKEND_STALL_CYCLES, EMPTY_CYCLES, MISPREDICTS, FLUSHES};
    if (!mem_absent) choices.push_back(WALKS);
    if (carries_seen[OPS_DELIVERED] == 0 || wraps_seen[OPS_DELIVERED] == 0) return OPS_DELIVERED;
    return choices[pick(0, choices.size() - 1)];
  endfunction

  // Preset CYCLES and an event counter while counting, then read them on

  task automatic preset_running();
    longint value;
    int k[2];
    bit top[2];
    k[0] = CYCLES;
    k[1] = exact_event_counter();
    foreach (k[i]) begin
      top[i] = (running_presets + i) % 2 == 1;
      write_value(k[i], near_boundary(k[i], top[i]));
    end
    running_presets++;
    if (verbosity > 0)
      $display("counters: %0d presets of %s and %s near 2**%0d and 2**%0d", edge_index, names[k[0]], names[k[1]],
               top[0] ? 64 : 32, top[1] ? 64 : 32);
    repeat (pick(0, 3)) begin
      repeat (pick(0, 150)) @(posedge clk);
      foreach (k[i]) read_counter(k[i], 1, value);
    end
    repeat (pick(100, 400)) @(posedge clk);
    foreach (k[i]) read_counter(k[i], 1, value);
  endtask

  // Save every counter while frozen, write others, count on now and then,
  // and restore the saved values before counting again
  task automatic save_and_restore();
    logic [63:0] saved[Counters];
    longint value;
    write_perf_ctrl(32'h1);
    freezes++;
    for (int k = 0; k < Counters; k++) begin
      read_counter(k, 0, value);
      saved[k] = last_raw;
    end
    for (int k = 0; k < Counters; k++) begin
      if (!chance(60)) continue;
      case (pick(0, 2))
        0: write_value(k, near_boundary(k, 0));
        1: write_value(k, near_boundary(k, 1));
        default: write_value(k, {$urandom, $urandom});
      endcase
      read_counter(k, chance(50), value);
    end
    if (chance(50)) begin
      write_perf_ctrl(32'h0);
      repeat (pick(50, 300)) @(posedge clk);
      write_perf_ctrl(32'h1);
      for (int k = 0; k < Counters; k++) read_counter(k, 0, value);
    end
    for (int k = 0; k < Counters; k++) begin
      write_counter(k, 0, saved[k][31:0]);
      write_counter(k, 1, saved[k][63:32]);
    end
    for (int k = 0; k < Counters; k++) begin
      read_counter(k, 0, value);
      if (last_raw != saved[k])
        tb_error($sformatf("counters: %s restored to %h, reads %h", names[k], saved[k], last_raw));
    end
    write_perf_ctrl(32'h0);
    restores++;
    if (verbosity > 0) $display("counters: %0d counters saved and restored", Counters);
  endtask

  // Clear while counting, and read right after
  task automatic clear_and_read();
    longint value;
    logic [31:0] data;
    longint m;
    write_perf_ctrl({30'b0, 1'b1, freeze});
    clears++;
    read_low(OPS_DELIVERED, data, m);
    if (data != 0) tb_error($sformatf("counters: OPS_DELIVERED_LO reads %0d in the second cycle after a clear", data));
    void'(check_value(OPS_DELIVERED, 64'(data), m, "_LO"));
    read_counter(CYCLES, 1, value);
  endtask

  // Freeze, check that nothing moves, and run on
  task automatic freeze_and_read();
    longint first[Counters], again;
    int k = pick(0, Counters - 1);
    write_perf_ctrl(32'h1);
    freezes++;
    read_counter(CYCLES, 0, first[CYCLES]);
    read_counter(k, 1, first[k]);
    repeat (pick(5, 60)) @(posedge clk);
    read_counter(CYCLES, 1, again);
    if (again != first[CYCLES]) tb_error($sformatf("counters: CYCLES moved from %0d to %0d while frozen",
                                                   first[CYCLES], again));
    read_counter(k, 1, again);
    if (again != first[k]) tb_error($sformatf("counters: %s moved from %0d to %0d while frozen", names[k], first[k],
                                              again));

    // Leave the freeze with a clear now and then, which makes the bounds hold
    // again, or clear while frozen and check that every counter stays 0
    case (pick(0, 2))
      0: begin
        write_perf_ctrl(32'h2);
        clears++;
      end
      1: begin
        write_perf_ctrl(32'h3);
        clears++;
        repeat (pick(0, 20)) @(posedge clk);
        read_counter(k, 1, again);
        if (again != 0) tb_error($sformatf("counters: %s reads %0d after a clear with FREEZE set", names[k], again));
        read_counter(CYCLES, 0, again);
        if (again != 0) tb_error($sformatf("counters: CYCLES reads %0d after a clear with FREEZE set", again));
        write_perf_ctrl(32'h0);
      end
      default: write_perf_ctrl(32'h0);
    endcase
  endtask

  // Reset in mid-traffic, then read in the first cycles after it
  task automatic reset_and_read();
    longint value;
    $display("counters: reset in mid-traffic at cycle %0d", edge_index);
    tb.reset_block(pick(1, 20));
    tb.backend.last_commit_cycle = tb.cycle;
    resets_done++;
    read_counter(CYCLES, 0, value);
    for (int k = 0; k < Counters; k++) read_counter(k, 0, value);
  endtask

  task automatic toggle_prefetch();
    logic [31:0] value = ctrl ^ (32'h1 << CTRL_PREFETCH);
    tb.write_ctrl(value);
    prefetch_toggles++;
    if (verbosity > 0) $display("counters: %0d CTRL.PREFETCH set to %0d", edge_index, value[CTRL_PREFETCH]);
  endtask

  initial begin
    string parity_mode;
    void'($value$plusargs("perf_check=%d", enabled));
    void'($value$plusargs("perf_absent=%d", absent));
    void'($value$plusargs("perf_mem_absent=%d", mem_absent));
    void'($value$plusargs("perf_uop_absent=%d", uop_absent));
    void'($value$plusargs("perf_interval=%d", interval));
    void'($value$plusargs("perf_resets=%d", resets));
    void'($value$plusargs("perf_presets_first=%d", presets_first));
    void'($value$plusargs("prefetch_toggle=%d", prefetch_toggle));
    void'($value$plusargs("verbose=%d", verbosity));
    if ($value$plusargs("parity_inject=%s", parity_mode)) parity_clean = parity_mode == "none";
    foreach (met_increment[k]) met_increment[k] = 0;
    foreach (carries_seen[k]) carries_seen[k] = 0;
    foreach (wraps_seen[k]) wraps_seen[k] = 0;
    foreach (offset[k]) offset[k] = 0;
    foreach (held_valid[k]) held_valid[k] = 0;
    foreach (preset_kind[k]) preset_kind[k] = 0;
    if (enabled || prefetch_toggle != 0) begin
      wait (tb.running);
      @(posedge clk);
      if (absent) enabled = 0;
      if (absent) $display("counters: +perf_absent=1, the performance counters are not checked");

      // Other users of the APB leave only the final snapshot to this checker
      if (tb.resets != 0 || tb.ctrl_toggle_permille != 0 || tb.parity.enabled && !parity_clean) begin
        if (prefetch_toggle != 0) tb_error("counters: +prefetch_toggle cannot share the APB with other users");
        if (enabled) $display("counters: the APB is shared in this run, so only the final snapshot is taken");
        final_only = 1;
      end
      if (enabled && !final_only) begin
        longint value;
        $display("counters: checking 25 counters from the ports, a read every %0d cycles or so", interval);
        for (int k = 0; k < Counters; k++) read_counter(k, 0, value);
        $display("counters: values after reset and initialization checked at cycle %0d", edge_index);
      end
      while (!stopping && !tb.backend.done && !final_only) begin
        int choice;
        repeat (pick(interval / 2, interval)) @(posedge clk);
        if (stopping || tb.backend.done || !rst_n) break;
        busy = 1;
        if (prefetch_toggle != 0 && chance(int'(prefetch_toggle))) toggle_prefetch();
        if (enabled) begin
          longint value;
          // Take the steps in turn, so that every kind comes in a short run,
          // or every other step a write when the presets come first
          choice = presets_first ? (steps % 2 == 0 ? 10 + steps / 2 % 2 : steps / 2 % 10) : steps % 12;
          steps++;
          if (resets_done < int'(resets) && tb.backend.committed_ops >= next_reset_at) begin
            next_reset_at = tb.backend.committed_ops + pick(100, 400);
            reset_and_read();
          end
          else if (choice < 4) read_counter(pick(0, Counters - 1), 1, value);
          else if (choice < 5) read_counter(pick(0, 3), 1, value);
          else if (choice < 6) begin
            snapshot("periodic");
            if (chance(50)) begin
              write_perf_ctrl(32'h2);
              clears++;
            end else begin
              write_perf_ctrl(32'h0);
            end
          end
          else if (choice < 7) check_access_rules();
          else if (choice < 8) clear_and_read();
          else if (choice < 9) freeze_and_read();
          else if (choice < 10) read_counter(pick(0, Counters - 1), 1, value);
          else if (choice < 11) preset_running();
          else save_and_restore();
        end
        busy = 0;
      end
    end
  end

  // Final snapshot and the table of counters, called at the end of the run
  task automatic finish();
    stopping = 1;
    wait (!busy);

    // The parity monitor reads PARITY_ERRORS at times of its own, so a run
    // with flips gets no snapshot
    if (enabled && tb.parity.enabled && !parity_clean) begin
      $display("counters: final snapshot left out, the parity monitor shares the APB");
      return;
    end

    if (!enabled) begin
      if (prefetch_toggle != 0) $display("counters: CTRL.PREFETCH toggled %0d times", prefetch_toggles);
      return;
    end
    snapshot("end of run");
    for (int k = 0; k < Counters; k++)
      $display("counters: %-22s %12d   reads meeting an increment %0d", names[k], final_value[k], met_increment[k]);
    $display("counters: %0d reads, %0d exact compares, %0d bound compares, %0d stand-still compares",
             reads, exact_checks, bound_checks, still_checks);
    $display("counters: %0d snapshots, %0d clears, %0d freezes, %0d access rule checks, %0d interleaved high reads, %0d resets",
             snapshots, clears, freezes, invalid_accesses, interleaved_reads, resets_done);
    $display("counters: %0d counter writes (%0d with byte strobes), %0d running presets, %0d restores, %0d high-word buffer checks across a write",
             counter_writes, strobed_writes, running_presets, restores, buffer_write_checks);
    for (int k = 0; k < Counters; k++)
      if (carries_seen[k] + wraps_seen[k] != 0)
        $display("counters: %-22s carried into the high word %0d times, wrapped %0d times", names[k], carries_seen[k],
                 wraps_seen[k]);

    // Runs that put the presets first must have seen the carry and the wrap,
    // on CYCLES and on an event counter, and a restore
    if (presets_first && !final_only) begin
      int event_carries = 0, event_wraps = 0;
      for (int k = 1; k < Counters; k++) begin
        event_carries += carries_seen[k];
        event_wraps += wraps_seen[k];
      end
      if (carries_seen[CYCLES] == 0 || wraps_seen[CYCLES] == 0)
        tb_error("counters: no read of CYCLES showed both a carry into the high word and a wrap");
      if (event_carries == 0 || event_wraps == 0)
        tb_error("counters: no read of an event counter showed both a carry into the high word and a wrap");
      if (restores == 0 || strobed_writes == 0) tb_error("counters: the run made no restore or no strobed write");
    end
    if (tb.backend.done && !final_only) begin
      int met = 0;
      for (int k = 1; k < Counters; k++) met += met_increment[k];
      if (met == 0) tb_error("counters: no read of a counter other than CYCLES met an increment");
    end
    if (tb.backend.done && !final_only && (clears == 0 || freezes == 0 || invalid_accesses == 0))
      tb_error("counters: the run made no clear, freeze or access rule check");
    if (tb.backend.done && resets_done < int'(resets)) tb_error($sformatf("counters: %0d of %0d resets made", resets_done, resets));
  endtask

endmodule
