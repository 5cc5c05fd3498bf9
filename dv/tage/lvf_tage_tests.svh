// TAGE-SC testbench: tests

  // Pattern mixes

  function automatic mix_t default_mix();
    return '{
        always_weight: 10,
        never_weight: 10,
        periodic_weight: 25,
        correlated_weight: 25,
        biased_weight: 20,
        random_weight: 10,
        loop_weight: 5,
        max_period: 16,
        min_trips: 20,
        max_trips: 130,
        max_tap: 60,
        bias_low: 70,
        bias_high: 95
    };
  endfunction

  function automatic mix_t only_mix(pattern_e kind, int unsigned max_period = 16,
                                    int unsigned max_tap = 60);
    mix_t mix;
    mix = '{
        default: 0,
        max_period: max_period,
        max_tap: max_tap,
        bias_low: 70,
        bias_high: 95,
        min_trips: 60,
        max_trips: 130
    };
    case (kind)
      PAT_ALWAYS: mix.always_weight = 1;
      PAT_NEVER: mix.never_weight = 1;
      PAT_PERIODIC: mix.periodic_weight = 1;
      PAT_CORRELATED: mix.correlated_weight = 1;
      PAT_BIASED: mix.biased_weight = 1;
      PAT_LOOP: mix.loop_weight = 1;
      default: mix.random_weight = 1;
    endcase
    return mix;
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic longint unsigned model_count(event_e event_id);
    return longint'(lvf_tage_ref_coverage(int'(event_id)));
  endfunction

  function automatic void require_event(string name, event_e event_id, longint unsigned minimum);
    require(name, model_count(event_id), minimum);
  endfunction

  task automatic progress(int unsigned cycles);
    for (int unsigned done = 0; done < cycles; done += 5000) begin
      run_cycles((cycles - done) > 5000 ? 5000 : (cycles - done));
      $display(
          "%s: cycle %0d, %0d results compared, %0d packets, %0d allocations, use_alt %0d, theta %0d, %0d errors",
          test_name, cycle, cover_compared, cover_packets,
          model_count(EV_ALLOC0) + model_count(EV_ALLOC1) + model_count(EV_ALLOC2) +
          model_count(EV_ALLOC3), lvf_tage_ref_state(0), lvf_tage_ref_state(1), errors);
    end
  endtask

  // Power-up reset and walk, then traffic
  task automatic start_unit();
    reset_and_walk(4, 0, 1'b0);
    traffic_on = 1'b1;
  endtask

  function automatic void report_coverage();
    $display("%s: lookups %0d, s3 results %0d (compared %0d), packets %0d, trained slots %0d",
             test_name, model_count(EV_LOOKUP), model_count(EV_S3), cover_compared,
             model_count(EV_PACKET), model_count(EV_TRAINED_SLOT));
    $display("%s: providers %0d %0d %0d %0d, alternate hits %0d, alternate used %0d, weak provider kept %0d",
             test_name, model_count(EV_PROVIDER0), model_count(EV_PROVIDER1),
             model_count(EV_PROVIDER2), model_count(EV_PROVIDER3), model_count(EV_ALT_HIT),
             model_count(EV_ALT_USED), model_count(EV_WEAK_OWN));
    $display("%s: allocations %0d %0d %0d %0d, second free table %0d, none free %0d, into aged entries %0d, useful resets %0d",
             test_name, model_count(EV_ALLOC0), model_count(EV_ALLOC1), model_count(EV_ALLOC2),
             model_count(EV_ALLOC3), model_count(EV_ALLOC_SECOND),
             model_count(EV_ALLOC_NONE_FREE), model_count(EV_ALLOC_AGED),
             model_count(EV_USEFUL_RESET));
    $display("%s: SC confident %0d, SC overrides %0d, SC trained %0d, theta up %0d down %0d, theta now %0d",
             test_name, model_count(EV_SC_CONFIDENT), model_count(EV_SC_OVERRIDE),
             model_count(EV_SC_TRAIN), model_count(EV_THETA_UP), model_count(EV_THETA_DOWN),
             lvf_tage_ref_state(1));
    $display("%s: packets writing one table for both slots %0d, stepping use_alt twice %0d, training the SC twice %0d, saturated use_alt steps %0d, saturated SC counters %0d",
             test_name, model_count(EV_BOTH_SLOTS_ONE_TABLE), model_count(EV_USE_ALT_TWICE),
             model_count(EV_SC_TWICE), model_count(EV_USE_ALT_SATURATED),
             model_count(EV_SC_SATURATED));
    $display("%s: lookups meeting a landing write %0d, first seeing one %0d, stale-meta packets %0d, waits over a write %0d",
             test_name, model_count(EV_SAME_CYCLE_WRITE), model_count(EV_LAST_CYCLE_WRITE),
             model_count(EV_STALE_META), model_count(EV_WAIT_WRITE));
    $display("%s: restores %0d (%0d replacing s1), wrong-path results %0d, repeated lookups %0d, stalls %0d, enable changes %0d (%0d with s2 busy), longest packet run %0d",
             test_name, cover_restores, cover_restore_replace, cover_wrong_s3, cover_relookups,
             cover_stalls, cover_cfg_toggles, cover_cfg_busy, cover_longest_run);
  endfunction

  // ---------------------------------------------------------------------------
  // Directed lookups
  // ---------------------------------------------------------------------------

  // Look up one block alone, wait for its s3 result, and return its meta
  task automatic lookup_alone(block_t b, output block_t result);
    int unsigned id;
    int unsigned waited;
    int unsigned replace_saved;
    bit          issue_saved;
    replace_saved = replace_permille;
    issue_saved = issue_on;
    replace_permille = 0;
    issue_on = 1'b0;
    while (redirect_armed || s1_full || s2_full || expect_valid) begin
      if (redirect_armed) redirect_cycle = cycle;
      run_cycles(1);
    end
    b.probe = 1'b1;
    probe_queue.push_back(b);
    id = next_id;
    waited = 0;
    while (!(expect_valid && expect_id == id) && waited < 100) begin
      run_cycles(1);
      waited++;
    end
    if (waited >= 100) fail("testbench: a single lookup did not reach s3");
    result = blocks[id];
    issue_on = issue_saved;
    replace_permille = replace_saved;
  endtask

  // Send one packet in a cycle of its own
  task automatic train_alone(block_t b);
    traffic_on = 1'b0;
    idle_inputs();
    drive_packet(b);
    run_cycles(1);
    idle_inputs();
    traffic_on = 1'b1;
  endtask

  // Look up a block and train it with the given outcome
  task automatic lookup_and_train(block_t b, logic [1:0] br_valid, logic [1:0] br_taken,
                                  output block_t seen);
    lookup_alone(b, seen);
    seen.br_valid = br_valid;
    seen.br_taken = br_taken;
    train_alone(seen);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Mixed traffic with every knob, then a probe
  task automatic test_random(int unsigned cycles);
    prog.add_sites(rng.range(60, 300), default_mix());
    issue_percent = 85;
    stall_permille = 20;
    replace_permille = 10;
    mispredict_permille = 30;
    commit_min = 1;
    commit_max = 40;
    commit_hold_permille = 2;
    cfg_toggle_permille = 3;
    base_random_percent = 5;
    start_unit();
    progress(cycles);
    probe_recent();
    require_event("provider in T0", EV_PROVIDER0, 10);
    require_event("provider in T1", EV_PROVIDER1, 10);
    require_event("allocation in T0", EV_ALLOC0, 10);
    require_event("allocation in T2", EV_ALLOC2, 10);
    require_event("packet writing one table for both slots", EV_BOTH_SLOTS_ONE_TABLE, 10);

    // Rarer events, only in the long run
    if (cycles >= 20000) begin
      require_event("SC override of TAGE", EV_SC_OVERRIDE, 1);
      require_event("packet stepping use_alt for both slots", EV_USE_ALT_TWICE, 1);
    end
    require_event("packet training the SC for both slots", EV_SC_TWICE, 10);
    require("restore after a wrong path", cover_restores, 10);
    require("probe lookups", cover_probes, 100);
  endtask

  // Allocation on mispredictions into every table
  task automatic test_alloc();
    mix_t mix;
    mix = default_mix();
    mix.always_weight = 0;
    mix.never_weight = 0;
    mix.biased_weight = 0;
    mix.random_weight = 0;
    mix.max_tap = MAX_TAP;
    prog.escape_permille = 0;
    prog.add_sites(24, mix, 0);
    commit_min = 4;
    commit_max = 30;
    start_unit();
    $display("%s: periodic and correlated branches", test_name);
    progress(12000);

    // Loops of 60 to 130 trips need more than 55 history bits to see the exit
    $display("%s: long loops", test_name);
    switch_program(12, only_mix(PAT_LOOP), 0);
    progress(12000);

    // Blocks that differ only in pc[29:21] share every row and differ in tag.
    // Each is trained against its base four times, so the first ones leave
    // useful entries in every table and the later ones find no free table
    // until the candidates' useful counters have aged.
    $display("%s: blocks sharing their rows", test_name);
    begin
      block_t shared;
      block_t b;
      block_t seen;
      shared = '{default: 0};
      shared.pc = vaddr_t'(rng.next()) & ~vaddr_t'(1);
      shared.hist = hist_state_t'({rng.next(), rng.next()});
      shared.base_fixed = 1'b1;
      shared.base = 2'b01;
      for (int unsigned j = 0; j < 14; j++) begin
        for (int unsigned round = 0; round < 4; round++) begin
          b = shared;
          b.pc[29:21] = shared.pc[29:21] ^ 9'(j + 1);
          lookup_and_train(b, 2'b11, 2'b10, seen);
        end
      end
    end
    probe_recent();
    require_event("allocation in T0", EV_ALLOC0, 20);
    require_event("allocation in T1", EV_ALLOC1, 20);
    require_event("allocation in T2", EV_ALLOC2, 20);
    require_event("allocation in T3", EV_ALLOC3, 20);
    require_event("allocation in the second free table", EV_ALLOC_SECOND, 20);
    require_event("no free table, useful counters aged", EV_ALLOC_NONE_FREE, 4);
    require_event("provider in T1", EV_PROVIDER1, 20);
    require_event("provider in T2", EV_PROVIDER2, 20);
    require_event("provider in T3", EV_PROVIDER3, 20);
    require_event("useful counter up", EV_USEFUL_UP, 50);
    require_event("useful counter down", EV_USEFUL_DOWN, 20);
  endtask

  // A packet that trains nothing but the reset count and the LFSR: a slot
  // without a table hit whose base direction was right
  task automatic count_packets(int unsigned count);
    block_t b;
    b = '{default: 0};
    b.pc = vaddr_t'(rng.next()) & ~vaddr_t'(1);
    b.hist = hist_state_t'({rng.next(), rng.next()});
    b.br_valid = 2'b01;
    b.br_taken = 2'b01;
    b.tage_meta = 32'h0000_0003;
    traffic_on = 1'b0;
    repeat (count) begin
      idle_inputs();
      drive_packet(b);
      run_cycles(1);
    end
    idle_inputs();
    traffic_on = 1'b1;
  endtask

  // Set up block y with its slot 0 provider in T2 and another block's T3
  // entry in y's T3 row with the given useful count, so that a misprediction
  // of y has T3 as its only candidate
  task automatic useful_pair(int unsigned target, output block_t y);
    block_t z;
    block_t seen;
    bit     reached;
    int     u;
    for (int unsigned attempt = 0; attempt < 20; attempt++) begin
      y = '{default: 0};
      y.pc = vaddr_t'(rng.next()) & ~vaddr_t'(1);
      y.hist = hist_state_t'({rng.next(), rng.next()});
      y.br_valid = 2'b01;
      climb_to(y, 2, reached);
      if (!reached) continue;

      // z shares only the T3 row, with another tag
      z = y;
      z.hist.folded_hist.t0 ^= 8'(rng.range(1, 255));
      z.hist.folded_hist.t1.index ^= 10'(rng.range(1, 1023));
      z.hist.folded_hist.t2.index ^= 10'(rng.range(1, 1023));
      z.hist.folded_hist.t3.tag ^= 9'(rng.range(1, 511));
      climb_to(z, 3, reached);
      if (!reached) continue;

      // Step z's useful count: agree with its entry while the alternate
      // differs, else move the entry's counter over
      for (int unsigned step = 0; step < 40; step++) begin
        u = lvf_tage_ref_useful_at(longint'(z.pc), z.hist, 3, 0);
        if (u == int'(target)) break;
        lookup_alone(z, seen);
        seen.br_valid = 2'b01;
        if (seen.tage_meta[1] != !seen.tage_meta[4]) seen.br_taken = {1'b0, !seen.tage_meta[4]};
        else seen.br_taken = {1'b0, seen.tage_meta[4]};
        train_alone(seen);
        run_cycles(2);
      end
      if (lvf_tage_ref_useful_at(longint'(z.pc), z.hist, 3, 0) != int'(target)) continue;
      lookup_alone(y, seen);
      if (seen.tage_meta[7] && seen.tage_meta[6:5] == 2'd2) return;
    end
    fail($sformatf("testbench: no block pair with a T3 useful count of %0d", target));
  endtask

  // Mispredict y in the packet that finds the reset count at its last value,
  // then again until y allocates in T3, looking y up after every packet
  task automatic useful_boundary(int unsigned target, int unsigned packets);
    block_t y;
    block_t seen;
    int     count;
    drain();
    issue_on = 1'b0;
    useful_pair(target, y);
    lookup_alone(y, seen);
    seen.br_valid = 2'b01;
    seen.br_taken = {1'b0, !seen.tage_meta[0]};
    count = lvf_tage_ref_state(4);
    $display("%s: reset count %0d, T3 useful %0d, counting to the boundary", test_name, count,
             target);
    count_packets(16383 - count);
    if (lvf_tage_ref_state(4) != 16383) fail("testbench: reset count not at its last value");
    train_alone(seen);
    cover_boundary++;
    for (int unsigned i = 0; i < packets; i++) begin
      run_cycles(2);
      lookup_alone(y, seen);
      seen.br_valid = 2'b01;
      seen.br_taken = {1'b0, !seen.tage_meta[0]};
      train_alone(seen);
    end
    run_cycles(2);
    lookup_alone(y, seen);
    if (seen.tage_meta[6:5] == 2'd3) cover_boundary_alloc++;
    issue_on = 1'b1;
  endtask

  // Two graceful useful resets met by a packet whose allocation depends on
  // their timing, with traffic before and after
  task automatic test_useful_reset();
    prog.add_sites(400, default_mix(), 0);
    commit_min = 1;
    commit_max = 6;
    start_unit();
    progress(12000);
    useful_boundary(2, 3);
    progress(12000);
    useful_boundary(3, 4);
    progress(6000);
    probe_recent();
    require_event("useful reset", EV_USEFUL_RESET, 2);
    require("mispredicted packet at the reset boundary", cover_boundary, 2);
    require("allocation in T3 after the aged count ran out", cover_boundary_alloc, 2);
    require_event("allocation into an entry freed by a useful reset", EV_ALLOC_AGED, 10);
  endtask

  // Alternate prediction: noisy branches first, then history-bound ones
  task automatic test_alt();
    mix_t noisy;
    noisy = only_mix(PAT_BIASED);
    noisy.random_weight = 1;
    prog.add_sites(80, noisy, 0);
    commit_min = 2;
    commit_max = 20;
    start_unit();
    $display("%s: noisy branches", test_name);
    progress(10000);
    $display("%s: history-bound branches, use_alt %0d", test_name, lvf_tage_ref_state(0));
    switch_program(60, only_mix(PAT_CORRELATED, 16, 30), 0);
    progress(10000);
    probe_recent();
    require_event("use_alt up", EV_USE_ALT_UP, 50);
    require_event("use_alt down", EV_USE_ALT_DOWN, 50);
    require_event("weak provider overruled by the alternate", EV_ALT_USED, 50);
    require_event("weak provider kept with use_alt negative", EV_WEAK_OWN, 50);
    require_event("lookup with use_alt negative", EV_USE_ALT_NEGATIVE, 50);
    require_event("alternate from a lower table", EV_ALT_HIT, 50);
    require_event("use_alt stepped at its limit", EV_USE_ALT_SATURATED, 10);
  endtask

  // SC threshold moves both ways, and the SC overrides TAGE
  task automatic test_sc();
    mix_t steady;
    prog.add_sites(40, only_mix(PAT_RANDOM), 0);
    commit_min = 2;
    commit_max = 20;
    start_unit();
    $display("%s: random branches", test_name);
    progress(6000);
    $display("%s: biased branches, theta %0d", test_name, lvf_tage_ref_state(1));
    switch_program(80, only_mix(PAT_BIASED), 0);
    progress(6000);
    $display("%s: long loops and short periods, theta %0d", test_name, lvf_tage_ref_state(1));
    steady = only_mix(PAT_LOOP);
    steady.periodic_weight = 1;
    steady.max_period = 4;
    switch_program(12, steady, 0);
    progress(12000);

    // New blocks trained taken against a not-taken base: each one's first
    // weak entry gives a correct SC sum under the threshold
    $display("%s: new blocks against their base, theta %0d", test_name, lvf_tage_ref_state(1));
    for (int unsigned i = 0; i < 200; i++) begin
      block_t b;
      block_t seen;
      b = '{default: 0};
      b.pc = vaddr_t'(rng.next()) & ~vaddr_t'(1);
      b.hist = hist_state_t'({rng.next(), rng.next()});
      b.base_fixed = 1'b1;
      b.base = 2'b00;
      for (int unsigned round = 0; round < 3; round++) lookup_and_train(b, 2'b01, 2'b01, seen);
    end
    probe_recent();
    require_event("theta up", EV_THETA_UP, 2);
    require_event("theta down", EV_THETA_DOWN, 2);
    require_event("SC confident", EV_SC_CONFIDENT, 100);
    require_event("SC override of TAGE", EV_SC_OVERRIDE, 20);
    require_event("SC trained", EV_SC_TRAIN, 200);
  endtask

  // Packets every cycle on the rows being looked up, s1 waits over writes,
  // and bursts after long commit holds
  task automatic test_write_conflict();
    prog.add_sites(60, default_mix());
    hot = '{default: 0};
    hot.pc = vaddr_t'(rng.next()) & ~vaddr_t'(1);
    hot.hist = hist_state_t'({rng.next(), rng.next()});
    hot.br_valid = 2'b11;
    hot_on = 1'b1;
    commit_min = 1;
    commit_max = 1;
    start_unit();
    $display("%s: one block every cycle, its packet one cycle after s3", test_name);
    progress(4000);
    $display("%s: s1 waits while the block's rows are written", test_name);
    advance_percent = 30;
    progress(4000);
    $display("%s: program traffic with commit holds and bursts", test_name);
    advance_percent = 100;
    hot_on = 1'b0;
    commit_max = 4;
    commit_hold_permille = 10;
    commit_hold_max = 200;
    progress(6000);
    commit_hold_permille = 0;
    probe_recent();
    require_event("lookup of a row written in the same cycle", EV_SAME_CYCLE_WRITE, 1000);
    require_event("lookup first seeing a write", EV_LAST_CYCLE_WRITE, 1000);
    require_event("packet whose meta missed an earlier write", EV_STALE_META, 1000);
    require_event("block waiting in s1 while its rows are written", EV_WAIT_WRITE, 200);
    require("packets in one run of back-to-back cycles", cover_longest_run, 100);
  endtask

  // Wrong paths after mispredicted blocks and restarts with the saved history
  task automatic test_redirect();
    prog.add_sites(100, default_mix());
    mispredict_permille = 150;
    replace_permille = 40;
    stall_permille = 30;
    commit_min = 2;
    commit_max = 30;
    start_unit();
    progress(15000);
    $display("%s: s1 replaced in most cycles", test_name);
    replace_permille = 600;
    stall_permille = 100;
    progress(5000);
    probe_recent();
    require("restart after a wrong path", cover_restores, 300);
    require("restart replacing a waiting s1 block", cover_restore_replace, 30);
    require("wrong-path results at s3", cover_wrong_s3, 300);
    require("repeated lookup of a waiting block", cover_relookups, 50);
  endtask

  // Enables changed every few cycles with blocks in flight
  task automatic test_cfg();
    prog.add_sites(120, default_mix());
    cfg_toggle_permille = 150;
    stall_permille = 10;
    commit_min = 2;
    commit_max = 20;
    start_unit();
    progress(20000);
    probe_recent();
    require_event("s3 results with TAGE off", EV_CFG_OFF, 500);
    require_event("s3 results with TAGE only", EV_CFG_TAGE_ONLY, 500);
    require_event("s3 results with TAGE and SC", EV_CFG_BOTH, 500);
    require("enable changes with a block in s2", cover_cfg_busy, 200);
    require_event("final direction other than the base", EV_FINAL_DIFFERS_BASE, 100);
    require_event("SC override of TAGE", EV_SC_OVERRIDE, 5);
  endtask


  // Train slot 0 of a block against its TAGE direction until its provider is
  // the given table; fails when an allocation skips past it
  task automatic climb_to(block_t b, int unsigned level, output bit reached);
    block_t seen;
    reached = 1'b0;
    for (int unsigned step = 0; step < 16; step++) begin
      lookup_alone(b, seen);
      if (seen.tage_meta[7] && seen.tage_meta[6:5] == 2'(level)) begin
        reached = 1'b1;
        return;
      end
      if (seen.tage_meta[7] && seen.tage_meta[6:5] > 2'(level)) return;
      seen.br_valid = 2'b01;
      seen.br_taken = {1'b0, !seen.tage_meta[0]};
      train_alone(seen);
      run_cycles(2);
    end
  endtask

  // A block that meets a in one table's row with the same tag, built by
  // moving pc, history and path bits whose effects on the hashes cancel
  function automatic block_t alias_of(block_t a, int unsigned level);
    block_t      b;
    logic [7:0]  d0;
    logic [7:0]  reversed;
    logic [9:0]  d;
    logic [7:0]  e;
    logic [8:0]  f;
    logic [15:0] q;
    logic [9:0]  path_delta;
    b = a;
    if (level == 0) begin
      d0 = 8'(rng.range(1, 255));
      reversed = {<<{d0}};
      b.hist.folded_hist.t0 ^= d0;
      b.pc[20:11] ^= {2'b0, d0};
      b.pc[29:21] ^= {1'b0, reversed};
      return b;
    end
    d = 10'(rng.next());
    e = 8'(rng.next());
    f = 9'(rng.next());
    q = 16'(rng.next());
    case (level)
      1: path_delta = q[9:0];
      2: path_delta = q[15:6];
      default: path_delta = {q[4:0], q[15:11]};
    endcase
    b.hist.path_hist ^= q;
    case (level)
      1: begin
        b.hist.folded_hist.t1.index ^= d;
        b.hist.folded_hist.t1.tag ^= f;
        b.hist.folded_hist.t1.alt_tag ^= e;
      end
      2: begin
        b.hist.folded_hist.t2.index ^= d;
        b.hist.folded_hist.t2.tag ^= f;
        b.hist.folded_hist.t2.alt_tag ^= e;
      end
      default: begin
        b.hist.folded_hist.t3.index ^= d;
        b.hist.folded_hist.t3.tag ^= f;
        b.hist.folded_hist.t3.alt_tag ^= e;
      end
    endcase
    b.pc[20:11] ^= d ^ path_delta;
    b.pc[29:21] ^= f ^ {e, 1'b0};
    return b;
  endfunction

  // Hash aliases: a block trained into each table, then a different block
  // with the same row and tag there must hit the first one's entry
  task automatic test_alias();
    int unsigned alias_hits[4];
    prog.add_sites(100, default_mix());
    commit_min = 2;
    commit_max = 20;
    start_unit();
    progress(3000);
    for (int unsigned round = 0; round < 60; round++) begin
      int unsigned level;
      block_t      a;
      block_t      b;
      block_t      seen;
      bit          reached;
      level = round % 4;
      reached = 1'b0;
      for (int unsigned attempt = 0; attempt < 4 && !reached; attempt++) begin
        a = '{default: 0};
        a.pc = vaddr_t'(rng.next()) & ~vaddr_t'(1);
        a.hist = hist_state_t'({rng.next(), rng.next()});
        a.br_valid = 2'b01;
        climb_to(a, level, reached);
      end
      if (!reached) continue;
      b = alias_of(a, level);
      lookup_alone(b, seen);
      if (seen.tage_meta[7] && seen.tage_meta[6:5] == 2'(level)) alias_hits[level]++;
      progress(200);
    end
    probe_recent();
    require("alias hit in T0", alias_hits[0], 3);
    require("alias hit in T1", alias_hits[1], 3);
    require("alias hit in T2", alias_hits[2], 3);
    require("alias hit in T3", alias_hits[3], 3);
  endtask

  // A block whose row in every tagged table has the given low byte and whose
  // SC0 row is sc_row, from a random history state
  function automatic block_t walk_block(logic [7:0] row, logic [6:0] sc_row);
    block_t      b;
    hist_state_t h;
    vaddr_t      pc;
    logic [9:0]  pc_part;
    logic [9:0]  path_part[4];
    b = '{default: 0};
    h = hist_state_t'({rng.next(), rng.next()});
    pc = vaddr_t'(rng.next()) & ~vaddr_t'(1);
    pc[14:8] = sc_row ^ pc[7:1];
    h.folded_hist.t0 = row ^ pc[8:1] ^ pc[18:11];
    pc_part = pc[10:1] ^ pc[20:11];
    path_part[1] = h.path_hist[9:0];
    path_part[2] = h.path_hist[15:6];
    path_part[3] = {h.path_hist[4:0], h.path_hist[15:11]};
    h.folded_hist.t1.index[7:0] = row ^ pc_part[7:0] ^ path_part[1][7:0];
    h.folded_hist.t2.index[7:0] = row ^ pc_part[7:0] ^ path_part[2][7:0];
    h.folded_hist.t3.index[7:0] = row ^ pc_part[7:0] ^ path_part[3][7:0];
    b.pc = pc;
    b.hist = h;
    b.br_valid = 2'b01;
    return b;
  endfunction

  // Resets of 1 to 6 cycles in mid-traffic. Before each one a block is
  // trained into the rows that the walk clears last, and in the first cycle
  // after the walk it is looked up while a packet with its first, hitless
  // meta mispredicts it, so that its allocation reads the useful counters
  task automatic test_reset();
    int unsigned rounds;
    int unsigned hits_before;
    int unsigned useful_before;
    int unsigned first_cycles;
    int unsigned shuffled_walks;
    int unsigned cut_walks;
    rounds = 8;
    hits_before = 0;
    useful_before = 0;
    first_cycles = 0;
    shuffled_walks = 0;
    cut_walks = 0;
    prog.add_sites(150, default_mix());
    mispredict_permille = 20;
    stall_permille = 10;
    commit_min = 1;
    commit_max = 20;
    start_unit();
    for (int unsigned round = 0; round < rounds; round++) begin
      block_t      special;
      block_t      first;
      block_t      seen;
      bit          shuffled;
      int unsigned last_row;
      int unsigned tagged_row;
      int unsigned reset_cycles;
      int unsigned interrupt_row;
      bit          useful_seen;

      // Only walk rows below 128 clear anything: RAM word w (rows 2w and
      // 2w + 1) and SC row w. In row order the last of them is row 127, in
      // random order the walk ends at a row below 128.
      progress(rng.range(1000, 3000));
      shuffled = round % 2 == 1;
      last_row = shuffled ? rng.below(128) : WALK_ROWS - 1;
      tagged_row = 2 * (last_row % 128) + rng.below(2);
      special = walk_block(8'(tagged_row), 7'(last_row));

      // Train it into the tables with useful entries
      lookup_alone(special, first);
      for (int unsigned i = 0; i < 8; i++) begin
        lookup_alone(special, seen);
        seen.br_valid = 2'b01;
        if (seen.tage_meta[7] && seen.tage_meta[1] != !seen.tage_meta[4])
          seen.br_taken = {1'b0, !seen.tage_meta[4]};
        else seen.br_taken = {1'b0, !seen.tage_meta[0]};
        train_alone(seen);
        run_cycles(2);
      end
      lookup_alone(special, seen);
      if (seen.tage_meta[7]) hits_before++;
      useful_seen = 1'b0;
      for (int t = 0; t < 4; t++)
        if (lvf_tage_ref_useful_at(longint'(special.pc), special.hist, t, 0) > 0) useful_seen = 1'b1;
      if (useful_seen) useful_before++;

      // Reset with traffic in flight
      progress(rng.range(5, 40));
      reset_cycles = rng.range(1, 6);
      interrupt_row = round % 4 == 2 ? rng.range(1, WALK_ROWS - 1) : WALK_ROWS;
      $display("%s: round %0d, reset of %0d cycles in cycle %0d, %0d packets queued, walk %s%s",
               test_name, round, reset_cycles, cycle, commit_queue.size(),
               shuffled ? $sformatf("in random order ending at row %0d", last_row) : "in row order",
               interrupt_row < WALK_ROWS ? $sformatf(", cut by a reset after %0d rows", interrupt_row) : "");
      if (shuffled) shuffled_walks++;
      if (interrupt_row < WALK_ROWS) cut_walks++;
      reset_and_walk(reset_cycles, rng.range(0, 2), 1'b1, shuffled, interrupt_row, last_row);

      // First cycle after the walk
      special.probe = 1'b1;
      issue(special);
      first.br_valid = 2'b01;
      first.br_taken = {1'b0, !first.tage_meta[0]};
      drive_packet(first);
      first_cycles++;
      run_cycles(1);
      idle_inputs();
      traffic_on = 1'b1;
      run_cycles(3);
      lookup_alone(special, seen);
    end
    progress(3000);
    probe_recent();
    require("reset rounds", rounds, rounds);
    require("walk-row block hitting before the reset", hits_before, rounds);
    require("walk-row block with a useful entry before the reset", useful_before, rounds / 2);
    require("lookup and packet in the first cycle after the walk", first_cycles, rounds);
    require("walks in random row order", shuffled_walks, rounds / 2);
    require("walks cut by a reset", cut_walks, 2);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    read_run_args("tage_random");
    rng = new(seed, RNG_OFFSET);
    prog = new(rng);
    real_hist = new();
    lvf_tage_ref_power_up();
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    init_valid = 1'b0;
    init_row = '0;
    cfg_tage = 1'b1;
    cfg_sc = 1'b1;
    s0_pc = '0;
    s0_hist = '0;
    s1_base_taken = '0;
    train_pc = '0;
    train_hist = '0;
    train_br_valid = '0;
    train_br_taken = '0;
    train_tage_meta = '0;
    train_sc_meta = '0;
    train_meta_cycle = 0;
    expect_valid = 1'b0;
    idle_inputs();
    forget_traffic();
    $display("%s: seed %0d", test_name, seed);
    case (test_name)
      "tage_random":         test_random(30000);
      "tage_random_init":    test_random(10000);
      "tage_alloc":          test_alloc();
      "tage_useful_reset":   test_useful_reset();
      "tage_alt":            test_alt();
      "tage_sc":             test_sc();
      "tage_write_conflict": test_write_conflict();
      "tage_redirect":       test_redirect();
      "tage_cfg":            test_cfg();
      "tage_reset":          test_reset();
      "tage_alias":          test_alias();
      default:               fail($sformatf("unknown test %s", test_name));
    endcase
    report_coverage();
    report_verdict();
    $finish;
  end

  `include "lvf_tb_watchdog.svh"
