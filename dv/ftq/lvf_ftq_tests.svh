// FTQ tests

  task automatic run_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  function automatic void show_state();
    int index;
    index = model.slot(model.commit_ptr);
    $display("state: commit %s wb %s ifu %s pf %s bpu %s early %b, %0d fetches, %0d ops", ptr_text(model.commit_ptr),
             ptr_text(model.wb_ptr), ptr_text(model.ifu_ptr), ptr_text(model.pf_ptr), ptr_text(model.bpu_ptr),
             model.early_sent, fetches.size(), ops.size());
    if (fetches.size() > 0)
      $display("state: first fetch %s written %b final %b", ptr_text(fetches[0].ptr), model.chk_written(fetches[0].ptr),
               model.final_flag[model.slot(fetches[0].ptr)]);
    if (ops.size() > 0) $display("state: first op %s offset %0d", ptr_text(ops[0].ptr), ops[0].offset);
    for (int offset = 0; offset < BLOCK_PARCELS; offset++) $write("%0d", model.cstate[index][offset]);
    $display(" commit state of the head, head_valid %b", commit.head_valid);
  endfunction

  // Stop predicting, commit everything and check that every allocation was handed over once
  task automatic drain();
    int unsigned waited;
    bpu_stop            = 1'b1;
    be_redirect_percent = 0;
    force_be_youngest   = 1'b0;
    force_ifu_redirect  = 1'b0;
    commit_percent      = 100;
    consume_percent     = 100;
    wb_percent          = 100;
    req_ready_percent   = 100;
    waited = 0;
    while (model.live_count() > 0 || ops.size() > 0) begin
      run_cycles(1);
      waited++;
      if (waited > 20000) begin
        fail($sformatf("drain: %0d entries still live after %0d cycles", model.live_count(), waited));
        show_state();
        break;
      end
    end
    foreach (model.alloc_state[id]) begin
      if (model.alloc_state[id] == 0) fail($sformatf("allocation %0d never handed to the commit unit", id));
    end
    $display("%s: %0d entries committed (%0d without ops), %0d overrides, %0d IFU redirects, %0d back-end redirects",
             test_name, model.consumed_total, model.consumed_empty, cover_override, cover_ifu_redirect,
             cover_be_redirect);
  endtask

  task automatic progress(int unsigned cycles);
    for (int chunk = 0; chunk < cycles; chunk += 5000) begin
      run_cycles((cycles - chunk) > 5000 ? 5000 : (cycles - chunk));
      $display("%s: cycle %0d, %0d live, %0d committed, %0d errors", test_name, cycle, model.live_count(),
               model.consumed_total, errors);
    end
  endtask

  // Wait for a condition on the model, failing after a bound
  task automatic wait_full(int unsigned target_live, string what);
    int unsigned waited;
    waited = 0;
    while (!(model.live_count() >= target_live && model.wb_ptr == model.bpu_ptr && ops.size() > 0)) begin
      run_cycles(1);
      waited++;
      if (waited > 5000) begin
        fail($sformatf("%s: queue did not fill (%0d live, written back up to %s, bpu_ptr %s)", what,
                       model.live_count(), ptr_text(model.wb_ptr), ptr_text(model.bpu_ptr)));
        break;
      end
    end
  endtask

  // Mixed traffic, with the back end stalled in one stretch out of four so that the queue fills
  task automatic test_random(int unsigned cycles);
    for (int chunk = 0; chunk < cycles / 1000; chunk++) begin
      commit_percent = (chunk % 4 == 3) ? 2 : 70;
      run_cycles(1000);
      if (chunk % 5 == 4)
        $display("%s: cycle %0d, %0d live, %0d committed, %0d errors", test_name, cycle, model.live_count(),
                 model.consumed_total, errors);
    end
    drain();
    require("override", cover_override, 1);
    require("IFU redirect", cover_ifu_redirect, 1);
    require("back-end redirect", cover_be_redirect, 1);
    if (cycles >= 30000) require("redirect with all but one entry live", cover_redirect_full63, 1);
  endtask

  task automatic test_overrides();
    s2_override_percent = 30;
    s3_override_percent = 25;
    progress(15000);
    drain();
    require("s3 override with an s2 result", cover_s3_over_s2, 5);
  endtask

  // Overrides of older blocks while the IFU and prefetch pointers hold
  task automatic test_older_override();
    older_override_percent = 10;
    req_ready_percent      = 60;
    wb_percent             = 40;
    progress(10000);
    drain();
    require("s2 override of a passed block while the pointers hold", cover_older_s2_override, 50);
    require("s3 override of a passed block while the pointers hold", cover_older_s3_override, 50);
    require("override of a written-back block while ifu_wb_ptr holds", cover_older_written_override, 20);
  endtask

  // A full queue with a stalled back end when a redirect arrives, then a second one with 64 live
  task automatic full_queue_round(bit use_ifu);
    int unsigned waited;
    int unsigned full_before;
    commit_percent       = 0;
    be_redirect_percent  = 0;
    ifu_redirect_percent = 0;
    s2_override_percent  = 0;
    s3_override_percent  = 0;
    wb_percent           = 100;
    enq_percent          = 100;

    // Fill to 63 live and redirect at the youngest block
    full_before = cover_redirect_full63;
    if (use_ifu) begin
      wb_percent = 0;
      waited = 0;
      while (!(model.live_count() >= ENTRIES - 1 && fetches.size() > 0 && model.chk_written(fetches[0].ptr)
               && model.distance(model.bpu_ptr, fetches[0].ptr) == 1 && model.distance(model.wb_ptr, fetches[0].ptr) == 0)) begin
        wb_percent = (fetches.size() > 0 && model.distance(model.bpu_ptr, fetches[0].ptr) > 1) ? 100 : 0;
        run_cycles(1);
        if (++waited > 5000) break;
      end
      force_ifu_redirect = 1'b1;
      wb_percent = 100;
      while (cover_redirect_full63 == full_before && waited++ < 6000) run_cycles(1);
      force_ifu_redirect = 1'b0;
    end else begin
      wait_full(ENTRIES - 1, "back-end redirect at 63 live");
      run_cycles(20);
      force_be_youngest = 1'b1;
      run_cycles(1);
      force_be_youngest = 1'b0;
    end
    run_cycles(2);

    // The first block after the redirect takes the reserve and is written back
    waited = 0;
    full_before = cover_redirect_full64;
    wb_percent = 100;
    while (waited < 400) begin
      if (use_ifu) begin
        if (cover_redirect_full64 != full_before) break;
        force_ifu_redirect = model.live_count() == ENTRIES && fetches.size() > 0
                             && model.distance(model.bpu_ptr, fetches[0].ptr) == 1;
      end else if (model.live_count() == ENTRIES && model.wb_ptr == model.bpu_ptr) begin
        break;
      end
      run_cycles(1);
      waited++;
    end
    if (!use_ifu && model.live_count() == ENTRIES) begin
      force_be_youngest = 1'b1;
      run_cycles(1);
      force_be_youngest = 1'b0;
    end
    force_ifu_redirect = 1'b0;

    // Hold the back end, then let commits free the slot
    run_cycles(40);
    commit_percent = 70;
    run_cycles(400);
  endtask

  task automatic test_full_queue();
    // Alternate back-end and IFU rounds until both kinds have hit a full queue, at most 12 rounds
    for (int round = 0; round < 12; round++) begin
      if (round >= 4 && cover_redirect_full64 >= 4 && cover_ifu_redirect_full64 >= 2
          && cover_ifu_redirect_full63 >= 2)
        break;
      full_queue_round(round[0]);
      $display("%s: round %0d done at cycle %0d", test_name, round, cycle);
    end
    drain();
    require("redirect with all but one entry live", cover_redirect_full63, 4);
    require("IFU redirect with all but one entry live", cover_ifu_redirect_full63, 2);
    require("first block after a redirect takes the reserve", cover_reserve_taken, 4);
    require("redirect with every entry live", cover_redirect_full64, 4);
    require("IFU redirect with every entry live", cover_ifu_redirect_full64, 2);
    require("enqueue held with every entry live after a redirect", cover_enq_blocked_full64, 40);
  endtask

  task automatic test_priority();
    s2_override_percent  = 40;
    s3_override_percent  = 20;
    ifu_redirect_percent = 50;
    be_redirect_percent  = 30;
    fast_wb_percent      = 60;
    wb_percent           = 100;
    req_ready_percent    = 100;
    for (int chunk = 0; chunk < 12 && cover_be_ifu_override < 5; chunk++) progress(5000);
    drain();
    require("back-end redirect, IFU redirect and override in one cycle", cover_be_ifu_override, 5);
    require("back-end redirect drops a younger writeback", cover_be_drops_wb, 5);
    require("redirects in consecutive cycles", cover_redirect_back_to_back, 5);
  endtask

  task automatic test_early_send();
    be_redirect_percent  = 12;
    ifu_redirect_percent = 20;
    progress(20000);
    drain();
    require("s1 write of an entry sent early", cover_early_write, 100);
    require("redirects in consecutive cycles", cover_redirect_back_to_back, 3);
  endtask

  task automatic test_commit_once();
    commit_percent      = 40;
    consume_percent     = 30;
    be_redirect_percent = 6;
    progress(20000);
    drain();
    require("entry without ops handed over", cover_empty_commit, 1);
  endtask

  task automatic test_fused();
    fused_percent       = 90;
    be_redirect_percent = 12;
    flush_percent       = 10;
    progress(15000);
    drain();
    require("mispredict on a fused jump mapped to the jump", cover_fused_mapped, 20);
  endtask

  task automatic test_pcr();
    pcr_redirect_percent = 100;
    be_redirect_percent  = 12;
    progress(15000);
    drain();
    require("PC read of the redirected entry in the redirect cycle", cover_pcr_redirect_cycle, 100);
  endtask

  task automatic test_flush_empty();
    flush_first_percent = 80;
    flush_percent       = 100;
    be_redirect_percent = 10;
    progress(15000);
    drain();
    require("entry without ops handed over", cover_empty_commit, 20);
  endtask

  task automatic test_noncanonical();
    noncanonical_percent = 50;
    be_redirect_percent  = 10;
    progress(10000);
    drain();
    require("non-canonical redirect target", cover_target_fault, 20);
  endtask

  // Reset alone in mid-traffic, and an enqueue in the first cycle after it
  task automatic test_reset();
    for (int round = 0; round < 8; round++) begin
      run_cycles(rng.range(200, 1500));
      rst_n = 1'b0;
      run_cycles(rng.range(1, 5));
      enq_percent = 100;
      rst_n = 1'b1;
      run_cycles(3);
      enq_percent = 85;
      $display("%s: reset %0d done at cycle %0d", test_name, round, cycle);
    end
    drain();
    require("enqueue in the first cycle after reset", cover_first_cycle_enq, 8);
  endtask

  // Scripted stimulus

  // Step one cycle with the scripted inputs, then clear them
  task automatic script_step();
    run_cycles(1);
    script = in_clear();
  endtask

  // Wait until the scripted inputs of this cycle are applied, so that outputs can be sampled
  task automatic script_settle();
    @(negedge clk);
    #2;
  endtask

  // Reset the queue with scripted inputs after it, and leave the first cycle idle
  task automatic script_reset();
    scripted = 1'b1;
    rst_n    = 1'b0;
    run_cycles(3);
    rst_n  = 1'b1;
    script = in_clear();
    script_step();
  endtask

  function automatic ftq_ptr_t script_enqueue();
    if (!model.enq_ready()) fail($sformatf("script: enqueue at %s with %0d live", ptr_text(model.bpu_ptr),
                                           model.live_count()));
    script.enq_valid    = 1'b1;
    script.enq_pred     = make_pred(random_pc());
    script.enq_snapshot = bpu_snapshot_t'(random_bits());
    return model.bpu_ptr;
  endfunction

  function automatic void script_s2(ftq_ptr_t ptr, bit override_block);
    script.s2_valid     = 1'b1;
    script.s2_ptr       = ptr;
    script.s2_override  = override_block;
    if (override_block) begin
      script.s2_pred = override_pred(model.pred[model.slot(ptr)]);
    end else begin
      script.s2_pred         = model.pred[model.slot(ptr)];
      script.s2_pred.ftb_hit = 1'b1;
    end
    script.s2_ftb_entry = ftb_entry_t'(random_bits());
  endfunction

  function automatic void script_s3(ftq_ptr_t ptr, bit override_block);
    script.s3_valid     = 1'b1;
    script.s3_ptr       = ptr;
    script.s3_override  = override_block;
    if (override_block) begin
      script.s3_pred = override_pred(model.pred[model.slot(ptr)]);
    end else begin
      script.s3_pred         = model.pred[model.slot(ptr)];
      script.s3_pred.ftb_hit = 1'b1;
    end
    script.s3_ftb_entry = ftb_entry_t'(random_bits());
    script.s3_meta      = bpu_meta_t'(random_bits());
  endfunction

  // Write back a block up to its predicted end, with an IFU redirect at one of its ops when asked
  function automatic void script_writeback(ftq_ptr_t ptr, bit redirect);
    block_pred_t pred;
    pd_block_t   pd;
    logic [15:0] op_valid;
    int unsigned last;
    int          choices[$];
    pred = model.pred[model.slot(ptr)];
    last = pred.taken ? pred.taken_offset : ((pred.fall_through > 16 ? 16 : pred.fall_through) - 1);
    if (pred.fall_through == 0 && !pred.taken) last = 0;

    // Draw predecode results until a redirect has an op to name
    for (int attempt = 0; attempt < 100; attempt++) begin
      pd = make_pd();
      choices.delete();
      for (int k = 0; k < BLOCK_PARCELS; k++) begin
        op_valid[k] = pd.op_start[k] && k <= last && !(k >= 2 && pd.fused_jump[k-2]);
        if (op_valid[k] && !pd.fused_jump[k]) choices.push_back(k);
      end
      if (!redirect || choices.size() > 0) break;
    end
    if (redirect && choices.size() == 0) fail($sformatf("script: no op of %s to redirect at", ptr_text(ptr)));

    script.wb_valid     = 1'b1;
    script.wb_ptr       = ptr;
    script.wb_pd        = pd;
    script.wb_op_valid  = op_valid;
    script.wb_false_hit = 1'b0;
    script.wb_target    = random_pc();
    script.wb_taken     = rng.chance(60);
    script.wb_reason    = 3'(rng.below(6));
    if (redirect && choices.size() > 0) begin
      script.wb_redirect = 1'b1;
      script.wb_offset   = offset_t'(choices[rng.below(choices.size())]);
    end
  endfunction

  // Commit the valid ops of the head entry once it is written back
  function automatic void script_commit();
    int index;
    int lane;
    if (!model.younger(model.wb_ptr, model.commit_ptr)) return;
    index = model.slot(model.commit_ptr);
    lane  = 0;
    for (int offset = 0; offset < BLOCK_PARCELS && lane < COMMIT_LANES; offset++) begin
      if (model.cstate[index][offset] == CS_VALID) begin
        script.cm_valid[lane]  = 1'b1;
        script.cm_ptr[lane]    = model.commit_ptr;
        script.cm_offset[lane] = offset_t'(offset);
        lane++;
      end
    end
  endfunction

  // Enqueue blocks on consecutive cycles, each with its s2 result one cycle and
  // its s3 result two cycles later, as the BPU's pipeline gives them
  task automatic script_blocks(int unsigned count);
    ftq_ptr_t ptrs[$];
    for (int step = 0; step < count + 2; step++) begin
      if (step < count) ptrs.push_back(script_enqueue());
      if (step >= 1 && step <= count) script_s2(ptrs[step-1], 1'b0);
      if (step >= 2) script_s3(ptrs[step-2], 1'b0);
      script_step();
    end
  endtask

  // Write back, commit and consume every live entry. When watching, check the
  // head fields of the entry at watch_ptr against an entry no result wrote.
  task automatic script_finish(bit watching, ftq_ptr_t watch_ptr, ftb_entry_t old_entry, output bit watched);
    int unsigned waited;
    watched = 1'b0;
    waited  = 0;
    while (model.live_count() > 0) begin
      if (model.younger(model.ifu_ptr, model.wb_ptr) && model.is_live(model.wb_ptr))
        script_writeback(model.wb_ptr, 1'b0);
      script_commit();
      script_settle();
      if (watching && !watched && commit.head_valid === 1'b1 && commit.head_ptr === watch_ptr) begin
        watched = 1'b1;
        if (commit.head_ftb_entry !== ftb_entry_t'('0) || commit.head_meta !== bpu_meta_t'('0)
            || commit.head_ftb_hit !== 1'b0)
          fail($sformatf("head %s, written by no result: ftb_hit %b, ftb_entry %s, meta %s, expected 0, 0, 0",
                         ptr_text(watch_ptr), commit.head_ftb_hit,
                         commit.head_ftb_entry === old_entry ? "the slot's old contents"
                                                              : (commit.head_ftb_entry === '0 ? "0" : "nonzero"),
                         commit.head_meta === '0 ? "0" : "nonzero"));
      end
      script_step();
      if (++waited > 200) begin
        fail($sformatf("script: %0d entries still live after %0d cycles", model.live_count(), waited));
        show_state();
        break;
      end
    end
  endtask

  // An s2 or s3 override of entry k meets a writeback of k + 1, k or k - 1.
  // Entries b, k = b + 1 and y = b + 2 are enqueued after base entries have
  // passed, so k moves over the slots. k's own results wait for the override.
  task automatic override_writeback_case(int unsigned base, bit use_s3, int wb_step, bit wb_redirect);
    ftq_ptr_t    older;
    ftq_ptr_t    block;
    ftq_ptr_t    younger;
    ftq_ptr_t    wb_ptr;
    ftq_ptr_t    next_ptr;
    logic        redirect;
    logic        kill_seen;
    fetch_flush_t flush_seen;
    string       label;
    bit          watched;
    int unsigned errors_before;

    label = $sformatf("%s override, %s writeback of %s at base %0d", use_s3 ? "s3" : "s2",
                      wb_redirect ? "redirecting" : "plain",
                      wb_step > 0 ? "k + 1" : (wb_step == 0 ? "k" : "k - 1"), base);
    errors_before = errors;
    script_reset();
    if (base > 0) begin
      script_blocks(base);
      script_finish(1'b0, '0, '0, watched);
    end

    // Blocks b, k and y, with k's results held back
    older = script_enqueue();
    script_step();
    block = script_enqueue();
    script_s2(older, 1'b0);
    script_step();
    younger = script_enqueue();
    if (use_s3) script_s2(block, 1'b0);
    script_s3(older, 1'b0);
    script_step();
    script_s2(younger, 1'b0);
    if (wb_step >= 0) script_writeback(older, 1'b0);
    script_step();
    if (wb_step > 0) script_writeback(block, 1'b0);
    script_step();
    wb_ptr = wb_step > 0 ? younger : (wb_step == 0 ? block : older);
    if (model.wb_ptr != wb_ptr || model.ifu_ptr != model.inc(younger))
      fail($sformatf("%s: set-up did not reach the override cycle (ifu_wb_ptr %s, ifu_ptr %s)", label,
                     ptr_text(model.wb_ptr), ptr_text(model.ifu_ptr)));

    // The override and the writeback in one cycle
    if (use_s3) script_s3(block, 1'b1);
    else script_s2(block, 1'b1);
    script_writeback(wb_ptr, wb_redirect);
    redirect = wb_redirect && wb_step <= 0;
    script_settle();
    kill_seen  = bpu.kill;
    flush_seen = ifu.flush;
    script_step();

    // A younger writeback is dropped and the override flushes. An older or
    // equal one is accepted, and its redirect kills instead.
    next_ptr = model.inc(redirect ? wb_ptr : block);
    if (redirect) begin
      if (kill_seen !== 1'b1 || flush_seen.valid !== 1'b0)
        fail($sformatf("%s: kill %b flush %b, expected the IFU redirect of %s: kill 1 and no flush", label,
                       kill_seen, flush_seen.valid, ptr_text(wb_ptr)));
      if (bpu.restart.valid !== 1'b1 || bpu.restart.backend !== 1'b0 || bpu.restart.ptr !== wb_ptr)
        fail($sformatf("%s: restart valid %b backend %b ptr %s, expected 1 0 %s", label, bpu.restart.valid,
                       bpu.restart.backend, ptr_text(bpu.restart.ptr), ptr_text(wb_ptr)));
    end else begin
      if (kill_seen !== 1'b0 || flush_seen.valid !== 1'b1 || flush_seen.backend !== 1'b0
          || flush_seen.refetch !== 1'b0 || flush_seen.ptr !== block)
        fail($sformatf("%s: kill %b, flush valid %b backend %b refetch %b ptr %s, expected 0, 1 0 0 %s", label,
                       kill_seen, flush_seen.valid, flush_seen.backend, flush_seen.refetch,
                       ptr_text(flush_seen.ptr), ptr_text(block)));
      if (bpu.restart.valid !== 1'b0)
        fail($sformatf("%s: restart for %s, expected none", label, ptr_text(bpu.restart.ptr)));
    end
    if (bpu.enq_ptr !== next_ptr)
      fail($sformatf("%s: bpu_ptr %s after the cycle, expected %s", label, ptr_text(bpu.enq_ptr),
                     ptr_text(next_ptr)));

    // After a failure the queue and the model disagree, so start the next case
    if (errors != errors_before) begin
      $display("%s: %s failed, next case", test_name, label);
      return;
    end

    // The BPU goes on from the override, or restarts after the redirect
    if (redirect) script_step();
    else if (!use_s3) script_s3(block, 1'b0);
    script_blocks(1);
    script_finish(1'b0, '0, '0, watched);
    cover_override_writeback++;
    $display("%s: %s passed", test_name, label);
  endtask

  task automatic test_override_writeback();
    for (int base = 0; base < 4; base++) begin
      for (int stage = 0; stage < 2; stage++) begin
        override_writeback_case(base, stage == 0, 1, 1'b1);
        override_writeback_case(base, stage == 0, 1, 1'b0);
        override_writeback_case(base, stage == 0, 0, 1'b1);
        override_writeback_case(base, stage == 0, -1, 1'b1);
      end
    end
    require("override meets a writeback", cover_override_writeback, 32);
  endtask

  // Entry 2 of a fresh queue gets its s2 result in the cycle of entry 1's s3
  // result and no s3 result, so no result writes its predictor entry. A first
  // pass after another reset fills slot 2 so that its RAM holds old contents.
  task automatic test_head_unwritten(int unsigned rounds, int unsigned random_cycles);
    ftq_ptr_t   blocks [3];
    ftb_entry_t old_entry;
    bit         watched;
    for (int round = 0; round < rounds; round++) begin
      script_reset();
      script_blocks(3);
      script_finish(1'b0, '0, '0, watched);
      old_entry = model.ftb_entry[2];
      if ($isunknown(old_entry) || old_entry == '0) fail("slot 2 holds no known nonzero entry before the case");

      // Cycles 2 to 5 after reset
      script_reset();
      blocks[0] = script_enqueue();
      script_step();
      script_s2(blocks[0], 1'b0);
      blocks[1] = script_enqueue();
      script_step();
      script_s2(blocks[1], 1'b0);
      blocks[2] = script_enqueue();
      script_step();
      script_s2(blocks[2], 1'b0);
      script_s3(blocks[1], 1'b0);
      script_step();

      // Write back and commit entries 0 to 2, checking head entry 2
      script_finish(1'b1, blocks[2], old_entry, watched);
      if (watched) cover_head_unwritten++;
      $display("%s: round %0d done at cycle %0d, %0d errors", test_name, round, cycle, errors);
    end
    require("head of an entry no result wrote, over old RAM contents", cover_head_unwritten, rounds);

    // Random traffic in which some blocks get no s3 result
    scripted = 1'b0;
    rst_n    = 1'b0;
    run_cycles(3);
    rst_n = 1'b1;
    s3_drop_percent = 30;
    progress(random_cycles);
    drain();
    require("entry no result wrote handed to the commit unit", cover_unwritten_consumed, 20);
  endtask

  initial begin
    read_run_args("ftq_random");
    rng   = new(seed, RNG_OFFSET);
    model = new(ENTRIES);
    errors = 0;
    cycle  = 0;
    last_cycle_redirect = 1'b0;
    reset_release = 0;
    agents_reset();
    in_now = in_clear();
    apply_inputs(in_now);
    rst_n = 1'b0;
    $display("%s: seed %0d, %0d entries", test_name, seed, ENTRIES);
    run_cycles(5);
    rst_n = 1'b1;
    case (test_name)
      "ftq_random":       test_random(30000);
      "ftq_random_init":  test_random(8000);
      "ftq_overrides":    test_overrides();
      "ftq_older_override": test_older_override();
      "ftq_full_queue":   test_full_queue();
      "ftq_priority":     test_priority();
      "ftq_early_send":   test_early_send();
      "ftq_commit_once":  test_commit_once();
      "ftq_fused":        test_fused();
      "ftq_pcr":          test_pcr();
      "ftq_flush_empty":  test_flush_empty();
      "ftq_noncanonical": test_noncanonical();
      "ftq_reset":        test_reset();
      "ftq_override_writeback": test_override_writeback();
      "ftq_head_unwritten": test_head_unwritten(6, 5000);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    report_verdict();
    $finish;
  end

  `include "lvf_tb_watchdog.svh"
