// BPU testbench: tests

  // Benchmark condition: enq_ready stays high in the window
  always @(posedge clk) begin
    if (running && rst_n && measure_on && !measure_done && measure_iteration >= measure_first &&
        ftq.enq_ready !== 1'b1)
      enq_ready_low_seen <= 1'b1;
  end

  task automatic run_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  function automatic string fixed3(real value);
    return $sformatf("%0.3f", value);
  endfunction

  // Reset for a number of cycles and boot at the program's entry
  task automatic reset_and_boot(int unsigned cycles = 4);
    rst_n = 1'b0;
    start = 1'b0;
    boot_pc = prog.entry_pc;
    run_cycles(cycles);
    rst_n = 1'b1;
    start = 1'b1;
    run_cycles(1);
    start = 1'b0;
    wait_for_boot();
  endtask

  task automatic wait_for_boot();
    int unsigned waited;
    waited = 0;
    while (!booted) begin
      run_cycles(1);
      if (++waited > 400) begin
        fail("no boot within 400 cycles of reset");
        break;
      end
    end
  endtask

  task automatic progress(int unsigned cycles);
    for (int unsigned done = 0; done < cycles; done += 5000) begin
      run_cycles((cycles - done) > 5000 ? 5000 : (cycles - done));
      if (!quiet)
        $display("%s: cycle %0d, %0d blocks, %0d on the real path, %0d redirects, %0d packets, %0d errors",
                 test_name, cycle, cover_enqueue, cover_correct_blocks,
                 cover_be_mispredict + cover_be_flush + cover_ifu_redirect, cover_packets, errors);
    end
  endtask

  // Wait for a measurement window; returns its figures
  task automatic wait_measured(int unsigned limit, output int unsigned blocks, output longint unsigned cycles);
    int unsigned waited;
    waited = 0;
    while (!measure_done) begin
      run_cycles(1);
      if (++waited > limit) begin
        fail($sformatf("measurement did not finish within %0d cycles (iteration %0d of %0d)", limit,
                       measure_iteration, measure_last));
        break;
      end
    end
    blocks = measure_blocks;
    cycles = measure_done ? measure_t1 - measure_t0 + 1 : 1;
  endtask

  function automatic void report_window(string label, int unsigned blocks, longint unsigned cycles,
                                        int unsigned iterations);
    $display("%s: %s: %0d blocks in %0d cycles, %s blocks per cycle, %s lost cycles per iteration", test_name, label,
             blocks, cycles, fixed3(real'(blocks) / real'(cycles)),
             fixed3((real'(cycles) - real'(blocks)) / real'(iterations)));
    $display("%s: %s: in the window %0d s2 overrides, %0d write-buffer stalls, %0d redirects; s1 sources %0d NLP, %0d uBTB, %0d miss",
             test_name, label, events_between(event_override, measure_t0, measure_t1),
             events_between(event_stall, measure_t0, measure_t1), events_between(event_kill, measure_t0, measure_t1),
             measure_sources[S1_NLP], measure_sources[S1_UBTB], measure_sources[S1_MISS]);
  endfunction

  // Probe the FTB: stop the back end, let training drain, then flush to
  // each block and compare its s2 lookup with the packets sent
  task automatic probe_ftb(vaddr_t pcs[$]);
    int unsigned waited;
    int unsigned expected_exact;
    probe_mode = 1'b1;
    enq_ready_percent = 100;
    waited = 0;
    while ((packets.size() > 0 || held) && waited < 2000) begin
      run_cycles(1);
      waited++;
    end
    if (packets.size() > 0 || held) fail("training packets still queued before the probe");

    // Stream through code-free space first, so both write buffers drain
    probe_queue.delete();
    probe_queue.push_back(CODE_BASE + vaddr_t'(32'h4000_0000));
    probe_next = cycle;
    run_cycles(40);

    probe_set.delete();
    expected_exact = 0;
    foreach (pcs[i]) begin
      probe_set[pcs[i]] = 1'b1;
      if (!model.is_relaxed(pcs[i])) expected_exact++;
    end
    cover_probes = 0;
    cover_probe_exact = 0;
    probe_queue = pcs;
    probe_next = cycle;
    waited = 0;
    while (probe_queue.size() > 0 && waited < 20 * pcs.size() + 100) begin
      run_cycles(1);
      waited++;
    end
    run_cycles(12);
    probe_mode = 1'b0;
    $display("%s: probed %0d blocks, %0d exact, %0d that the reference cannot follow exactly", test_name,
             cover_probes, cover_probe_exact, pcs.size() - expected_exact);
    if (cover_probes != pcs.size()) fail($sformatf("%0d probes seen at s2, %0d sent", cover_probes, pcs.size()));
    if (cover_probe_exact != expected_exact)
      fail($sformatf("%0d probes were exact, %0d expected", cover_probe_exact, expected_exact));
  endtask

  function automatic void written_blocks(ref vaddr_t pcs[$]);
    pcs.delete();
    foreach (model.versions[pc]) pcs.push_back(pc);
  endfunction

  // ---------------------------------------------------------------------------
  // Benchmark loop at one placement
  // ---------------------------------------------------------------------------

  task automatic test_benchmark(vaddr_t base, int unsigned spread, string placement);
    int unsigned     blocks;
    longint unsigned cycles;
    real             lost;
    gen_benchmark(base, spread, 16);
    $display("%s: benchmark loop %s, first segment at %h", test_name, placement, prog.entry_pc);
    reset_and_boot();
    measure_arm(prog.entry_pc, 4, 13);
    wait_measured(40000, blocks, cycles);
    report_window(placement, blocks, cycles, 10);
    if (blocks != 2500) fail($sformatf("the window holds %0d blocks, the loop has 2500", blocks));
    if (events_between(event_ready_low, measure_t0, measure_t1) > 0 || enq_ready_low_seen)
      fail("enq_ready was low during the measurement");
    lost = (real'(cycles) - real'(blocks)) / 10.0;
    $display("%s: RESULT %s blocks per cycle %s, lost cycles per iteration %s (budget 27), make test-%s", test_name,
             placement, fixed3(real'(blocks) / real'(cycles)), fixed3(lost), test_name);
    if (lost > 27.0) fail($sformatf("%s lost cycles per iteration, the budget is 27", fixed3(lost)));
  endtask


  // ---------------------------------------------------------------------------
  // Loops taken every cycle
  // ---------------------------------------------------------------------------

  task automatic test_loops();
    int unsigned     blocks;
    longint unsigned cycles;
    string           names[3];
    names = '{"one-block bne loop", "three-block bne loop", "loop with a not-taken branch before the taken one"};
    gen_loops(400);
    reset_and_boot();
    foreach (loop_heads[k]) begin
      measure_arm(loop_heads[k], 50, 350);
      wait_measured(20000, blocks, cycles);
      report_window(names[k], blocks, cycles, 301);
      if (cycles != blocks) fail($sformatf("%s lost %0d cycles in 301 iterations", names[k], cycles - blocks));
      if (events_between(event_override, measure_t0, measure_t1) != 0) fail($sformatf("%s overrode at s2", names[k]));
    end
    require("block served by the NLP", cover_nlp_hit, 600);
  endtask

  // ---------------------------------------------------------------------------
  // Jal targets across an 8 KiB and an 8 MiB boundary
  // ---------------------------------------------------------------------------

  task automatic test_nlp_region();
    int unsigned     blocks;
    longint unsigned cycles;
    vaddr_t          boundaries[3];
    int unsigned     lsbs[3];
    string           names[3];
    int unsigned     crossings[4];
    vaddr_t          target;
    boundaries = '{CODE_BASE + vaddr_t'(20'h0_4000), CODE_BASE + vaddr_t'(24'h80_0000),
                   CODE_BASE + vaddr_t'(24'h80_0000)};
    lsbs = '{13, 23, 23};
    names = '{"8 KiB crossing", "8 MiB crossing", "far jumps across 8 MiB"};
    foreach (boundaries[b]) begin
      if (b < 2) gen_region_crossing(boundaries[b]);
      else gen_far_region_crossing(boundaries[b]);

      // Check that the cycle enters both the next and the previous region
      crossings = '{0, 0, 0, 0};
      foreach (region_blocks[k]) begin
        target = region_blocks[(k+1)%region_blocks.size()];
        crossings[region_of(region_blocks[k], target, lsbs[b])]++;
      end
      if (crossings[1] == 0 || crossings[2] == 0 || crossings[3] != 0)
        fail($sformatf("testbench: the %s cycle misses the next or the previous region", names[b]));

      reset_and_boot();
      measure_arm(region_blocks[0], 30, 130);
      wait_measured(20000, blocks, cycles);
      report_window(names[b], blocks, cycles, 101);
      if (cycles != blocks) fail($sformatf("the %s loop lost %0d cycles", names[b], cycles - blocks));
      if (measure_sources[S1_NLP] != blocks)
        fail($sformatf("%s: %0d of %0d blocks came from the NLP", names[b], measure_sources[S1_NLP], blocks));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Taken blocks that alias in the NLP go to the uBTB
  // ---------------------------------------------------------------------------

  task automatic test_ubtb_alias();
    int unsigned     blocks;
    longint unsigned cycles;
    gen_nlp_alias(CODE_BASE + vaddr_t'(20'h8_0000), 2);
    reset_and_boot();
    measure_arm(alias_blocks[0], 30, 130);
    wait_measured(20000, blocks, cycles);
    report_window("two aliases", blocks, cycles, 101);
    if (cycles != blocks) fail($sformatf("two NLP aliases lost %0d cycles", cycles - blocks));
    if (measure_sources[S1_UBTB] < 101) fail($sformatf("only %0d blocks came from the uBTB", measure_sources[S1_UBTB]));

    gen_nlp_alias(CODE_BASE + vaddr_t'(20'h8_0000), 4);
    reset_and_boot();
    measure_arm(alias_blocks[0], 30, 130);
    wait_measured(20000, blocks, cycles);
    report_window("four aliases", blocks, cycles, 101);
    if (measure_sources[S1_UBTB] < 202) fail($sformatf("only %0d blocks came from the uBTB", measure_sources[S1_UBTB]));
    require("uBTB fill", model.ubtb_maybe_fills, 2);
  endtask

  // ---------------------------------------------------------------------------
  // Blocks whose target lies more than one 8 MiB region away stay out of the
  // uBTB, with the NLP on and off
  // ---------------------------------------------------------------------------

  function automatic int unsigned ubtb_holding(vaddr_t pc);
    int unsigned found;
    found = 0;
    for (int unsigned way = 0; way < UBTB_ENTRIES; way++) begin
      if (dut.u_core.u_ubtb.valid_q[way] === 1'b1 && dut.u_core.u_ubtb.tag_q[way] == hash_ubtb_tag(pc)) found++;
    end
    return found;
  endfunction

  task automatic test_ubtb_far();
    vaddr_t      blocks[3];
    vaddr_t      targets[$];
    int unsigned trained;
    blocks = '{CODE_BASE + vaddr_t'(20'h1_0000), CODE_BASE + vaddr_t'(28'h200_0040),
               CODE_BASE + vaddr_t'(20'h4_0080)};
    new_program();

    // A far jalr out, a far jalr back, and a near jal that closes the cycle
    prog.fill_ops(blocks[0], 28);
    targets = '{blocks[1]};
    prog.add_jalr(blocks[0] + vaddr_t'(28), targets, 1'b0, 1'b0);
    prog.fill_ops(blocks[1], 28);
    targets = '{blocks[2]};
    prog.add_jalr(blocks[1] + vaddr_t'(28), targets, 1'b0, 1'b0);
    block_with_jal(blocks[2], blocks[0]);
    prog.entry_pc = blocks[0];
    if (region_of(blocks[0], blocks[1], 23) != 2'd3 || region_of(blocks[1], blocks[2], 23) != 2'd3)
      fail("testbench: the jalr targets are not far");

    for (int unsigned round = 0; round < 2; round++) begin
      cfg.nlp = round == 0;
      reset_and_boot();
      trained = 0;
      for (int unsigned step = 0; step < 60; step++) begin
        run_cycles(100);
        for (int unsigned b = 0; b < 2; b++) begin
          if (ubtb_holding(blocks[b]) != 0)
            fail($sformatf("NLP %s: the uBTB holds the far block at %h", cfg.nlp ? "on" : "off", blocks[b]));
        end
      end
      trained = model.far_fills_refused;
      require($sformatf("far block refused by the uBTB with the NLP %s", cfg.nlp ? "on" : "off"), trained, 50);
      model.far_fills_refused = 0;
    end
    cfg.nlp = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // s2 override cost, with the s1 tables off and then on
  // ---------------------------------------------------------------------------

  task automatic test_override();
    int unsigned     blocks;
    longint unsigned cycles;
    int unsigned     overrides;
    gen_jal_cycle(CODE_BASE + vaddr_t'(20'h2_0000), 6);
    cfg.nlp = 1'b0;
    cfg.ubtb = 1'b0;
    reset_and_boot();
    measure_arm(prog.entry_pc, 20, 70);
    wait_measured(20000, blocks, cycles);
    report_window("NLP and uBTB off", blocks, cycles, 51);
    overrides = events_between(event_override, measure_t0, measure_t1 + 1);
    if (overrides != blocks) fail($sformatf("%0d overrides for %0d taken blocks", overrides, blocks));
    if (cycles != 2 * blocks - 1)
      fail($sformatf("%0d cycles for %0d blocks, each override should cost one cycle", cycles, blocks));

    cfg.nlp = 1'b1;
    cfg.ubtb = 1'b1;
    measure_arm(prog.entry_pc, 10, 60);
    wait_measured(20000, blocks, cycles);
    report_window("NLP and uBTB on", blocks, cycles, 51);
    if (cycles != blocks) fail($sformatf("%0d cycles for %0d blocks with the NLP on", cycles, blocks));
  endtask

  // ---------------------------------------------------------------------------
  // Mispredict at the oldest entry of a full FTQ of two-branch blocks
  // ---------------------------------------------------------------------------

  task automatic full_restore_round(bit use_ifu, int unsigned round);
    int unsigned waited;
    int unsigned full_before;
    full_before = cover_full_redirect;
    if (use_ifu) begin
      ifu_hold_pc = chain_blocks[0];
      ifu_hold_armed = 1'b1;
    end else begin
      be_hold_pc = chain_blocks[0];
      be_hold_armed = 1'b1;
    end

    // Fill the queue behind the held block
    waited = 0;
    while (!(live.size() >= FTQ_DEPTH - 1 && live[0].pred.start_pc == chain_blocks[0]) && waited < 4000) begin
      run_cycles(1);
      waited++;
    end
    if (waited >= 4000) begin
      fail($sformatf("queue did not fill behind block %h (%0d live)", chain_blocks[0], live.size()));
      ifu_hold_armed = 1'b0;
      be_hold_armed = 1'b0;
      return;
    end

    // Make the oldest block go elsewhere: a flipped branch for the back
    // end, or a new jal that the check stage finds. The code is left
    // changed, so each check-stage round puts its jal at an earlier parcel.
    if (use_ifu) prog.add_jal(chain_blocks[0] + vaddr_t'(4 - 4 * round), chain_blocks[3]);
    else prog.patterns[chain_flip].flip = 1'b1;
    full_redirect_watch = 1'b1;
    ifu_hold_armed = 1'b0;
    be_hold_armed = 1'b0;
    run_cycles(200);
    full_redirect_watch = 1'b0;
    if (cover_full_redirect == full_before)
      fail($sformatf("no redirect at the oldest entry of a full queue with %0d history bits behind it",
                     FULL_RESTORE_BITS));
    else $display("%s: the redirect above came from the %s", test_name, use_ifu ? "check stage" : "back end");
    run_cycles(600);
  endtask

  task automatic test_full_restore();
    gen_two_branch_chain(CODE_BASE + vaddr_t'(20'h3_0000), 90);
    reset_and_boot();
    progress(15000);
    full_restore_round(1'b0, 0);
    full_restore_round(1'b0, 1);
    full_restore_round(1'b1, 0);
    full_restore_round(1'b1, 1);
    require("redirect at the oldest entry of a full queue", cover_full_redirect, 4);
  endtask

  // ---------------------------------------------------------------------------
  // Write-buffer pressure: a burst of FTB writes while the BPU reads a bank
  // ---------------------------------------------------------------------------

  task automatic test_wbuf(bit one_bank);
    int unsigned waited;
    vaddr_t      pcs[$];
    int unsigned stalls_before;
    int unsigned low_before;
    gen_wbuf(one_bank, 60, 60);
    ifu_latency = 3;
    ifu_jitter = 0;
    be_latency = 2;
    be_jitter = 0;
    commit_latency = 1;
    commit_jitter = 0;
    reset_and_boot();
    for (int round = 0; round < 3; round++) begin
      stalls_before = cover_stall;
      low_before = cover_ready_low;

      // Hold commits from the first new block until the queue is full
      waited = 0;
      while (arch.pc != wbuf_blocks[0] && waited < 20000) begin
        run_cycles(1);
        waited++;
      end
      commit_hold = 1'b1;
      waited = 0;
      while (live.size() < FTQ_DEPTH - 2 && waited < 2000) begin
        run_cycles(1);
        waited++;
      end
      commit_hold = 1'b0;
      run_cycles(400);
      $display("%s: round %0d: %0d write-buffer stalls, %0d cycles of update.ready low", test_name, round,
               cover_stall - stalls_before, cover_ready_low - low_before);

      // New blocks for the next round
      if (round < 2) begin
        foreach (wbuf_blocks[k]) wbuf_blocks[k] = wbuf_blocks[k] + vaddr_t'(20'h1_0000);
        foreach (wbuf_blocks[k])
          block_with_jal(wbuf_blocks[k], k + 1 < wbuf_blocks.size() ? wbuf_blocks[k+1] : wbuf_hot);
        prog.add_jal(wbuf_exit + vaddr_t'(28), wbuf_blocks[0]);
      end
    end
    require("write-buffer stall", cover_stall, 6);
    require("update.ready low", cover_ready_low, 6);
    require("stall with bank 0 full", cover_bank_full[0], 3);
    if (!one_bank) require("stall with bank 1 full", cover_bank_full[1], 3);
    written_blocks(pcs);
    probe_ftb(pcs);
  endtask

  // ---------------------------------------------------------------------------
  // Blocks in flight more than once, all copies missing in the FTB
  // ---------------------------------------------------------------------------

  vaddr_t      repeat_pc;
  bit          repeat_watch = 1'b0;
  int unsigned repeat_misses;
  int unsigned repeat_drops;
  int unsigned repeat_way_writes[4];

  // Count packets of the block that missed, the FTB ways its writes take,
  // and the fills of any block that the FTB dropped
  always @(posedge clk) begin
    if (repeat_watch && rst_n) begin
      if (dut.u_core.ftb_train_push && !dut.u_ftb.train_write_valid) repeat_drops++;
      if (update.valid && update.ready && update.start_pc == repeat_pc && !update.old_hit && update.ftb_write)
        repeat_misses++;
      if (dut.u_ftb.train_write_valid && dut.u_core.train_req.start_pc == repeat_pc && dut.u_core.train_req.entry.valid)
        repeat_way_writes[dut.u_ftb.train_target_way]++;
    end
  end

  // A ring of jal blocks, 64 bytes apart; one block jumps to itself
  task automatic test_repeat_miss(int unsigned blocks);
    int unsigned waited;
    int unsigned ways;
    vaddr_t      pcs[$];
    repeat_pc = CODE_BASE + vaddr_t'(20'h5_0000);
    new_program();
    for (int unsigned k = 0; k < blocks; k++)
      block_with_jal(repeat_pc + vaddr_t'(64 * k), repeat_pc + vaddr_t'(64 * ((k + 1) % blocks)));
    prog.entry_pc = repeat_pc;
    repeat_misses = 0;
    repeat_drops = 0;
    foreach (repeat_way_writes[way]) repeat_way_writes[way] = 0;

    // Hold commits from boot, so every copy of the loop block is predicted
    // before the first one trains
    commit_hold = 1'b1;
    reset_and_boot();
    repeat_watch = 1'b1;
    waited = 0;
    while (live.size() < FTQ_DEPTH - 2 && waited < 4000) begin
      run_cycles(1);
      waited++;
    end
    $display("%s: %0d blocks in flight with commits held, from a ring of %0d", test_name, live.size(), blocks);
    if (live.size() < FTQ_DEPTH - 2) fail("the queue did not fill with copies of the loop block");

    // Let them all commit
    commit_hold = 1'b0;
    run_cycles(800);
    repeat_watch = 1'b0;
    ways = 0;
    foreach (repeat_way_writes[way]) begin
      if (repeat_way_writes[way] > 0) ways++;
      $display("%s: FTB way %0d took %0d writes of the block", test_name, way, repeat_way_writes[way]);
    end
    require("packet of a copy that missed in the FTB", repeat_misses, 2);
    if (blocks > FTB_RECENT) require("fill dropped after more writes than the FTB records", repeat_drops, 1);
    else if (repeat_drops != 0) fail($sformatf("%0d fills dropped with at most %0d writes between copies", repeat_drops, blocks));
    if (ways != 1) fail($sformatf("the block at %h was written to %0d ways of its set", repeat_pc, ways));
    written_blocks(pcs);
    probe_ftb(pcs);
  endtask

  // ---------------------------------------------------------------------------
  // Local history hold with CTRL.LOCAL set and clear
  // ---------------------------------------------------------------------------

  // Fill the queue with one loop block while commits are held; return the
  // most blocks in flight and the cycles that s1 waited with no kill,
  // override, full write buffer or full return stack to explain it
  task automatic fill_with_commits_held(output int unsigned most, output int unsigned held);
    int unsigned waited;
    most = 0;
    held = 0;
    commit_hold = 1'b1;
    for (waited = 0; waited < 1500 && live.size() < FTQ_DEPTH - 2; waited++) begin
      run_cycles(1);
      if (live.size() > most) most = live.size();
      if (dut.u_core.s1_valid_q && !ftq.enq_valid && !ftq.kill && !dut.u_core.s2_override &&
          !dut.u_core.s3_override && dut.u_core.ftb_wbuf_full == '0 && !dut.u_core.ras_full)
        held++;
    end
    commit_hold = 1'b0;
    run_cycles(1000);
  endtask

  task automatic test_local_off();
    int unsigned most[2];
    int unsigned held[2];
    gen_loops(1000000);
    reset_and_boot();

    // Let the loop branch take a local entry, then fill with it set and clear
    progress(3000);
    for (int unsigned round = 0; round < 2; round++) begin
      cfg.local_hist = round == 0;
      fill_with_commits_held(most[round], held[round]);
      $display("%s: CTRL.LOCAL %0d: at most %0d blocks in flight, s1 held for %0d cycles",
               test_name, cfg.local_hist, most[round], held[round]);
    end

    if (held[0] == 0 || most[0] >= FTQ_DEPTH - 2)
      fail("with CTRL.LOCAL set, the local history did not hold s1 before the queue filled");
    if (held[1] != 0) fail($sformatf("with CTRL.LOCAL clear, s1 waited %0d cycles for the local history", held[1]));
    if (most[1] < FTQ_DEPTH - 2)
      fail($sformatf("with CTRL.LOCAL clear, the queue held at most %0d blocks", most[1]));
    cfg.local_hist = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic, with restarts of every kind
  // ---------------------------------------------------------------------------

  task automatic random_knobs();
    enq_ready_percent = rng.chance(50) ? 100 : rng.range(60, 95);
    ifu_latency = rng.range(3, 7);
    ifu_jitter = rng.range(0, 4);
    be_latency = rng.range(2, 6);
    be_jitter = rng.range(0, 10);
    commit_latency = rng.range(1, 3);
    commit_jitter = rng.range(0, 4);
    flush_permille = rng.range(0, 6);
    cfg_toggle_permille = rng.chance(50) ? 0 : 2;
    $display("%s: knobs: enq_ready %0d%%, check %0d+%0d, execute %0d+%0d, commit %0d+%0d, flush %0d per mille, cfg changes %0d per mille",
             test_name, enq_ready_percent, ifu_latency, ifu_jitter, be_latency, be_jitter, commit_latency,
             commit_jitter, flush_permille, cfg_toggle_permille);
  endtask

  task automatic test_random(int unsigned cycles, bit probe);
    vaddr_t pcs[$];
    gen_random(rng.range(8, 20), rng.chance(60));
    random_knobs();
    reset_and_boot();
    for (int unsigned done = 0; done < cycles; done += 5000) begin
      // One stretch in four with commits held back, so the queue fills
      commit_hold = (done / 5000) % 4 == 3;

      // Take a detour at the next op the back end executes
      detour_armed = 1'b1;
      progress(done + 5000 > cycles ? cycles - done : 5000);
    end
    commit_hold = 1'b0;

    // Finish the last detour
    for (int unsigned waited = 0; detour_armed && waited < 20; waited++) run_cycles(100);
    if (detour_armed) fail("the last detour was not taken within 2,000 cycles");
    progress(2000);
    require("detour", detours, 2);
    require("back-end mispredict in a detour block", cover_detour_mispredict, (DETOUR_BRANCHES - 1) * detours);
    require("IFU redirect in a detour block", cover_detour_redirect, (DETOUR_JUMPS - 1) * detours);
    cfg.nlp = 1'b1;
    cfg.ubtb = 1'b1;
    require("back-end mispredict", cover_be_mispredict, 10);
    require("IFU redirect", cover_ifu_redirect, 10);
    require("enqueue checked against the reference history", cover_snapshots, 1000);
    if (probe) begin
      written_blocks(pcs);
      probe_ftb(pcs);
    end
  endtask

  // TAGE-SC on, with its enables changed at random: every s3 result follows
  // from the FTB entry, and every s3 override restarts with the history of
  // the s3 block
  task automatic test_tage_on();
    cfg.tage = 1'b1;
    cfg.sc = 1'b1;
    tage_toggle_permille = 2;
    test_random(40000, 1'b0);
    tage_toggle_permille = 0;
    cfg.tage = 1'b0;
    cfg.sc = 1'b0;
    require("s3 override", cover_s3_override, 100);
  endtask

  // Resets in mid-traffic with TAGE-SC on, so its walk, control state and
  // first lookups and packets after each reset run under the checks above
  task automatic test_tage_reset();
    cfg.tage = 1'b1;
    cfg.sc = 1'b1;
    test_reset(1'b1);
    cfg.tage = 1'b0;
    cfg.sc = 1'b0;
  endtask

  task automatic test_history();
    gen_random(24, 1'b1, 20);
    enq_ready_percent = 90;
    flush_permille = 8;
    reset_and_boot();

    // Three flushes past a not-taken slot in every 5,000 cycles
    for (int unsigned done = 0; done < 60000; done += 5000) begin
      slot_flushes_armed += 3;
      progress(5000);
    end
    require("back-end mispredict", cover_be_mispredict, 200);
    require("back-end flush", cover_be_flush, 20);
    require("IFU redirect", cover_ifu_redirect, 20);
    require("back-to-back redirects", cover_back_to_back, 1);
    require("restart rebuilding a not-taken slot", cover_restore_zeros, 20);
    require("restart with a taken branch", cover_restore_taken, 20);
    require("restart with a not-taken branch", cover_restore_not_taken, 20);
    require("block that skips a spilled parcel", cover_skip, 5);
    require("block waiting for enq_ready", cover_wait, 100);
  endtask

  // ---------------------------------------------------------------------------
  // Reset in mid-traffic, and accesses in the first cycle after it
  // ---------------------------------------------------------------------------

  function automatic packet_t stray_packet(vaddr_t pc);
    head_t head;
    head = '0;
    head.pred = sequential_pred(pc);
    for (int p = 0; p < 16; p += 2) head.pd.op_start[p] = 1'b1;
    head.pd.cfi_kind[14] = CFI_JAL;
    head.pd.jal_valid = 1'b1;
    head.pd.jal_offset = 4'd14;
    head.pd.jal_target = pc + vaddr_t'(64);
    head.pred.taken = 1'b1;
    head.pred.taken_offset = 4'd14;
    head.pred.next_pc = pc + vaddr_t'(64);
    head.resolved = 1'b1;
    head.resolved_taken = 1'b1;
    head.resolved_offset = 4'd14;
    head.resolved_target = pc + vaddr_t'(64);
    head.mispredict[14] = 1'b1;
    return build_packet(head);
  endfunction

  // With keep_packet, a packet on the update port stays offered in the
  // first reset cycle, where it must not be taken
  task automatic test_reset(bit keep_packet);
    vaddr_t stray[$];
    vaddr_t pcs[$];
    gen_random(10, 1'b1);
    random_knobs();
    cfg_toggle_permille = 0;
    reset_keeps_packet = keep_packet;
    reset_and_boot();
    for (int round = 0; round < 6; round++) begin
      int unsigned length;
      bit late_start;
      progress(rng.range(1500, 4000));
      length = rng.range(1, 6);
      late_start = round % 3 == 2;
      $display("%s: reset %0d for %0d cycles at cycle %0d, %0d live, %0d packets queued", test_name, round, length,
               cycle, live.size(), packets.size());

      // Reset in mid-traffic, with a packet offered when asked to; boot_pc
      // changes once reset has ended
      for (int waited = 0; keep_packet && update.valid !== 1'b1 && waited < 2000; waited++) run_cycles(1);
      rst_n = 1'b0;
      boot_pc = prog.entry_pc;
      run_cycles(length);
      rst_n = 1'b1;
      boot_pc = prog.entry_pc + vaddr_t'(20'h5_5540);
      stray.push_back(CODE_BASE + vaddr_t'(24'h80_0000) + vaddr_t'(64 * round));
      packets.push_back(stray_packet(stray[$]));
      packet_at.push_back(cycle);
      cover_first_cycle_update++;
      if (!late_start) begin
        start = 1'b1;
        cover_first_cycle_start++;
        run_cycles(1);
        start = 1'b0;
        run_cycles(300);
        if (booted) $display("%s: boot %0d cycles after reset, init_done after %0d", test_name,
                             boot_cycle - reset_release, init_latency);
      end else begin
        run_cycles(300);
        start = 1'b1;
        run_cycles(1);
        start = 1'b0;
      end
      wait_for_boot();
    end
    progress(4000);
    require("update offered in the first cycle after reset", cover_first_cycle_update, 6);
    require("start in the first cycle after reset", cover_first_cycle_start, 3);
    if (keep_packet) require("packet offered in the first reset cycle", cover_reset_offer, 6);
    written_blocks(pcs);
    probe_ftb(pcs);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    read_run_args("bpu_random");
    rng = new(seed, RNG_OFFSET);
    model = new();
    prog = new();
    arch = new(seed + 1);
    errors = 0;
    cycle = 0;
    next_id = 0;
    in_reset = 1'b0;
    // The reference predicts with the bimodal base, so TAGE and SC stay off
    cfg = '1;
    cfg.tage = 1'b0;
    cfg.sc = 1'b0;
    // Turn off the return stack and ITTAGE targets, which the reference here
    // does not model. Their own testbench and the top-level tests check them.
    cfg.ras = 1'b0;
    cfg.ittage = 1'b0;
    start = 1'b0;
    rst_n = 1'b0;
    boot_pc = CODE_BASE;
    ftq.enq_ready = 1'b0;
    ftq.enq_ptr = '0;
    ftq.kill = 1'b0;
    ftq.restart = '0;
    update.valid = 1'b0;
    drive_packet('0);
    update.valid = 1'b0;
    harness_reset();
    checks_reset();
    $display("%s: seed %0d", test_name, seed);
    running = 1'b1;
    case (test_name)
      "bpu_bench_aligned":   test_benchmark(CODE_BASE, 0, "contiguous, 8 KiB aligned");
      "bpu_bench_cross":     test_benchmark(CODE_BASE + vaddr_t'(16'h1000), 0, "contiguous, across an 8 KiB boundary");
      "bpu_bench_offset":    test_benchmark(CODE_BASE + vaddr_t'(20'h3_a7e0), 0, "contiguous, across a 16 KiB boundary");
      "bpu_bench_scatter64k": test_benchmark(CODE_BASE, 32'h1_0000, "scattered over 64 KiB");
      "bpu_bench_scatter1m": test_benchmark(CODE_BASE, 32'h10_0000, "scattered over 1 MiB");
      "bpu_bench_pairs512k": test_benchmark(CODE_BASE, SPREAD_PAIRS, "two pieces 512 KiB apart");
      "bpu_loop":            test_loops();
      "bpu_nlp_region":      test_nlp_region();
      "bpu_ubtb_alias":      test_ubtb_alias();
      "bpu_ubtb_far":        test_ubtb_far();
      "bpu_override":        test_override();
      "bpu_history":         test_history();
      "bpu_full_restore":    test_full_restore();
      "bpu_wbuf_one_bank":   test_wbuf(1'b1);
      "bpu_wbuf_both_banks": test_wbuf(1'b0);
      "bpu_reset":           test_reset(1'b0);
      "bpu_reset_transfer":  test_reset(1'b1);
      "bpu_ftb_repeat_miss": test_repeat_miss(1);
      "bpu_ftb_repeat_miss_far": test_repeat_miss(40);
      "bpu_local_off":       test_local_off();
      "bpu_random":          test_random(40000, 1'b1);
      "bpu_tage_on":         test_tage_on();
      "bpu_tage_reset":      test_tage_reset();
      "bpu_random_init":     test_random(8000, 1'b1);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display("%s: %0d blocks enqueued, %0d snapshots compared, %0d s2 and %0d s3 overrides, %0d stalls, %0d local history stalls, %0d packets (%0d FTB writes), %0d uBTB and %0d NLP predictions",
             test_name, cover_enqueue, cover_snapshots, cover_s2_override, cover_s3_override, cover_stall, cover_local_stall,
             cover_packets, cover_ftb_writes, cover_ubtb_hit, cover_nlp_hit);
    report_verdict();
    $finish;
  end

  `include "lvf_tb_watchdog.svh"
