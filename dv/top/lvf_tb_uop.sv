// Micro-op cache reach monitor

module lvf_tb_uop
  import lvf_tb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  localparam logic [11:0] REG_UOP_LOOKUPS = 12'h1A0;
  localparam logic [11:0] REG_UOP_HITS = 12'h1A8;

  typedef struct {
    longint lookups;
    longint hits;
  } sample_t;

  // Knobs
  bit          enabled = 0;
  bit          absent = 0;
  int unsigned hits_min = 0;
  int unsigned window_min = 0;
  int unsigned window_warmup = 0;
  int unsigned windows_min = 1;
  int unsigned toggle_cycles = 0;
  int unsigned fusion_cycles = 0;

  // Window symbols and state
  longint      sym_begin = -1;
  longint      sym_end = -1;
  int          seen_items = 0;
  bit          begin_pending = 0;
  bit          end_pending = 0;
  bit          window_open = 0;
  sample_t     window_start;
  int          windows = 0;
  int          windows_short = 0;
  longint      window_hits_total = 0;
  longint      window_hits_least = -1;

  // Enable toggling
  longint      next_toggle = 0;
  longint      next_fusion = 0;
  int          disabled_spans = 0;
  int          enabled_spans = 0;
  int          fusion_flips = 0;
  longint      disabled_lookups = 0;
  bit          cache_on = 1;
  sample_t     disabled_start;
  longint      now = 0;

  // Counts since the last reset, read at the end
  sample_t     final_count;
  bit          read_failed = 0;

  // Keep the final read off the bus while the run process is in an access,
  // which the end of the program can meet at any cycle
  semaphore    bus_lock = new(1);

  // Read the low word of a counter, since a window is far shorter than 2^32 events
  task automatic read_counter(input logic [11:0] addr, output longint value);
    logic [31:0] data;
    bit slverr;
    bus_lock.get(1);
    tb.apb.read(addr, data, slverr);
    bus_lock.put(1);
    if (slverr && !read_failed) begin
      tb_error($sformatf("uop: counter at %h answered with PSLVERR; is the micro-op cache with its counters built?", addr));
      read_failed = 1;
    end
    value = longint'(data);
  endtask

  task automatic sample(output sample_t result);
    read_counter(REG_UOP_LOOKUPS, result.lookups);
    read_counter(REG_UOP_HITS, result.hits);
  endtask

  // Flip one CTRL bit through the testbench, which tells the model
  task automatic flip_ctrl(input int bit_index, output bit now_set);
    logic [31:0] data;
    bit slverr;
    bus_lock.get(1);
    tb.apb.read(REG_CTRL, data, slverr);
    data[bit_index] = !data[bit_index];
    now_set = data[bit_index];
    tb.write_ctrl(data);
    bus_lock.put(1);
  endtask

  // Note the commits of the two symbols. A begin counts only while no
  // window is open or after an end that the monitor has not handled yet.
  always @(posedge clk) begin
    now++;
    if (!rst_n) begin
      begin_pending = 0;
      end_pending = 0;
    end else if (enabled && sym_begin >= 0) begin
      automatic int committed = lvf_committed_items();
      if (committed < seen_items) seen_items = 0;
      for (int i = seen_items; i < committed; i++) begin
        if (lvf_item_pc(i) == sym_begin && (!window_open || end_pending)) begin_pending = 1;
        if (lvf_item_pc(i) == sym_end) end_pending = 1;
      end
      seen_items = committed;
    end
  end

  // Every APB access of this monitor but the final read comes from this one
  // process
  initial begin
    void'($value$plusargs("uop_absent=%d", absent));
    void'($value$plusargs("uop_hits_min=%d", hits_min));
    void'($value$plusargs("uop_window_min=%d", window_min));
    void'($value$plusargs("uop_window_warmup=%d", window_warmup));
    void'($value$plusargs("uop_windows_min=%d", windows_min));
    void'($value$plusargs("uop_toggle_cycles=%d", toggle_cycles));
    void'($value$plusargs("uop_fusion_cycles=%d", fusion_cycles));
    enabled = !absent && (hits_min != 0 || window_min != 0 || toggle_cycles != 0 || fusion_cycles != 0);
    if (absent) begin
      $display("uop: the micro-op cache is absent (+uop_absent), its reach checks are skipped");
    end
    if (enabled) run();
  end

  task automatic run();
    wait (tb.running);
    if (window_min != 0) begin
      sym_begin = lvf_symbol("uop_begin");
      sym_end = lvf_symbol("uop_end");
      if (sym_begin <= 0 || sym_end <= 0) tb_error("uop: the program has no uop_begin or uop_end symbol");
    end
    next_toggle = now + pick(toggle_cycles, 2 * toggle_cycles);
    next_fusion = now + pick(fusion_cycles, 2 * fusion_cycles);
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        window_open = 0;
        cache_on = 1;
        continue;
      end

      // Close a window, then open the next one
      if (end_pending && window_open) begin
        sample_t count;
        longint hits;
        end_pending = 0;
        window_open = 0;
        sample(count);
        hits = count.hits - window_start.hits;
        windows++;
        if (windows > window_warmup) begin
          window_hits_total += hits;
          if (window_hits_least < 0 || hits < window_hits_least) window_hits_least = hits;
          if (hits < window_min) windows_short++;
        end
        if (tb.verbosity > 0)
          $display("uop: window %0d: %0d lookups, %0d hits", windows, count.lookups - window_start.lookups, hits);
      end
      if (begin_pending && !window_open) begin
        window_open = 1;
        end_pending = 0;
        sample(window_start);
        begin_pending = 0;
      end

      // Toggle the enable, and check that no lookup is decided while it is off
      if (toggle_cycles != 0 && now >= next_toggle) begin
        bit set;
        if (!cache_on) begin
          sample_t count;
          sample(count);
          if (count.lookups != disabled_start.lookups) begin
            tb_error($sformatf("uop: %0d lookups counted while CTRL.UOP_CACHE was 0",
                               count.lookups - disabled_start.lookups));
          end
          disabled_lookups += count.lookups - disabled_start.lookups;
        end
        flip_ctrl(CTRL_UOP_CACHE, set);
        cache_on = set;
        if (!set) begin
          // A read in cycle m counts the events up to m-2
          repeat (4) @(posedge clk);
          sample(disabled_start);
          disabled_spans++;
        end else begin
          enabled_spans++;
        end
        next_toggle = now + pick(toggle_cycles, 2 * toggle_cycles);
      end

      // Toggle fusion between fills
      if (fusion_cycles != 0 && now >= next_fusion) begin
        bit set;
        flip_ctrl(CTRL_FUSION, set);
        fusion_flips++;
        next_fusion = now + pick(fusion_cycles, 2 * fusion_cycles);
      end
    end
  endtask

  // Read the counts and judge the reach; called once at the end of the run
  task automatic finish();
    if (!enabled) return;
    if (!rst_n) begin
      tb_error("uop: the run ended in reset, counters not read");
      return;
    end
    sample(final_count);
    $display("uop: since the last reset %0d lookups, %0d hits", final_count.lookups, final_count.hits);
    if (final_count.hits < hits_min)
      tb_error($sformatf("uop: %0d micro-op hits, expected at least %0d", final_count.hits, hits_min));
    if (final_count.hits > final_count.lookups) tb_error("uop: more hits than lookups");
    if (window_min != 0) begin
      $display("uop: %0d windows, %0d after warm-up, least hits %0d, total %0d, %0d below %0d",
               windows, windows > window_warmup ? windows - window_warmup : 0, window_hits_least,
               window_hits_total, windows_short, window_min);
      if (windows < window_warmup + windows_min)
        tb_error($sformatf("uop: %0d windows closed, expected at least %0d", windows, window_warmup + windows_min));
      if (windows_short != 0) tb_error($sformatf("uop: %0d windows had fewer than %0d micro-op hits", windows_short, window_min));
    end
    if (toggle_cycles != 0) begin
      $display("uop: enable toggled off %0d times and on %0d times, %0d lookups while off", disabled_spans,
               enabled_spans, disabled_lookups);
      if (disabled_spans == 0 || enabled_spans == 0) tb_error("uop: the enable was not toggled both ways");
    end
    if (fusion_cycles != 0) begin
      $display("uop: CTRL.FUSION flipped %0d times", fusion_flips);
      if (fusion_flips < 2) tb_error("uop: CTRL.FUSION was not flipped both ways");
    end
  endtask

endmodule
