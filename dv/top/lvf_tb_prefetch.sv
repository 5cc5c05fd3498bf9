// Prefetcher monitor and cold-code measurement

module lvf_tb_prefetch
  import lvf_tb_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,

    input logic [7:0]            dlv_valid,
    input logic                  dlv_ready,
    input logic [7:0][63:0]      dlv_pc,
    input logic [7:0][6:0]       dlv_ftq_ptr,
    input logic [7:0][3:0]       dlv_ftq_offset,

    input logic                  rd_valid,
    input logic                  rd_fence_i,
    input logic                  rd_sfence_valid,
    input logic                  rd_sfence_addr_valid,
    input logic                  rd_sfence_asid_valid,
    input logic [63:0]           rd_sfence_addr,
    input logic [15:0]           rd_sfence_asid,
    input logic [1:0]            rd_priv,
    input logic [3:0]            rd_satp_mode,

    input logic [7:0]            cm_valid,
    input logic [7:0][6:0]       cm_ftq_ptr,
    input logic [7:0][3:0]       cm_ftq_offset,

    input logic                  ptw_req_valid,
    input logic                  ptw_req_ready,
    input logic                  ptw_req_id,
    input logic [35:0]           ptw_req_vpn,
    input logic [3:0]            ptw_req_mode,
    input logic [15:0]           ptw_req_asid,
    input logic [43:0]           ptw_req_root_ppn,
    input logic                  ptw_resp_valid,
    input logic                  ptw_resp_id,
    input logic [35:0]           ptw_resp_ppn,
    input logic [1:0]            ptw_resp_fault,

    input logic                  axi_arvalid,
    input logic                  axi_arready,
    input logic [1:0]            axi_arid,
    input logic [47:0]           axi_araddr,
    input logic                  axi_rvalid,
    input logic                  axi_rready,
    input logic [1:0]            axi_rid,
    input logic                  axi_rlast
);

  localparam int CTRL_PREFETCH = 1;

  // A demand miss takes the lowest-numbered free MSHR and a prefetch the
  // highest. An MSHR whose AXI ID has been quiet for this many cycles before
  // an AR transfer was free when that read was allocated, because a read
  // reaches the AR channel within 10 cycles of its allocation when ARREADY is
  // always high, and an MSHR frees at most 5 cycles after its last beat.
  localparam longint QUIET = 20;

  // A CTRL write stops prefetch allocations from the next cycle, and an
  // allocation reaches the AR channel within 10 cycles
  localparam longint OFF_SETTLE = 12;
  localparam longint ALLOC_TO_AR = 10;

  // Cycles the front end must have waited before the fill for a race to count
  localparam longint RACE_WAIT = 4;

  // Passes differ by under 1% with the prefetcher idle, from random resolve
  // delays, so the prefetcher must cut the empty cycles by more than this
  localparam int MIN_CUT_PERCENT = 5;

  typedef struct {
    bit          busy;
    longint      addr;
    longint      accepted;
    bit          prefetch;
    bit          dropped;
  } read_t;

  typedef struct {
    bit          outstanding;
    logic [35:0] vpn;
    logic [3:0]  mode;
    logic [15:0] asid;
    logic [43:0] root;
    bit          cut;
    longint      ppn_now;
    int          fault_now;
  } walk_t;

  typedef struct {
    longint      addr;
    longint      filled;
  } race_t;

  // Knobs
  bit          absent = 0;
  bit          arready_always = 0;
  longint      last_fence_i = -1_000_000;
  bit          ar_waiting_since_fence = 0;
  string       scenario = "";
  bit          measure = 0;
  int unsigned passes_on = 'b10100;
  int unsigned hold_every = 0;
  int unsigned hold_cycles = 0;
  int          verbosity = 0;

  // Ports seen so far
  longint      now = 0;
  longint      op_pc[int];
  longint      youngest_pc = -1;
  longint      last_transfer = -1;
  longint      last_not_ready = -1;
  bit          in_reset = 1;
  bit          translated = 0;
  read_t       reads[4];
  longint      last_activity[4] = '{-1000, -1000, -1000, -1000};
  walk_t       walks[2];
  race_t       races_pending[$];

  // Program symbols
  longint      window_va = -1;
  longint      fault_va = -1;
  longint      cold_start = -1;
  longint      cold_end = -1;

  // Counts
  int          prefetch_reads = 0;
  int          reserve_checks = 0;
  longint      all_busy_cycles = 0;
  int          prefetch_after_all_busy = 0;
  bit          all_busy_seen = 0;
  int          duplicate_checks = 0;
  int          races = 0;
  int          walks_cut = 0;
  int          walks_cut_stale = 0;
  bit          cut_answered = 0;
  int          window_ops_after_cut = 0;
  int          prefetch_walks = 0;
  int          prefetch_walk_faults = 0;
  int          prefetch_walk_faults_at_symbol = 0;
  int          resets_seen = 0;
  int          resets_with_prefetch = 0;
  int          resets_with_reads = 0;
  longint      held_cycles = 0;
  longint      prefetch_off_since = -1;
  int          reads_while_off = 0;

  // Cold-code passes, measured from the commit at cold_start to the commit at cold_end
  int          pass = 0;
  bit          in_pass = 0;
  longint      pass_start;
  longint      pass_ops;
  longint      pass_empty;
  longint      pass_cycles[$];
  longint      pass_ops_list[$];
  longint      pass_empty_list[$];
  bit          pass_prefetch[$];
  bit          ctrl_pending = 0;

  function automatic int outstanding_reads();
    int n = 0;
    foreach (reads[id]) if (reads[id].busy) n++;
    return n;
  endfunction

  // Return 1 when a lower AXI ID than id was quiet, so its MSHR was free when
  // the read on id was allocated, which only a prefetch does
  function automatic bit lower_id_free(int id);
    for (int other = 0; other < id; other++)
      if (!reads[other].busy && now - last_activity[other] > QUIET) return 1;
    return 0;
  endfunction

  // Follow AXI reads, check that a line is never read twice at once, and
  // check the MSHR reserve at each read that only a prefetch can have made
  task automatic take_reads();
    if (axi_rvalid && axi_rready && axi_rlast) begin
      int id = int'(axi_rid);
      if (reads[id].busy && reads[id].prefetch) races_pending.push_back('{reads[id].addr, now});
      reads[id].busy = 0;
      last_activity[id] = now;
    end
    if (outstanding_reads() == 4) begin
      all_busy_cycles++;
      all_busy_seen = 1;
    end
    if (!axi_arvalid) ar_waiting_since_fence = 0;
    if (axi_arvalid && axi_arready) begin
      int id = int'(axi_arid);
      longint addr = longint'(axi_araddr);
      bit prefetch = arready_always && lower_id_free(id);

      // In bare and machine mode a line has one set, so a second read of it
      // while the first is in flight is a duplicate, unless fence.i dropped the first
      if (!translated) begin
        foreach (reads[other]) begin
          if (!reads[other].busy || reads[other].addr != addr || reads[other].dropped) continue;
          tb_error($sformatf("prefetch: line %h read on ID %0d while its read on ID %0d, accepted in cycle %0d, is in flight",
                             addr, id, other, reads[other].accepted));
        end
        duplicate_checks++;
      end
      // A read that transfers within the allocation delay after a fence.i,
      // or that waited at the AR channel since one, may come from an MSHR
      // that the fence.i marked, so a second read of its line is allowed
      reads[id] = '{1, addr, now, prefetch, now - last_fence_i <= ALLOC_TO_AR || ar_waiting_since_fence};
      last_activity[id] = now;
      if (verbosity > 0)
        $display("prefetch: %0d read %h on ID %0d, %0d bytes ahead of the port, %0d reads in flight%s", now, addr, id,
                 addr - youngest_pc, outstanding_reads(), prefetch ? ", made by a prefetch" : "");
      if (prefetch_off_since >= 0 && now - prefetch_off_since > OFF_SETTLE) reads_while_off++;
      if (prefetch && prefetch_off_since >= 0 && now - prefetch_off_since > OFF_SETTLE)
        tb_error($sformatf("prefetch: prefetch read of %h on ID %0d, but CTRL.PREFETCH has been 0 since cycle %0d",
                           addr, id, prefetch_off_since));
      if (prefetch) begin
        int busy = outstanding_reads();
        prefetch_reads++;
        reserve_checks++;
        if (all_busy_seen) prefetch_after_all_busy++;
        all_busy_seen = 0;
        if (busy > 2)
          tb_error($sformatf("prefetch: prefetch read of %h on ID %0d with %0d reads in flight, so it took one of the last two free MSHRs",
                             addr, id, busy));
      end
    end
  endtask

  // A race: the front end delivered everything before a prefetched line and
  // then waited, with the back end ready, until that line's read finished
  task automatic take_delivery(int lane);
    longint pc = longint'(dlv_pc[lane]);
    op_pc[op_key(int'(dlv_ftq_ptr[lane]), int'(dlv_ftq_offset[lane]))] = pc;
    for (int i = races_pending.size() - 1; i >= 0; i--) begin
      if (now - races_pending[i].filled > 5000) begin
        races_pending.delete(i);
        continue;
      end
      if ((pc & ~longint'(63)) != races_pending[i].addr) continue;
      if (last_transfer >= 0 && last_transfer + RACE_WAIT < races_pending[i].filled && last_not_ready < last_transfer) begin
        races++;
        if (verbosity > 0)
          $display("prefetch: %0d front end waited from cycle %0d for line %h, filled in cycle %0d", now, last_transfer,
                   races_pending[i].addr, races_pending[i].filled);
      end
      races_pending.delete(i);
    end
    youngest_pc = pc;
  endtask

  task automatic take_commit(int lane);
    int k = op_key(int'(cm_ftq_ptr[lane]), int'(cm_ftq_offset[lane]));
    longint pc;
    if (!op_pc.exists(k)) return;
    pc = op_pc[k];
    if (pc == window_va && cut_answered) begin
      window_ops_after_cut++;
      cut_answered = 0;
    end
    if (measure && pc == cold_start && !in_pass) begin
      in_pass = 1;
      pass_start = now;
      pass_ops = 0;
      pass_empty = 0;
    end
    if (measure && in_pass) pass_ops++;
    if (measure && pc == cold_end && in_pass) begin
      in_pass = 0;
      pass_cycles.push_back(now - pass_start + 1);
      pass_ops_list.push_back(pass_ops);
      pass_empty_list.push_back(pass_empty);
      pass_prefetch.push_back(tb.counters.ctrl[CTRL_PREFETCH]);
      $display("prefetch: pass %0d, prefetcher %s: %0d cycles, %0d ops, %.2f ops per cycle, %0d cycles with the back end ready and no op",
               pass, tb.counters.ctrl[CTRL_PREFETCH] ? "on" : "off", now - pass_start + 1, pass_ops,
               real'(pass_ops) / real'(now - pass_start + 1), pass_empty);
      pass++;
      ctrl_pending = 1;
    end
  endtask

  // Follow walks, and cut prefetch walks of the window at an sfence.vma
  task automatic take_walks();
    if (ptw_resp_valid) begin
      int id = int'(ptw_resp_id);
      if (walks[id].outstanding) begin
        bit differs = int'(ptw_resp_fault) != walks[id].fault_now ||
                      ptw_resp_fault == 0 && ptw_resp_ppn != 36'(walks[id].ppn_now);
        if (id == 1 && ptw_resp_fault != 0) begin
          prefetch_walk_faults++;
          if (fault_va >= 0 && walks[id].vpn == 36'(fault_va >> 12)) prefetch_walk_faults_at_symbol++;
        end
        if (walks[id].cut && differs) begin
          walks_cut_stale++;
          cut_answered = 1;
        end
        walks[id].outstanding = 0;
      end
    end
    if (ptw_req_valid && ptw_req_ready) begin
      int id = int'(ptw_req_id);
      walks[id] = '{1, ptw_req_vpn, ptw_req_mode, ptw_req_asid, ptw_req_root_ppn, 0, 0, 0};
      if (id == 1) prefetch_walks++;
    end
  endtask

  task automatic take_sfence();
    if (!rd_sfence_valid || window_va < 0) return;
    begin
      longint ppn;
      int level, fault;
      bit x, u, g;
      if (!walks[1].outstanding || walks[1].vpn != 36'(window_va >> 12)) return;
      if (rd_sfence_asid_valid && rd_sfence_asid != walks[1].asid) return;
      if (rd_sfence_addr_valid && rd_sfence_addr[47:12] != walks[1].vpn) return;

      // Keep the translation the tables give now, to compare with the answer
      lvf_walk(int'(walks[1].mode), longint'(walks[1].root), longint'(walks[1].vpn), ppn, level, x, u, g, fault);
      walks[1].cut = 1;
      walks[1].ppn_now = ppn;
      walks[1].fault_now = fault;
      walks_cut++;
      if (verbosity > 0) $display("prefetch: %0d sfence.vma cuts the prefetch walk of %h", now, window_va);
    end
  endtask

  always @(posedge clk) begin
    now++;
    if (!rst_n) begin
      if (!in_reset && (walks[1].outstanding || outstanding_reads() != 0)) begin
        bit prefetch_read;
        prefetch_read = 0;
        foreach (reads[id]) if (reads[id].busy && reads[id].prefetch) prefetch_read = 1;
        resets_seen++;
        if (outstanding_reads() != 0) resets_with_reads++;
        if (walks[1].outstanding || prefetch_read) resets_with_prefetch++;
        if (verbosity > 0 || walks[1].outstanding || prefetch_read)
          $display("prefetch: reset at cycle %0d with %0d reads in flight, prefetch read %0d, prefetch walk %0d", now,
                   outstanding_reads(), prefetch_read, walks[1].outstanding);
      end
      foreach (reads[id]) reads[id].busy = 0;
      foreach (walks[id]) walks[id].outstanding = 0;
      foreach (last_activity[id]) last_activity[id] = now;
      races_pending.delete();
      op_pc.delete();
      youngest_pc = -1;
      last_transfer = -1;
      translated = 0;
      in_pass = 0;
      in_reset = 1;
    end else begin
      in_reset = 0;
      if (!dlv_ready) last_not_ready = now;
      for (int lane = 0; lane < 8; lane++) if (cm_valid[lane]) take_commit(lane);
      if (in_pass && dlv_ready && !dlv_valid[0]) pass_empty++;
      if (dlv_valid[0] && dlv_ready) begin
        for (int lane = 0; lane < 8 && dlv_valid[lane]; lane++) take_delivery(lane);
        last_transfer = now;
      end
      take_walks();
      take_reads();
      if (rd_valid) begin
        translated = rd_priv != 2'd3 && (rd_satp_mode == 4'd8 || rd_satp_mode == 4'd9);
        if (rd_fence_i) begin
          foreach (reads[id]) reads[id].dropped = 1;
          last_fence_i = now;
          ar_waiting_since_fence = axi_arvalid;
        end
        take_sfence();
      end
      if (tb.backend.hold_delivery) held_cycles++;

      // Note when the prefetcher was switched off, from the CTRL writes at the APB
      if (tb.counters.ctrl[CTRL_PREFETCH]) prefetch_off_since = -1;
      else if (prefetch_off_since < 0) prefetch_off_since = now;
    end
  end

  // Hold delivery now and then, so that the prefetcher runs ahead of the fetch
  initial begin
    void'($value$plusargs("pf_hold_every=%d", hold_every));
    void'($value$plusargs("pf_hold_cycles=%d", hold_cycles));
    wait (tb.running);
    if (hold_every != 0 && !absent) begin
      forever begin
        repeat (pick(hold_every / 2, hold_every)) @(posedge clk);
        if (tb.backend.done) break;
        tb.backend.hold_delivery = 1;
        repeat (pick(hold_cycles / 2, hold_cycles)) @(posedge clk);
        tb.backend.hold_delivery = 0;
      end
    end
  end

  int unsigned arready_percent;

  // Switch the prefetcher for the next pass while the program spins between passes
  initial begin
    void'($value$plusargs("pf_absent=%d", absent));
    if ($value$plusargs("axi_arready_pct=%d", arready_percent)) arready_always = arready_percent >= 100;
    void'($value$plusargs("pf_reach=%s", scenario));
    void'($value$plusargs("pf_measure=%d", measure));
    void'($value$plusargs("pf_passes_on=%b", passes_on));
    void'($value$plusargs("verbose=%d", verbosity));
    if (scenario != "" || measure || hold_every != 0) begin
      wait (tb.running);
      if (scenario == "sfence_walk") window_va = program_symbol("prefetch", "window_va");
      if (scenario == "walk_fault") fault_va = program_symbol("prefetch", "fault_va");
      if (measure) begin
        cold_start = program_symbol("prefetch", "cold_start");
        cold_end = program_symbol("prefetch", "cold_end");
        if (tb.ctrl_value[CTRL_PREFETCH] != passes_on[0])
          tb_error("prefetch: +ctrl must set CTRL.PREFETCH as +pf_passes_on has it for pass 0");
        forever begin
          @(posedge clk);
          if (tb.backend.done) break;
          if (ctrl_pending) begin
            logic [31:0] value;
            value = tb.ctrl_value;
            ctrl_pending = 0;
            value[CTRL_PREFETCH] = passes_on[pass];
            tb.write_ctrl(value);
          end
        end
      end
    end
  end

  // Print what the run reached, and fail when the scenario was missed
  task automatic finish();
    if (absent) begin
      $display("prefetch: +pf_absent=1, the prefetcher checks are skipped");
      return;
    end
    if (hold_every != 0) $display("prefetch: delivery held for %0d cycles", held_cycles);
    if (scenario == "" && !measure) return;
    $display("prefetch: %0d prefetch walks, %0d of them answered with a fault (%0d injected), %0d reads checked for duplicates",
             prefetch_walks, prefetch_walk_faults, tb.walker.prefetch_faults_injected, duplicate_checks);
    if (arready_always)
      $display("prefetch: %0d reads recognized as prefetches by their AXI ID, each checked against the MSHR reserve, %0d reads made with the prefetcher off, none of them a prefetch",
               reserve_checks, reads_while_off);
    case (scenario)
      "sfence_walk": begin
        $display("reached: prefetch walks of %h at an sfence.vma of their ASID: %0d, answered stale after it: %0d, %s: %0d",
                 window_va, walks_cut, walks_cut_stale, "ops at the window committed after a stale answer",
                 window_ops_after_cut);
        if (walks_cut_stale == 0 || window_ops_after_cut == 0)
          tb_error("reach: no stale prefetch walk cut by an sfence.vma was reached");
      end
      "walk_fault": begin
        $display("reached: prefetch walks answered with a fault: %0d, at %h: %0d, injected by the walker: %0d",
                 prefetch_walk_faults, fault_va, prefetch_walk_faults_at_symbol, tb.walker.prefetch_faults_injected);
        if (prefetch_walk_faults_at_symbol == 0) tb_error("reach: no prefetch walk of the unmapped page faulted");
      end
      "toggle": begin
        $display("reached: CTRL.PREFETCH writes: %0d, prefetch reads: %0d, reads with the prefetcher off: %0d",
                 tb.counters.prefetch_toggles, prefetch_reads, reads_while_off);
        if (prefetch_reads == 0 || reads_while_off == 0)
          tb_error("reach: no reads both with the prefetcher on and with it off");
      end
      "injected_fault": begin
        $display("reached: prefetch walk faults injected by the walker: %0d", tb.walker.prefetch_faults_injected);
        if (tb.walker.prefetch_faults_injected == 0) tb_error("reach: no prefetch walk fault was injected");
      end
      "race": begin
        $display("reached: prefetch reads: %0d, %s: %0d", prefetch_reads,
                 "lines the front end waited for while their prefetch read was in flight", races);
        if (races == 0) tb_error("reach: no demand fetch met a prefetch read in flight");
      end
      "reserve": begin
        $display("reached: cycles with all four MSHRs in flight: %0d, prefetch reads: %0d, %s: %0d",
                 all_busy_cycles, prefetch_reads, "of them after all four were in flight", prefetch_after_all_busy);
        if (all_busy_cycles == 0 || prefetch_after_all_busy == 0)
          tb_error("reach: no prefetch read after all four MSHRs were in flight");
      end
      "reset": begin
        $display("reached: resets with reads in flight: %0d, with a prefetch read or walk in flight: %0d",
                 resets_with_reads, resets_with_prefetch);
        if (resets_with_prefetch == 0) tb_error("reach: no reset with a prefetch in flight");
      end
      "": ;
      default: tb_error($sformatf("prefetch: unknown +pf_reach=%s", scenario));
    endcase
    if (measure) report_measure();
  endtask

  // Compare the passes with the prefetcher off and on
  task automatic report_measure();
    longint cycles[2], ops[2], empty[2];
    int count[2];
    foreach (cycles[i]) begin
      cycles[i] = 0;
      ops[i] = 0;
      empty[i] = 0;
      count[i] = 0;
    end

    // Pass 0 trains the predictors and is left out
    for (int i = 1; i < pass_cycles.size(); i++) begin
      int on = pass_prefetch[i];
      cycles[on] += pass_cycles[i];
      ops[on] += pass_ops_list[i];
      empty[on] += pass_empty_list[i];
      count[on]++;
    end
    if (count[0] == 0 || count[1] == 0) begin
      tb_error($sformatf("measure: %0d passes with the prefetcher off and %0d with it on after pass 0", count[0],
                         count[1]));
      return;
    end
    for (int on = 0; on < 2; on++)
      $display("measure: cold code, prefetcher %s: %0d cycles, %0d ops, %.2f ops per cycle, %0d cycles with the back end ready and no op (%0d passes)",
               on ? "on" : "off", cycles[on], ops[on], real'(ops[on]) / real'(cycles[on]), empty[on], count[on]);
    $display("measure: the prefetcher cuts the empty cycles by %.1f%% and the cycles by %.1f%%, at least %0d%% wanted",
             100.0 * real'(empty[0] - empty[1]) / real'(empty[0]), 100.0 * real'(cycles[0] - cycles[1]) / real'(cycles[0]),
             MIN_CUT_PERCENT);
    if (100 * (empty[0] - empty[1]) <= MIN_CUT_PERCENT * empty[0] || cycles[1] >= cycles[0])
      tb_error($sformatf("measure: the prefetcher does not cut the miss stalls (%0d against %0d empty cycles)",
                         empty[1], empty[0]));
  endtask

endmodule
