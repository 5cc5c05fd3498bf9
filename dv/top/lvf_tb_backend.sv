// Behavioral back end

module lvf_tb_backend
  import lvf_tb_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,

    // Delivery
    input  logic [7:0]            dlv_valid,
    output logic                  dlv_ready,
    input  logic [7:0][63:0]      dlv_pc,
    input  logic [7:0][31:0]      dlv_inst,
    input  logic [7:0][31:0]      dlv_raw,
    input  logic [7:0]            dlv_rvc,
    input  logic [7:0][1:0]       dlv_fusion,
    input  logic [7:0][31:0]      dlv_inst2,
    input  logic [7:0][31:0]      dlv_raw2,
    input  logic [7:0]            dlv_rvc2,
    input  logic [7:0][6:0]       dlv_ftq_ptr,
    input  logic [7:0][3:0]       dlv_ftq_offset,
    input  logic [7:0]            dlv_exc_valid,
    input  logic [7:0][3:0]       dlv_exc_cause,
    input  logic [7:0]            dlv_exc_second_half,

    // Redirect
    output logic                  rd_valid,
    output logic                  rd_kind,
    output logic [6:0]            rd_ftq_ptr,
    output logic [3:0]            rd_ftq_offset,
    output logic [63:0]           rd_target,
    output logic                  rd_taken,
    output logic                  rd_fence_i,
    output logic                  rd_sfence_valid,
    output logic                  rd_sfence_addr_valid,
    output logic                  rd_sfence_asid_valid,
    output logic [63:0]           rd_sfence_addr,
    output logic [15:0]           rd_sfence_asid,
    output logic [1:0]            rd_priv,
    output logic [3:0]            rd_satp_mode,
    output logic [15:0]           rd_satp_asid,
    output logic [43:0]           rd_satp_ppn,
    output logic [15:0][7:0]      rd_pmpcfg,
    output logic [15:0][53:0]     rd_pmpaddr,

    // Commit
    output logic [7:0]            cm_valid,
    output logic [7:0][6:0]       cm_ftq_ptr,
    output logic [7:0][3:0]       cm_ftq_offset,

    // PC read
    output logic [3:0][5:0]       pcr_ftq_idx,
    input  logic [3:0][63:0]      pcr_start_pc,
    input  logic [3:0]            pcr_taken_valid,
    input  logic [3:0][3:0]       pcr_taken_offset,
    input  logic [3:0][63:0]      pcr_next_pc,

    // Micro-op hit event
    input  logic                  uop_hit
);

  localparam int READ_START = 0;
  localparam int READ_RESOLVE = 1;

  typedef struct {
    int     handle;
    int     flags;
    int     ptr;
    int     offset;
    int     last_offset;
    longint pc;
    bit     resolved;
    bit     mispredict;
    bit     taken;
    bit     fused_jump;
  } rob_entry_t;

  typedef struct {
    int     handle;
    int     kind;
    int     ptr;
    longint not_before;
  } read_t;

  typedef enum int {
    FULL_IDLE,
    FULL_FILL,
    FULL_SECOND,
    FULL_HOLD
  } full_state_e;

  // Redirect latencies of one class of targets
  class redirect_latency;
    longint count = 0;
    longint sum = 0;
    longint worst = 0;
    longint worst_pc = 0;
    longint histogram[9] = '{default: 0};

    function void add(longint latency, longint pc);
      count++;
      sum += latency;
      histogram[latency > 8 ? 8 : latency]++;
      if (latency > worst) begin
        worst = latency;
        worst_pc = pc;
      end
    endfunction

    // Give the worst case, mean and count in the wording of the measure lines
    function string summary(bit with_pc);
      return $sformatf("at most %0d cycles%s, mean %.2f, over %0d redirects", worst,
                       with_pc ? $sformatf(" (first at %h)", worst_pc) : "", real'(sum) / real'(count), count);
    endfunction

    // List the nonzero bins, the last of which holds 8 cycles and more
    function string histogram_text();
      string text = "";
      for (int cycles = 0; cycles <= 8; cycles++)
        if (histogram[cycles] != 0)
          text = {text, $sformatf(" %0d%s: %0d", cycles, cycles == 8 ? "+" : "", histogram[cycles])};
      return text;
    endfunction
  endclass

  // Knobs
  int unsigned stall_percent = 0;
  int unsigned commit_stall_percent = 0;
  int unsigned commit_width = 8;
  bit          commit_full = 0;
  int unsigned resolve_min = 0;
  int unsigned resolve_max = 12;
  int unsigned replay_permille = 0;
  int unsigned rob_max = 1024;
  int unsigned full_queue_every = 0;
  bit          full_queue_oldest = 0;
  string       full_queue_at = "";
  longint      full_queue_at_pc = -1;
  int unsigned full_queue_quiet = 0;
  bit          full_queue_mid = 0;
  bit          full_queue_second = 1;
  int unsigned full_queue_stall = 0;
  string       full_queue_loop = "";
  longint      full_queue_loop_pc = -1;
  bit          hold_delivery = 0;
  int unsigned flush_after_delay_max = 0;
  int unsigned again_permille = 0;
  int unsigned again_min = 2;
  int unsigned again_max = 6;
  int          verbosity = 0;

  // State
  rob_entry_t  rob[$];
  read_t       reads[$];
  bit          in_rob[int];
  bit          entry_checked[int];
  prediction_t entry_end[int];
  bit          entry_named[int];
  read_t       read_on_port[4];
  bit          read_on_port_valid[4];
  read_t       read_registered[4];
  bit          read_registered_valid[4];
  bit          in_reset = 0;
  logic [7:0]  bundle_valid_prev;
  logic [7:0][63:0] bundle_pc_prev;
  logic [7:0][31:0] bundle_raw_prev;
  logic [7:0][6:0]  bundle_ptr_prev;
  logic [7:0][3:0]  bundle_offset_prev;
  bit          bundle_held_prev = 0;
  int          last_ptr;
  bit          have_last_ptr;
  bit          redirect_now;
  int          victim_handle = -1;
  int unsigned victim_wait = 0;
  bit          ready_now;
  longint      now = 0;

  // Results the testbench reads
  bit          done = 0;
  longint      last_commit_cycle = 0;
  longint      committed_ops = 0;
  longint      delivered_ops = 0;
  longint      dropped_ops = 0;
  longint      redirects = 0;
  longint      replays = 0;
  longint      end_checked_ops = 0;
  longint      first_delivery_cycle = -1;
  int          last_committed_ptr = -1;

  // Calls and returns on wrong paths and at redirects
  longint      wrong_path_stack_ops = 0;
  longint      mispredicts_at_call = 0;
  longint      mispredicts_at_return = 0;
  longint      flushes_at_call = 0;
  longint      flushes_at_return = 0;
  longint      mispredicts_at_fused_call = 0;

  // Redirect latency
  bit          latency_pending = 0;
  longint      latency_start;
  longint      latency_target;
  longint      latency_after_items = 0;
  // With +latency_uop_hits=1 latency_hits takes only targets that the
  // micro-op cache served, and latency_misses the others
  bit          latency_uop_hits = 0;
  redirect_latency latency_hits = new();
  redirect_latency latency_misses = new();
  longint      latency_first_hit;
  longint      latency_gap;
  longint      last_redirect_cycle = 0;
  bit          latency_l2_read;
  longint      latency_miss_l2 = 0;

  // Second redirects a few cycles after a first one, and the targets that
  // hit at their last measured redirect
  longint      again_at = -1;
  int unsigned again_after;
  bit          again_hot;
  bit          issuing_again = 0;
  longint      again_count = 0;
  longint      again_hot_count[8] = '{default: 0};
  bit          target_hot[longint];

  // Throughput window on the benchmark loop
  longint      bench_start_pc = -1;
  int          bench_iteration = 0;
  longint      bench_first_cycle = -1;
  longint      bench_last_cycle = -1;
  longint      bench_ops = 0;
  int          bench_last_item = -1;

  // Full-queue episodes
  full_state_e full_state = FULL_IDLE;
  longint      full_next_at;
  longint      full_since;
  longint      full_last_delivery;
  int          full_episodes = 0;
  int          full_live_at_redirect[$];
  int          full_mark;
  bit          full_start = 0;
  longint      full_ready_at = -1;
  longint      full_stall_until = -1;
  longint      ready_low_cycles = 0;
  int          full_first_at_63 = 0;
  int          full_second_at_64 = 0;
  int          full_reserve_jals = 0;
  int          full_stalled_redirects = 0;
  bit          full_stalled_first = 0;
  int          full_fill_live[$];
  int          full_fill_loop[$];

  initial begin
    void'($value$plusargs("stall_pct=%d", stall_percent));
    void'($value$plusargs("commit_stall_pct=%d", commit_stall_percent));
    void'($value$plusargs("commit_width=%d", commit_width));
    void'($value$plusargs("commit_full=%d", commit_full));
    void'($value$plusargs("resolve_min=%d", resolve_min));
    void'($value$plusargs("resolve_max=%d", resolve_max));
    void'($value$plusargs("replay_permille=%d", replay_permille));
    void'($value$plusargs("rob_max=%d", rob_max));
    void'($value$plusargs("full_queue_every=%d", full_queue_every));
    void'($value$plusargs("full_queue_oldest=%d", full_queue_oldest));
    void'($value$plusargs("full_queue_at=%s", full_queue_at));
    void'($value$plusargs("full_queue_quiet=%d", full_queue_quiet));
    void'($value$plusargs("full_queue_mid=%d", full_queue_mid));
    void'($value$plusargs("full_queue_second=%d", full_queue_second));
    void'($value$plusargs("full_queue_stall=%d", full_queue_stall));
    void'($value$plusargs("full_queue_loop=%s", full_queue_loop));
    void'($value$plusargs("flush_after_delay_max=%d", flush_after_delay_max));
    void'($value$plusargs("redirect_again_permille=%d", again_permille));
    void'($value$plusargs("redirect_again_min=%d", again_min));
    void'($value$plusargs("redirect_again_max=%d", again_max));
    void'($value$plusargs("latency_after_items=%d", latency_after_items));
    void'($value$plusargs("latency_uop_hits=%d", latency_uop_hits));
    void'($value$plusargs("verbose=%d", verbosity));
    full_next_at = full_queue_every;
    set_ports_at_start();
  end

  // Set the reset values at time 0, before the first clock edge
  task automatic set_ports_at_start();
    dlv_ready = 0;
    rd_valid = 0;
    rd_kind = 0;
    rd_ftq_ptr = 0;
    rd_ftq_offset = 0;
    rd_target = 0;
    rd_taken = 0;
    rd_fence_i = 0;
    rd_sfence_valid = 0;
    rd_sfence_addr_valid = 0;
    rd_sfence_asid_valid = 0;
    rd_sfence_addr = 0;
    rd_sfence_asid = 0;
    rd_priv = 2'd3;
    rd_satp_mode = 0;
    rd_satp_asid = 0;
    rd_satp_ppn = 0;
    rd_pmpcfg = '0;
    rd_pmpaddr = '0;
    cm_valid = 0;
    cm_ftq_ptr = '0;
    cm_ftq_offset = '0;
    pcr_ftq_idx = '0;
  endtask

  // Drive the reset values from the next clock edge on
  task automatic clear_ports();
    dlv_ready <= 0;
    rd_valid <= 0;
    rd_kind <= 0;
    rd_ftq_ptr <= 0;
    rd_ftq_offset <= 0;
    rd_target <= 0;
    rd_taken <= 0;
    rd_fence_i <= 0;
    rd_sfence_valid <= 0;
    rd_sfence_addr_valid <= 0;
    rd_sfence_asid_valid <= 0;
    rd_sfence_addr <= 0;
    rd_sfence_asid <= 0;
    rd_priv <= 2'd3;
    rd_satp_mode <= 0;
    rd_satp_asid <= 0;
    rd_satp_ppn <= 0;
    rd_pmpcfg <= '0;
    rd_pmpaddr <= '0;
    cm_valid <= 0;
    cm_ftq_ptr <= '0;
    cm_ftq_offset <= '0;
    pcr_ftq_idx <= '0;
  endtask

  function automatic int rob_find(int handle);
    foreach (rob[i]) if (rob[i].handle == handle) return i;
    return -1;
  endfunction

  // Return 1 when a is enqueued after b
  function automatic bit younger(int a, int b);
    return a[6] == b[6] ? a[5:0] > b[5:0] : a[5:0] < b[5:0];
  endfunction

  function automatic int live_entries();
    if (rob.size() == 0) return 0;
    return ((rob[$].ptr - rob[0].ptr) & 127) + 1;
  endfunction

  function automatic bit committable(rob_entry_t entry);
    if (!(entry.flags & OP_CORRECT)) return 0;
    if (entry.flags & (OP_TRAP | OP_TRANSIENT | OP_VICTIM | OP_FLUSH_AFTER)) return 0;
    if (!entry_checked.exists(entry.ptr) || !entry_checked[entry.ptr]) return 0;
    if ((entry.flags & OP_CONTROL) && (!entry.resolved || entry.mispredict)) return 0;
    return 1;
  endfunction

  // Drop ROB entries from index first on, with their pending reads
  task automatic drop_from(int first);
    while (rob.size() > first) begin
      in_rob.delete(rob[$].handle);
      void'(rob.pop_back());
    end
  endtask

  // Take one delivered op from the model
  task automatic take_op(int lane);
    int flags;
    int handle;
    rob_entry_t entry;
    int ptr = int'(dlv_ftq_ptr[lane]);
    handle = lvf_deliver(longint'(dlv_pc[lane]), int'(dlv_inst[lane]), int'(dlv_raw[lane]), dlv_rvc[lane],
                         int'(dlv_fusion[lane]), int'(dlv_inst2[lane]), int'(dlv_raw2[lane]), dlv_rvc2[lane], ptr,
                         int'(dlv_ftq_offset[lane]), dlv_exc_valid[lane], int'(dlv_exc_cause[lane]),
                         dlv_exc_second_half[lane], flags);
    entry.handle = handle;
    entry.flags = flags;
    entry.ptr = ptr;
    entry.offset = int'(dlv_ftq_offset[lane]);
    entry.last_offset = entry.offset + (dlv_fusion[lane] == 2'd0 ? 0 : dlv_rvc[lane] ? 1 : 2);
    entry.pc = longint'(dlv_pc[lane]);
    entry.resolved = 0;
    entry.mispredict = 0;
    entry.taken = 0;
    entry.fused_jump = dlv_fusion[lane] == 2'd2;
    rob.push_back(entry);
    in_rob[handle] = 1;
    tb.latency.delivered(handle, entry.pc, flags);
    tb.evict.delivered(handle, entry.pc, flags, now);
    delivered_ops++;
    if (!(flags & OP_CORRECT) && lvf_op_stack_kind(handle) != 0) wrong_path_stack_ops++;
    if (verbosity > 1)
      $display("backend: %0d deliver %h ptr %0d offset %0d flags %h", now, dlv_pc[lane], ptr, entry.offset, flags);

    // Read the start PC of each new entry, and resolve control flow later
    if (!have_last_ptr || ptr != last_ptr) begin
      entry_checked[ptr] = 0;
      entry_end.delete(ptr);
      entry_named.delete(ptr);
      if (flags & OP_CORRECT) reads.push_back('{handle, READ_START, ptr, now + 1});
    end
    if (entry_end.exists(ptr)) check_entry_end(entry);
    last_ptr = ptr;
    have_last_ptr = 1;
    if ((flags & OP_CORRECT) && (flags & OP_CONTROL))
      reads.push_back('{handle, READ_RESOLVE, ptr, now + 1 + longint'(pick(resolve_min, resolve_max))});

    // Count jal ops that land in the reserve entry after a full-queue redirect
    if ((full_state == FULL_SECOND || full_state == FULL_HOLD) && (flags & OP_CORRECT) &&
        dlv_inst[lane][6:0] == 7'h6F && live_entries() == 64) begin
      full_reserve_jals++;
      if (verbosity > 0)
        $display("backend: %0d jal %h in the reserve entry, ptr %0d, 64 entries live", now, entry.pc, ptr);
    end

    // Measure the benchmark window and redirect latency
    if ((flags & OP_CORRECT) && bench_start_pc != -1 && lvf_op_item(handle) > bench_last_item) begin
      bench_last_item = lvf_op_item(handle);
      if (entry.pc == bench_start_pc) begin
        bench_iteration++;
        if (bench_iteration == 4) bench_first_cycle = now;
      end
      if (bench_iteration >= 4 && bench_iteration <= 13) begin
        bench_ops++;
        bench_last_cycle = now;
      end
    end
    if (first_delivery_cycle < 0) first_delivery_cycle = now;
    full_last_delivery = now;
  endtask

  // Check that every instruction of an op, a fused pair's second included,
  // starts before its entry's predicted end: at or before the taken offset,
  // or before the next PC of an entry predicted not taken
  function automatic void check_entry_end(rob_entry_t entry);
    prediction_t prediction = entry_end[entry.ptr];
    longint last_pc = entry.pc + 2 * longint'(entry.last_offset - entry.offset);
    end_checked_ops++;
    if (prediction.taken_valid && entry.last_offset > prediction.taken_offset)
      tb_error($sformatf("backend: op %h at ptr %0d offset %0d has an instruction at offset %0d, past the taken offset %0d of its entry",
                         entry.pc, entry.ptr, entry.offset, entry.last_offset, prediction.taken_offset));
    if (!prediction.taken_valid && 2 * longint'(entry.last_offset) >= prediction.next_pc - prediction.start_pc)
      tb_error($sformatf("backend: op %h at ptr %0d offset %0d has an instruction at %h, not before the next PC %h of its entry, predicted not taken",
                         entry.pc, entry.ptr, entry.offset, last_pc, prediction.next_pc));
  endfunction

  // Keep the final prediction of an entry that no redirect has named, and
  // check the ops delivered from it so far
  function automatic void take_entry_end(prediction_t prediction);
    longint span = prediction.next_pc - prediction.start_pc;
    if (entry_named.exists(prediction.ptr)) return;
    if (!prediction.taken_valid && (span < 2 || span > 34))
      tb_error($sformatf("backend: entry at ptr %0d starts at %h, is predicted not taken and has the next PC %h",
                         prediction.ptr, prediction.start_pc, prediction.next_pc));
    entry_end[prediction.ptr] = prediction;
    foreach (rob[i]) if (rob[i].ptr == prediction.ptr) check_entry_end(rob[i]);
  endfunction

  // Answer the reads whose data is on the ports now
  task automatic take_reads();
    for (int port = 0; port < 4; port++) begin
      int index;
      if (!read_registered_valid[port]) continue;
      if (!in_rob.exists(read_registered[port].handle)) continue;
      prediction_reads.push_back('{read_registered[port].ptr, longint'(pcr_start_pc[port]), pcr_taken_valid[port],
                                   int'(pcr_taken_offset[port]), longint'(pcr_next_pc[port])});
      if (read_registered[port].kind == READ_START) begin
        void'(lvf_check_start(read_registered[port].handle, longint'(pcr_start_pc[port])));
        take_entry_end(prediction_reads[$]);
        tb.latency.start_read(read_registered[port].handle, pcr_taken_valid[port]);
        entry_checked[read_registered[port].ptr] = 1;
      end else begin
        longint target;
        bit taken;
        bit mispredict;
        index = rob_find(read_registered[port].handle);
        mispredict = lvf_resolve(read_registered[port].handle, longint'(pcr_start_pc[port]), pcr_taken_valid[port],
                                 int'(pcr_taken_offset[port]), longint'(pcr_next_pc[port]), target, taken) != 0;
        rob[index].resolved = 1;
        rob[index].mispredict = mispredict;
        rob[index].taken = taken;
      end
    end
  endtask

  // Choose at most one redirect for the next cycle
  function automatic void choose_redirect(output int index, output int reason);
    bit hold = full_state != FULL_IDLE;
    index = -1;
    reason = -1;
    if (rob.size() == 0) return;
    if (!hold && (rob[0].flags & (OP_TRAP | OP_TRANSIENT))) begin
      index = 0;
      reason = (rob[0].flags & OP_TRAP) ? REASON_TRAP : REASON_TRANSIENT;
      return;
    end
    if (!hold && (rob[0].flags & OP_FLUSH_AFTER) && rob.size() > 1 && entry_checked.exists(rob[0].ptr) &&
        entry_checked[rob[0].ptr]) begin
      // Hold the flush for a random number of cycles, and every other redirect with it
      if (victim_handle != rob[0].handle) begin
        victim_handle = rob[0].handle;
        victim_wait = pick(0, flush_after_delay_max);
      end
      if (victim_wait != 0) begin
        victim_wait--;
        return;
      end
      if (!(rob[1].flags & OP_VICTIM)) tb_error($sformatf("backend: op after a context change is not marked for flush"));
      index = 1;
      reason = REASON_VICTIM;
      return;
    end
    foreach (rob[i]) begin
      if (rob[i].mispredict && !hold) begin
        index = i;
        reason = REASON_MISPREDICT;
        return;
      end
    end
    if (!hold && replay_permille != 0 && ($urandom % 1000) < replay_permille) begin
      int choices[$];
      foreach (rob[i]) begin
        if ((rob[i].flags & OP_CONTROL) && !rob[i].resolved) break;
        if ((rob[i].flags & OP_CORRECT) && !(rob[i].flags & OP_VICTIM)) choices.push_back(i);
      end
      if (choices.size() != 0) begin
        index = choices[$urandom % choices.size()];
        reason = REASON_REPLAY;
      end
    end
  endfunction

  // Replay the oldest op as the scheduled second redirect
  function automatic void choose_again(output int index, output int reason);
    index = -1;
    reason = -1;
    again_at = -1;
    if (rob.size() == 0 || full_state != FULL_IDLE) return;
    if (!(rob[0].flags & OP_CORRECT) || (rob[0].flags & (OP_VICTIM | OP_FLUSH_AFTER | OP_TRAP | OP_TRANSIENT))) return;
    index = 0;
    reason = REASON_REPLAY;
    issuing_again = 1;
    again_count++;
    if (again_hot && again_after < 8) again_hot_count[again_after]++;
  endfunction

  function automatic void report_again();
    if (again_permille == 0) return;
    $display("backend: %0d second redirects; after a hot target, by cycle 2 to 6: %0d %0d %0d %0d %0d", again_count,
             again_hot_count[2], again_hot_count[3], again_hot_count[4], again_hot_count[5], again_hot_count[6]);
    if (again_hot_count[3] == 0)
      tb_error("backend: no second redirect came in cycle 3 after a redirect to a hot target");
  endfunction

  // Pick an op after the start of the youngest entry, at a different offset
  // each episode, so that the block refetched from it starts at a new PC
  function automatic int mid_entry_op();
    int youngest = rob[$].ptr;
    int want = 2 * (1 + full_episodes % 7);
    int fallback = -1;
    for (int i = rob.size() - 1; i >= 0 && rob[i].ptr == youngest; i--) begin
      if (!(rob[i].flags & OP_CORRECT) || (rob[i].flags & OP_VICTIM) || rob[i].offset == 0) continue;
      if (rob[i].offset == want) return i;
      if (fallback < 0) fallback = i;
    end
    return fallback;
  endfunction

  // Record the entries live at the end of a fill, and those that start at
  // the loop symbol, from the delivered ops' PCs and offsets
  function automatic void record_fill();
    int loop_entries = 0;
    int previous = -1;
    if (full_queue_loop == "") return;
    if (full_queue_loop_pc < 0) begin
      full_queue_loop_pc = lvf_symbol(full_queue_loop);
      if (full_queue_loop_pc == 0) tb_error($sformatf("backend: the program has no symbol %s", full_queue_loop));
    end
    foreach (rob[i]) begin
      if (rob[i].ptr == previous) continue;
      previous = rob[i].ptr;
      if (rob[i].pc - 2 * longint'(rob[i].offset) == full_queue_loop_pc) loop_entries++;
    end
    full_fill_live.push_back(live_entries());
    full_fill_loop.push_back(loop_entries);
    $display("backend: %0d fill %0d ended with %0d entries live, %0d of them at %s (%h), %0d cycles after the last delivery",
             now, full_fill_live.size(), live_entries(), loop_entries, full_queue_loop, full_queue_loop_pc,
             now - full_last_delivery);
  endfunction

  // Full-queue episodes: hold commit until the queue fills, then redirect twice
  function automatic void full_queue_step(output int index, output int reason);
    index = -1;
    reason = -1;
    case (full_state)
      FULL_IDLE: begin
        if ((full_queue_every != 0 && committed_ops >= full_next_at) || full_start) begin
          full_state = FULL_FILL;
          full_since = now;
          full_last_delivery = now;
          full_start = 0;
          full_ready_at = -1;
        end
      end
      FULL_FILL: begin
        bit full = live_entries() >= 63;
        bit waiting;
        if (full && full_ready_at < 0) full_ready_at = now;

        // Wait for the front end to go quiet, or hold delivery for a while first
        waiting = full && (full_queue_quiet != 0 && now - full_last_delivery < full_queue_quiet ||
                           full_queue_stall != 0 && now - full_ready_at < full_queue_stall);
        if (!waiting && (full || (now - full_last_delivery > 400 && now - full_since > 400))) begin
          int pick_index = -1;
          record_fill();
          foreach (rob[i]) if (rob[i].mispredict) begin
            pick_index = i;
            break;
          end
          if (pick_index >= 0) begin
            index = pick_index;
            reason = REASON_MISPREDICT;
          end else if (full_queue_mid) begin
            index = mid_entry_op();
            reason = REASON_REPLAY;
          end else begin
            for (int i = 0; i < rob.size(); i++) begin
              int candidate = full_queue_oldest ? i : rob.size() - 1 - i;
              if ((rob[candidate].flags & OP_CORRECT) && !(rob[candidate].flags & OP_VICTIM)) begin
                index = candidate;
                reason = REASON_REPLAY;
                break;
              end
            end
          end
          if (index >= 0) begin
            full_live_at_redirect.push_back(live_entries());
            if (live_entries() == 63) full_first_at_63++;
            full_stalled_first = full_queue_stall != 0 && ready_low_cycles >= full_queue_stall &&
                                 live_entries() == 63;
            full_state = FULL_SECOND;
            full_mark = index + (reason == REASON_MISPREDICT ? 1 : 0);
            full_since = now;
            full_stall_until = now + full_queue_stall;
            if (verbosity > 0)
              $display("backend: %0d full queue, %0d entries live, redirect at %h", now, live_entries(),
                       rob[index].pc);
          end else begin
            full_state = FULL_IDLE;
            full_next_at = committed_ops + full_queue_every;
          end
        end
      end
      FULL_SECOND: begin
        // Redirect again at the first op delivered after the first redirect,
        // or leave the second redirect to the front end
        bit arrived = rob.size() > full_mark && (rob[full_mark].flags & OP_CORRECT) &&
                      !(rob[full_mark].flags & OP_VICTIM);

        // Count the target block waiting at the held port in the 64th entry
        if (full_stalled_first && !ready_now && dlv_valid[0] && rob.size() != 0 &&
            int'(dlv_ftq_ptr[0]) == ((rob[0].ptr + 63) & 127)) begin
          full_stalled_redirects++;
          full_stalled_first = 0;
        end
        if (arrived && full_queue_second) begin
          index = full_mark;
          reason = REASON_REPLAY;
        end
        if (arrived || now - full_since > 2000) begin
          if (index >= 0) begin
            full_live_at_redirect.push_back(live_entries());
            if (live_entries() == 64) full_second_at_64++;
          end
          full_state = FULL_HOLD;
          full_since = now;
        end
      end
      default: begin
        if (now - full_since > 300) begin
          full_state = FULL_IDLE;
          full_episodes++;
          full_next_at = committed_ops + full_queue_every;
        end
      end
    endcase
  endfunction

  // Drive a redirect at ROB index, with the context of the trace item it goes to
  task automatic issue_redirect(int index, int reason);
    longint target, sfence_addr;
    bit fence_i, sfence, addr_valid, asid_valid;
    int asid, context_item;
    rob_entry_t entry = rob[index];
    longint satp;

    case (lvf_op_stack_kind(entry.handle))
      0: ;
      1: begin
        if (reason == REASON_MISPREDICT) mispredicts_at_call++;
        else flushes_at_call++;
        if (reason == REASON_MISPREDICT && entry.fused_jump) mispredicts_at_fused_call++;
      end
      default: if (reason == REASON_MISPREDICT) mispredicts_at_return++; else flushes_at_return++;
    endcase
    lvf_redirect(entry.handle, reason, target, fence_i, sfence, addr_valid, sfence_addr, asid_valid, asid,
                 context_item);
    entry_named[entry.ptr] = 1;
    rd_valid <= 1;
    rd_kind <= reason != REASON_MISPREDICT;
    rd_ftq_ptr <= 7'(entry.ptr);
    rd_ftq_offset <= 4'(entry.offset);
    rd_target <= 64'(target);
    rd_taken <= reason == REASON_MISPREDICT ? entry.taken : 1'b0;
    rd_fence_i <= fence_i;
    rd_sfence_valid <= sfence;
    rd_sfence_addr_valid <= addr_valid;
    rd_sfence_addr <= 64'(sfence_addr);
    rd_sfence_asid_valid <= asid_valid;
    rd_sfence_asid <= 16'(asid);
    rd_priv <= 2'(lvf_context(context_item, 0));
    satp = lvf_context(context_item, 1);
    rd_satp_mode <= 4'(satp >> 60);
    rd_satp_asid <= 16'(satp >> 44);
    rd_satp_ppn <= 44'(satp);
    for (int i = 0; i < 16; i++) begin
      rd_pmpcfg[i] <= 8'(lvf_context(context_item, 2 + i));
      rd_pmpaddr[i] <= 54'(lvf_context(context_item, 18 + i));
    end
    if (verbosity > 0)
      $display("backend: %0d redirect %0d at %h ptr %0d offset %0d to %h", now, reason, entry.pc, entry.ptr,
               entry.offset, target);

    if (reason == REASON_MISPREDICT) begin
      rob[index].mispredict = 0;
      drop_from(index + 1);
    end else begin
      drop_from(index);
    end
    redirects++;
    if (reason == REASON_REPLAY) replays++;
    redirect_now = 1;
    have_last_ptr = 0;
    if (lvf_committed_items() >= latency_after_items) begin
      latency_pending = 1;
      latency_start = now + 1;
      latency_target = target;
      latency_first_hit = -1;
      latency_l2_read = 0;
      latency_gap = now - last_redirect_cycle;
    end
    last_redirect_cycle = now;

    // Schedule a replay of the oldest op a few cycles after this redirect
    again_at = -1;
    if (!issuing_again && again_permille != 0 && ($urandom % 1000) < again_permille) begin
      again_after = pick(again_min, again_max);
      again_at = now + again_after;
      again_hot = target_hot.exists(target) && target_hot[target];
    end
    tb.latency.redirected();
  endtask

  // Count a redirect whose target missed the micro-op cache, unless its
  // window was read from the L2 on the way
  function automatic void add_miss(longint latency);
    if (latency_l2_read) begin
      latency_miss_l2++;
      return;
    end
    latency_misses.add(latency, latency_target);
    if (verbosity > 0)
      $display("backend: %0d micro-op miss, %0d cycles to %h", now, latency, latency_target);
  endfunction

  // Commit from the head, in order, up to the width chosen for this cycle
  task automatic commit_ops(int budget, bit flush_after_ok);
    int lane = 0;
    while (lane < budget && rob.size() != 0) begin
      rob_entry_t entry = rob[0];
      bit allowed = committable(entry);
      if ((entry.flags & OP_FLUSH_AFTER) && flush_after_ok && entry_checked.exists(entry.ptr) &&
          entry_checked[entry.ptr])
        allowed = 1;
      if (!allowed) break;
      cm_valid[lane] <= 1;
      cm_ftq_ptr[lane] <= 7'(entry.ptr);
      cm_ftq_offset[lane] <= 4'(entry.offset);
      if (lvf_commit(entry.handle) != 0) done = 1;
      if (entry.ptr != last_committed_ptr) tb.train.block_committed(entry.pc - 2 * longint'(entry.offset));
      last_committed_ptr = entry.ptr;
      in_rob.delete(entry.handle);
      void'(rob.pop_front());
      lane++;
      committed_ops++;
      last_commit_cycle = now;
      if (entry.flags & OP_FLUSH_AFTER) break;

      // Start a full-queue episode once the op at the named symbol commits
      if (full_queue_at != "" && full_queue_at_pc < 0) begin
        full_queue_at_pc = lvf_symbol(full_queue_at);
        if (full_queue_at_pc == 0) tb_error($sformatf("backend: the program has no symbol %s", full_queue_at));
      end
      if (full_queue_at_pc > 0 && entry.pc == full_queue_at_pc) begin
        full_start = 1;
        break;
      end
    end
  endtask

  // Valid lanes are contiguous, and a bundle waits unchanged while not taken
  task automatic check_bundle();
    bit gap = 0;
    for (int lane = 0; lane < 8; lane++) begin
      if (!dlv_valid[lane]) gap = 1;
      else if (gap) tb_error($sformatf("backend: delivery lanes %b are not contiguous from lane 0", dlv_valid));
    end
    if (bundle_held_prev && (dlv_valid != bundle_valid_prev || dlv_pc != bundle_pc_prev ||
                             dlv_raw != bundle_raw_prev || dlv_ftq_ptr != bundle_ptr_prev ||
                             dlv_ftq_offset != bundle_offset_prev))
      tb_error($sformatf("backend: bundle at %h changed while dlv_ready was low", bundle_pc_prev[0]));
    bundle_held_prev = dlv_valid[0] && !ready_now && !redirect_now;
    bundle_valid_prev = dlv_valid;
    bundle_pc_prev = dlv_pc;
    bundle_raw_prev = dlv_raw;
    bundle_ptr_prev = dlv_ftq_ptr;
    bundle_offset_prev = dlv_ftq_offset;
  endtask

  // Commit is held for a full-queue episode
  function automatic bit holding_commit();
    return full_state != FULL_IDLE;
  endfunction

  // Hold delivery from the point the queue fills until the stall has also
  // run for its length after the first redirect
  function automatic bit full_stalling();
    if (full_queue_stall == 0) return 0;
    if (full_state == FULL_FILL) return full_ready_at >= 0;
    if (full_state == FULL_SECOND) return now < full_stall_until;
    return 0;
  endfunction

  // Put up to four reads on the PC read ports
  task automatic issue_reads();
    int port = 0;
    int kept[$];
    for (int i = 0; i < reads.size(); i++) begin
      if (!in_rob.exists(reads[i].handle)) continue;
      if (port < 4 && reads[i].not_before <= now + 1) begin
        pcr_ftq_idx[port] <= 6'(reads[i].ptr);
        read_on_port[port] = reads[i];
        read_on_port_valid[port] = 1;
        port++;
      end else begin
        kept.push_back(i);
      end
    end
    begin
      read_t remaining[$];
      foreach (kept[i]) remaining.push_back(reads[kept[i]]);
      reads = remaining;
    end
  endtask

  always @(posedge clk) begin
    now++;
    lvf_set_cycle(now);
    if (!rst_n) begin
      if (!in_reset) lvf_reset();
      in_reset = 1;
      bundle_held_prev = 0;
      rob.delete();
      reads.delete();
      in_rob.delete();
      entry_checked.delete();
      entry_end.delete();
      entry_named.delete();
      foreach (read_on_port_valid[i]) begin
        read_on_port_valid[i] = 0;
        read_registered_valid[i] = 0;
      end
      have_last_ptr = 0;
      last_committed_ptr = -1;
      latency_pending = 0;
      tb.latency.reset();
      bench_iteration = 0;
      bench_ops = 0;
      bench_first_cycle = -1;
      bench_last_item = -1;
      full_state = FULL_IDLE;
      full_next_at = committed_ops + full_queue_every;
      full_start = 0;
      clear_ports();
      ready_now = 0;
      redirect_now = 0;
    end else begin
      int index, reason;
      automatic bit victim_flush = 0;
      in_reset = 0;

      // Sample this cycle: read data, then the delivery transfer
      take_reads();
      read_registered = read_on_port;
      read_registered_valid = read_on_port_valid;
      check_bundle();
      // The target block hit when the first hit event after the redirect
      // cycle came two or more cycles before its op. A later block can hit
      // only once the target has entered the check stage, from which its op
      // reaches the port in the next cycle.
      if (latency_pending && uop_hit && latency_first_hit < 0 && now > latency_start)
        latency_first_hit = now - latency_start;

      // Note an L2 read of the target's 34-byte window, requested or in flight
      if (latency_pending && tb.l2.reading(latency_target & ~64'd63, (latency_target + 33) & ~64'd63))
        latency_l2_read = 1;

      // Skip ops in the redirect's own cycle, which the back end drops even
      // when a wrong path has come back to the target
      if (latency_pending && now > latency_start && dlv_valid[0] && dlv_pc[0] == 64'(latency_target)) begin
        automatic longint latency = now - latency_start;
        automatic bit served = latency_first_hit >= 0 && latency_first_hit <= latency - 2;
        latency_pending = 0;
        target_hot[latency_target] = served;
        if (latency_uop_hits && !served) begin
          add_miss(latency);
        end else begin
          latency_hits.add(latency, latency_target);
          tb.latency.measured(latency_target, latency, latency_first_hit, latency_gap);
        end
      end
      if (dlv_valid[0] && ready_now) begin
        if (redirect_now) begin
          dropped_ops += $countones(dlv_valid);
        end else begin
          for (int lane = 0; lane < 8 && dlv_valid[lane]; lane++) take_op(lane);
        end
      end

      // Decide the next cycle: redirect, commits, reads and ready
      rd_valid <= 0;
      cm_valid <= '0;
      foreach (read_on_port_valid[i]) read_on_port_valid[i] = 0;
      redirect_now = 0;
      full_queue_step(index, reason);
      if (index < 0 && again_at == now) choose_again(index, reason);
      if (index < 0) choose_redirect(index, reason);
      if (index >= 0) begin
        victim_flush = reason == REASON_VICTIM;
        issue_redirect(index, reason);
      end
      issuing_again = 0;
      if (full_state == FULL_IDLE && (victim_flush || !chance(commit_stall_percent)))
        commit_ops(victim_flush ? 8 : int'(commit_full ? commit_width : pick(1, commit_width)),
                   victim_flush);
      issue_reads();
      ready_now = !chance(stall_percent) && rob.size() + 8 <= rob_max && !full_stalling() && !hold_delivery;
      ready_low_cycles = ready_now ? 0 : ready_low_cycles + 1;
      dlv_ready <= ready_now;
    end
  end

endmodule
