// Return stack testbench

module lvf_ras_tb;

  import lvf_pkg::*;
  import lvf_ras_pkg::*;

  localparam int unsigned CycleLimit = 200000;

  // One predicted block on the modelled path
  typedef struct {
    ras_action_t action;
    ras_state_t  snapshot;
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

  // Reference: the committed stack and the blocks predicted after it
  vaddr_t      committed     [$];
  block_t      inflight      [$];
  int unsigned commit_model;
  int unsigned max_depth;
  event_e      last_event;
  logic        may_enqueue;
  bit          prev_push;

  // Coverage counts
  int unsigned count_s2;
  int unsigned count_s3;
  int unsigned count_restart;
  int unsigned count_commit;
  int unsigned count_full;
  int unsigned count_checked;
  int unsigned deepest;
  int unsigned cycles;

  // Return the stack after the committed entries and every block in flight
  function automatic void speculative_stack(output vaddr_t stack[$]);
    stack = committed;
    foreach (inflight[i]) begin
      if (inflight[i].action.pop && stack.size() != 0) void'(stack.pop_back());
      if (inflight[i].action.push) stack.push_back(inflight[i].action.addr);
    end
  endfunction

  // Depth before block index, or after every block when index is the count
  function automatic int depth_before(int unsigned index);
    int depth;
    depth = committed.size();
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

  function automatic int unsigned live_pushes();
    int unsigned live;
    live = 0;
    foreach (inflight[i]) live += inflight[i].action.push;
    return live;
  endfunction

  // Compare the state with the reference after each edge
  task automatic check_state(input bit check_top);
    vaddr_t stack[$];
    int unsigned expected_count;
    speculative_stack(stack);
    if (check_top && stack.size() != 0) begin
      count_checked++;
      if (u_dut.state_q.top !== stack[$]) begin
        $error("speculative top %h, expected %h at depth %0d", u_dut.state_q.top, stack[$],
               stack.size());
      end
    end
    expected_count = commit_model;
    if (u_dut.commit_count_q !== RAS_COUNT_W'(expected_count)) begin
      $error("committed count %0d, expected %0d", u_dut.commit_count_q, expected_count);
    end
    for (int unsigned k = 0; k < expected_count; k++) begin
      vaddr_t seen;
      seen = u_dut.commit_stack_q[RAS_IDX_W'(u_dut.commit_ptr_q-RAS_IDX_W'(k))];
      if (seen !== committed[committed.size()-1-k]) begin
        $error("committed entry %0d is %h, expected %h", k, seen, committed[committed.size()-1-k]);
        break;
      end
    end
  endtask

  // Drive one cycle of events and update the reference at the edge
  task automatic cycle(input int unsigned restart_pct, input int unsigned s3_pct,
                       input int unsigned s2_pct, input int unsigned commit_pct,
                       input bit check_top);
    event_e      chosen;
    int unsigned victim;
    ras_action_t action;
    bit          do_commit;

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
      restart_state  <= inflight[victim].snapshot;
      restart_action <= action;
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
      block.snapshot = u_dut.state_q;
      s2_valid  <= 1'b1;
      s2_action <= action;
      inflight.push_back(block);
      count_s2++;
    end

    // Commit the oldest block, never the one just predicted
    do_commit = inflight.size() > 1 && $urandom_range(99) < commit_pct &&
        !(chosen == EVENT_RESTART && victim == 0);
    if (do_commit) begin
      block_t oldest;
      oldest = inflight.pop_front();
      commit_valid  <= 1'b1;
      commit_tosw   <= oldest.snapshot.tosw;
      commit_action <= oldest.action;
      if (oldest.action.pop) begin
        if (committed.size() != 0) void'(committed.pop_back());
        if (commit_model != 0) commit_model--;
      end
      if (oldest.action.push) begin
        committed.push_back(oldest.action.addr);
        if (committed.size() > deepest) deepest = committed.size();
        if (commit_model != RAS_ENTRIES) commit_model++;
      end
      count_commit++;
    end

    // The s1 block may enter s2 next cycle only without the full stall. After a
    // restart or an s3 override, s1 is refilled first and holds no block yet.
    #1;
    if (chosen == EVENT_S2 || chosen == EVENT_NONE) begin
      // The slot of the last committed block is freed by the next commit
      if (full !== (live_pushes() + (do_commit && commit_action.push) + prev_push == RAS_ENTRIES))
      begin
        $error("full %b with %0d pushes in flight", full,
               live_pushes() + (do_commit && commit_action.push) + prev_push);
      end
      may_enqueue = !full;
      count_full += full;
    end else begin
      may_enqueue = 1'b0;
    end
    if (do_commit) prev_push = commit_action.push;
    last_event = chosen;
    cycles++;
    if (cycles % 5000 == 0) begin
      $display("ras: cycle %0d, %0d blocks in flight, committed depth %0d", cycles,
               inflight.size(), committed.size());
    end
    @(posedge clk);
    #1;
    check_state(check_top);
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
    committed.delete();
    inflight.delete();
    commit_model = 0;
    last_event   = EVENT_NONE;
    may_enqueue  = 1'b1;
    prev_push    = 1'b0;
    #1;
    check_state(1'b1);
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "ras_random";
    count_s2 = 0;
    count_s3 = 0;
    count_restart = 0;
    count_commit = 0;
    count_full = 0;
    count_checked = 0;
    deepest = 0;
    cycles = 0;
    max_depth = 30;
    reset();

    case (test)
      "ras_random": begin
        // Mixed traffic, then bursts with commits held back to fill the slots
        repeat (4000) cycle(8, 10, 70, 40, 1'b1);
        repeat (20) begin
          repeat (150) cycle(2, 5, 90, 3, 1'b1);
          repeat (150) cycle(5, 5, 40, 80, 1'b1);
        end
        $display("ras_random: mixed and stalled phases done");

        // Reset in mid-traffic, with blocks in flight and slots live
        repeat (5) begin
          repeat (300) cycle(5, 5, 80, 20, 1'b1);
          reset();
        end
        repeat (1000) cycle(8, 10, 70, 40, 1'b1);
        $display("ras_random: resets in mid-traffic done");
      end
      "ras_deep": begin
        // Committed chains deeper than 32, checked against the count rule only
        max_depth = 45;
        repeat (3) begin
          for (int unsigned i = 0; i < 6000; i++) begin
            cycle(3, 3, 70, 60, 1'b0);
          end
          reset();
        end
        $display("ras_deep: deep chains done");
      end
      default: $fatal(1, "unknown test %s", test);
    endcase

    $display("ras: %0d s2 blocks, %0d s3 overrides, %0d restarts, %0d commits", count_s2, count_s3,
             count_restart, count_commit);
    $display("ras: %0d cycles held for a free slot, %0d tops checked, committed depth up to %0d",
             count_full, count_checked, deepest);
    if (test == "ras_random" && count_full == 0) $error("the full stall was never reached");
    if (test == "ras_random" && count_checked < 1000) $error("too few tops checked");
    if (test == "ras_deep" && deepest <= RAS_ENTRIES) $error("no chain deeper than the stack");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (CycleLimit) @(posedge clk);
    $fatal(1, "watchdog: not done after %0d cycles", CycleLimit);
  end

endmodule
