// Return stack testbench

module lvf_ras_tb;

  import lvf_pkg::*;
  import lvf_ras_pkg::*;

  localparam int unsigned CycleLimit = 200000;
  localparam int unsigned Slots = 32;

  // Speculative pointers and top of the reference
  typedef struct {
    logic [5:0] tosw;
    logic [5:0] tosr;
    bit         tosr_valid;
    logic [4:0] ssp;
    vaddr_t     top;
  } model_state_t;

  // One predicted block on the modelled path, with its snapshot as the
  // reference holds it and as s1_state gave it
  typedef struct {
    ras_action_t  action;
    model_state_t snapshot;
    ras_state_t   port_snapshot;
  } block_t;

  typedef enum int {
    EVENT_NONE,
    EVENT_S2,
    EVENT_S3,
    EVENT_RESTART
  } event_e;

  logic        clk;
  logic        rst_n;
  ras_state_t  s1_state;
  logic        full;
  logic        s2_valid;
  ras_action_t s2_action;
  vaddr_t      s2_top;
  logic        s3_override;
  ras_action_t s3_action;
  vaddr_t      s3_top;
  logic        restart_valid;
  ras_state_t  restart_state;
  ras_action_t restart_action;
  logic        commit_valid;
  ras_slot_t   commit_tosw;
  ras_action_t commit_action;

  lvf_ras u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s1_valid      (1'b1),
      .s1_state      (s1_state),
      .full          (full),
      .s2_valid      (s2_valid),
      .s2_action     (s2_action),
      .s2_top        (s2_top),
      .s3_override   (s3_override),
      .s3_action     (s3_action),
      .s3_top        (s3_top),
      .restart_valid (restart_valid),
      .restart_state (restart_state),
      .restart_action(restart_action),
      .commit_valid  (commit_valid),
      .commit_tosw   (commit_tosw),
      .commit_action (commit_action)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Reference state, kept by the rules of the return stack's description
  vaddr_t       slot_addr     [Slots];
  logic   [5:0] slot_nos      [Slots];
  bit           slot_nos_valid[Slots];
  model_state_t state;
  logic   [5:0] bos;
  vaddr_t       committed     [Slots];
  logic   [4:0] commit_ptr;
  model_state_t s3_before;
  bit           s3_holds;

  // Architectural depth of the path, for drawing actions
  int           depth_committed;
  block_t       inflight      [$];
  int unsigned  max_depth;
  event_e       last_event;
  bit           may_enqueue;
  ras_state_t   s1_sampled;

  // Coverage counts
  int unsigned  count_s2;
  int unsigned  count_s3;
  int unsigned  count_restart;
  int unsigned  count_commit;
  int unsigned  count_full;
  int unsigned  count_s2_tops;
  int unsigned  count_s3_tops;
  int unsigned  count_states;
  int unsigned  count_committed_tops;
  int unsigned  count_errors;
  int unsigned  deepest;
  int unsigned  cycles;
  int           verbosity = 0;

  function automatic bit live(logic [5:0] slot, logic [5:0] tosw);
    return 6'(slot - bos) < 6'(tosw - bos);
  endfunction

  // Apply one action to a state. The slot a push writes is returned, and
  // written only at the edge.
  function automatic model_state_t apply(model_state_t prior, ras_action_t action, output bit write,
                                         output logic [5:0] write_slot, output logic [5:0] write_nos,
                                         output bit write_nos_valid, output bit from_committed);
    model_state_t after = prior;
    write = 0;
    write_slot = '0;
    write_nos = '0;
    write_nos_valid = 0;
    from_committed = 0;

    // Pop: follow the link of a live top, else fall back to the committed stack
    if (action.pop) begin
      if (after.tosr_valid && live(after.tosr, after.tosw)) begin
        logic [4:0] index = after.tosr[4:0];
        after.tosr = slot_nos[index];
        after.tosr_valid = slot_nos_valid[index];
      end else begin
        after.tosr_valid = 0;
      end
      after.ssp = after.ssp - 5'd1;
      if (after.tosr_valid && live(after.tosr, after.tosw)) begin
        after.top = slot_addr[after.tosr[4:0]];
      end else begin
        after.top = committed[after.ssp];
        from_committed = 1;
      end
    end

    // Push into slot tosw
    if (action.push) begin
      write = 1;
      write_slot = after.tosw;
      write_nos = after.tosr;
      write_nos_valid = after.tosr_valid && live(after.tosr, after.tosw);
      after.tosr = after.tosw;
      after.tosr_valid = 1;
      after.tosw = after.tosw + 6'd1;
      after.ssp = after.ssp + 5'd1;
      after.top = action.addr;
    end
    return after;
  endfunction

  function automatic model_state_t peek(model_state_t prior, ras_action_t action);
    bit write, nos_valid, from_committed;
    logic [5:0] slot, nos;
    return apply(prior, action, write, slot, nos, nos_valid, from_committed);
  endfunction

  // Apply an action at the edge, slot write included
  function automatic model_state_t commit_apply(model_state_t prior, ras_action_t action, output bit from_committed);
    bit write, nos_valid;
    logic [5:0] slot, nos;
    model_state_t after = apply(prior, action, write, slot, nos, nos_valid, from_committed);
    if (write) begin
      slot_addr[slot[4:0]] = action.addr;
      slot_nos[slot[4:0]] = nos;
      slot_nos_valid[slot[4:0]] = nos_valid;
    end
    return after;
  endfunction

  function automatic void report(string message);
    count_errors++;
    $error("%s", message);
  endfunction

  // Compare a snapshot at the port with the reference. A tosr that is not
  // both valid and live stands for the committed stack whatever it holds.
  function automatic void check_snapshot(ras_state_t seen, model_state_t expected);
    bit seen_tosr = seen.tosr_valid && live(seen.tosr, seen.tosw);
    bit expected_tosr = expected.tosr_valid && live(expected.tosr, expected.tosw);
    count_states++;
    if (seen.tosw !== expected.tosw || seen.ssp !== expected.ssp || seen.top !== expected.top ||
        seen_tosr !== expected_tosr || expected_tosr && seen.tosr !== expected.tosr)
      report($sformatf("s1_state tosw %0d ssp %0d top %h tosr %0d/%0d, expected tosw %0d ssp %0d top %h tosr %0d/%0d",
                       seen.tosw, seen.ssp, seen.top, seen.tosr, seen_tosr, expected.tosw, expected.ssp,
                       expected.top, expected.tosr, expected_tosr));
  endfunction

  // Depth of the path before block index, or after every block when index is the count
  function automatic int depth_before(int unsigned index);
    int depth = depth_committed;
    for (int unsigned i = 0; i < index; i++) begin
      if (inflight[i].action.pop && depth != 0) depth--;
      if (inflight[i].action.push) depth++;
    end
    return depth;
  endfunction

  // Draw an action that keeps the depth within the limit
  function automatic ras_action_t random_action(int depth);
    ras_action_t action;
    int unsigned pick;
    action = '0;
    action.addr = VADDR_W'({$urandom, $urandom}) & ~VADDR_W'(1);
    pick = $urandom_range(99);
    if (pick < 35) begin
      action.push = depth < int'(max_depth);
    end else if (pick < 65) begin
      action.pop = depth > 0;
    end else if (pick < 75) begin
      action.pop  = depth > 0;
      action.push = depth > 0;
    end
    return action;
  endfunction

  // Drive one cycle of events, check the outputs before the edge and update
  // the reference at it
  task automatic cycle(input int unsigned restart_pct, input int unsigned s3_pct, input int unsigned s2_pct,
                       input int unsigned commit_pct);
    event_e       chosen;
    int unsigned  victim;
    ras_action_t  action;
    bit           do_commit;
    block_t       oldest;
    model_state_t restored;
    model_state_t after_s2;
    bit           full_expected;

    s2_valid      <= 1'b0;
    s3_override   <= 1'b0;
    restart_valid <= 1'b0;
    commit_valid  <= 1'b0;
    chosen = EVENT_NONE;

    // One event that moves the speculative state
    if (inflight.size() != 0 && $urandom_range(99) < restart_pct) begin
      chosen = EVENT_RESTART;
      victim = $urandom_range(inflight.size() - 1);
      action = random_action(depth_before(victim));
      restart_valid  <= 1'b1;
      restart_state  <= inflight[victim].port_snapshot;
      restart_action <= action;
      restored = inflight[victim].snapshot;
      while (inflight.size() > victim + 1) void'(inflight.pop_back());
      inflight[victim].action = action;
      count_restart++;
    end else if (last_event == EVENT_S2 && $urandom_range(99) < s3_pct) begin
      chosen = EVENT_S3;
      action = random_action(depth_before(inflight.size() - 1));
      s3_override <= 1'b1;
      s3_action   <= action;
      inflight[$].action = action;
      count_s3++;
    end else if (may_enqueue && $urandom_range(99) < s2_pct) begin
      block_t block;
      chosen = EVENT_S2;
      action = random_action(depth_before(inflight.size()));
      block.action = action;
      block.snapshot = state;
      block.port_snapshot = s1_sampled;
      s2_valid  <= 1'b1;
      s2_action <= action;
      inflight.push_back(block);
      count_s2++;
    end

    // Commit the oldest block, never the one just predicted
    do_commit = inflight.size() > 1 && $urandom_range(99) < commit_pct &&
        !(chosen == EVENT_RESTART && victim == 0);
    if (do_commit) begin
      oldest = inflight.pop_front();
      commit_valid  <= 1'b1;
      commit_tosw   <= oldest.snapshot.tosw;
      commit_action <= oldest.action;
      if (oldest.action.pop && depth_committed != 0) depth_committed--;
      if (oldest.action.push) depth_committed++;
      if (depth_committed > int'(deepest)) deepest = depth_committed;
      count_commit++;
    end

    // Outputs of this cycle. The s2 top and the s1 snapshot are checked when
    // s2 may act, the s3 top whenever s3 holds the block s2 had.
    #1;
    after_s2 = chosen == EVENT_S2 ? peek(state, action) : state;
    if (verbosity > 0)
      $display("ras: %0d %s push %b pop %b addr %h commit %b, state tosw %0d ssp %0d top %h, port tosw %0d ssp %0d top %h s2_top %h",
               cycles, chosen.name(), action.push, action.pop, action.addr, do_commit, state.tosw, state.ssp,
               state.top, s1_state.tosw, s1_state.ssp, s1_state.top, s2_top);
    if (chosen == EVENT_S2 || chosen == EVENT_NONE) begin
      count_s2_tops++;
      if (s2_top !== state.top) report($sformatf("s2_top %h, expected %h", s2_top, state.top));
      check_snapshot(s1_state, after_s2);
      s1_sampled = s1_state;
      full_expected = 6'(after_s2.tosw - bos) == 6'(Slots);
      if (full !== full_expected)
        report($sformatf("full %b, expected %b with %0d slots live", full, full_expected, 6'(after_s2.tosw - bos)));
      may_enqueue = !full_expected;
      count_full += full_expected;
    end else begin
      may_enqueue = 1'b0;
    end
    if (s3_holds) begin
      count_s3_tops++;
      if (s3_top !== s3_before.top) report($sformatf("s3_top %h, expected %h", s3_top, s3_before.top));
    end

    // Speculative state at the edge: a restart, else an s3 override, else s2
    begin
      model_state_t next = state;
      bit from_committed = 0;
      case (chosen)
        EVENT_RESTART: next = commit_apply(restored, action, from_committed);
        EVENT_S3: next = commit_apply(s3_before, action, from_committed);
        EVENT_S2: next = commit_apply(state, action, from_committed);
        default: ;
      endcase
      count_committed_tops += from_committed;
      s3_before = state;
      s3_holds = chosen == EVENT_S2;
      state = next;
    end

    // Committed stack and bos at the same edge
    if (do_commit) begin
      if (oldest.action.pop) commit_ptr = commit_ptr - 5'd1;
      if (oldest.action.push) begin
        commit_ptr = commit_ptr + 5'd1;
        committed[commit_ptr] = oldest.action.addr;
      end
      bos = oldest.snapshot.tosw;
    end

    last_event = chosen;
    cycles++;
    if (cycles % 5000 == 0)
      $display("ras: cycle %0d, %0d blocks in flight, committed depth %0d, %0d tops checked", cycles,
               inflight.size(), depth_committed, count_s2_tops + count_s3_tops);
    @(posedge clk);
    #1;
  endtask

  // Hold reset for three cycles with random requests, which it must override.
  // The first request after it lands in the first cycle out of reset.
  task automatic reset();
    rst_n <= 1'b0;
    repeat (3) begin
      s2_valid       <= 1'($urandom);
      s2_action      <= random_action(1);
      s3_override    <= 1'($urandom);
      s3_action      <= random_action(1);
      restart_valid  <= 1'($urandom);
      restart_state  <= ras_state_t'({$urandom, $urandom, $urandom});
      restart_action <= random_action(1);
      commit_valid   <= 1'($urandom);
      commit_tosw    <= ras_slot_t'($urandom);
      commit_action  <= random_action(1);
      @(posedge clk);
    end
    rst_n         <= 1'b1;
    s2_valid      <= 1'b0;
    s3_override   <= 1'b0;
    restart_valid <= 1'b0;
    commit_valid  <= 1'b0;

    // Reset clears the pointers, the top and the committed addresses
    state = '{tosw: '0, tosr: '0, tosr_valid: 0, ssp: '0, top: '0};
    s3_before = state;
    s3_holds = 0;
    bos = '0;
    commit_ptr = '0;
    foreach (committed[i]) committed[i] = '0;
    depth_committed = 0;
    inflight.delete();
    last_event  = EVENT_NONE;
    may_enqueue = 1'b1;
    #1;

    // The first block's snapshot is the state straight out of reset
    if (s2_top !== state.top) report($sformatf("s2_top %h after reset, expected %h", s2_top, state.top));
    check_snapshot(s1_state, state);
    s1_sampled = s1_state;
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "ras_random";
    void'($value$plusargs("verbose=%d", verbosity));
    count_s2 = 0;
    count_s3 = 0;
    count_restart = 0;
    count_commit = 0;
    count_full = 0;
    count_s2_tops = 0;
    count_s3_tops = 0;
    count_states = 0;
    count_committed_tops = 0;
    count_errors = 0;
    deepest = 0;
    cycles = 0;
    max_depth = 30;
    foreach (slot_addr[i]) begin
      slot_addr[i] = '0;
      slot_nos[i] = '0;
      slot_nos_valid[i] = 0;
    end
    reset();

    case (test)
      "ras_random": begin
        // Mixed traffic, then bursts with commits held back to fill the slots
        repeat (4000) cycle(8, 10, 70, 40);
        repeat (20) begin
          repeat (150) cycle(2, 5, 90, 3);
          repeat (150) cycle(5, 5, 40, 80);
        end
        $display("ras_random: mixed and stalled phases done");

        // Reset in mid-traffic, with blocks in flight and slots live
        repeat (5) begin
          repeat (300) cycle(5, 5, 80, 20);
          reset();
        end
        repeat (1000) cycle(8, 10, 70, 40);
        $display("ras_random: resets in mid-traffic done");
      end
      "ras_deep": begin
        // Committed chains deeper than 32, whose deepest returns read
        // committed entries that younger calls overwrote
        max_depth = 45;
        repeat (3) begin
          repeat (6000) cycle(3, 3, 70, 60);
          reset();
        end
        $display("ras_deep: deep chains done");
      end
      default: $fatal(1, "unknown test %s", test);
    endcase

    $display("ras: %0d s2 blocks, %0d s3 overrides, %0d restarts, %0d commits", count_s2, count_s3, count_restart,
             count_commit);
    $display("ras: %0d s2 tops, %0d s3 tops and %0d s1 snapshots checked, %0d tops from the committed stack",
             count_s2_tops, count_s3_tops, count_states, count_committed_tops);
    $display("ras: %0d cycles held for a free slot, committed depth up to %0d", count_full, deepest);
    if (test == "ras_random" && count_full == 0) $error("the full stall was never reached");
    if (count_s2_tops < 1000 || count_s3_tops < 100) $error("too few tops checked");
    if (count_committed_tops < 100) $error("too few tops taken from the committed stack");
    if (test == "ras_deep" && deepest <= RAS_ENTRIES) $error("no chain deeper than the stack");
    $display("ras: %s, %0d mismatches", count_errors == 0 ? "PASS" : "FAIL", count_errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (CycleLimit) @(posedge clk);
    $fatal(1, "watchdog: not done after %0d cycles", CycleLimit);
  end

endmodule
