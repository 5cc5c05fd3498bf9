// Local history testbench: tests

  function automatic void require_cover(string what, longint count, longint minimum);
    $display("%s: cover %-44s %0d (at least %0d)", test_name, what, count, minimum);
    if (count < minimum) fail($sformatf("cover: %s reached %0d times, at least %0d needed", what, count, minimum));
  endfunction

  function automatic void report_model_coverage();
    string names[LEV_COUNT];
    names[LEV_LOOKUP_HIT] = "lookup hits";
    names[LEV_USED] = "local direction used";
    names[LEV_NOT_USED_CHOICE] = "confident but chooser negative";
    names[LEV_SAME_ENTRY_BOTH_SLOTS] = "both slots on one entry";
    names[LEV_APPEND_TWO_ONE_ENTRY] = "two bits appended to one entry";
    names[LEV_RESTART] = "restarts";
    names[LEV_RESTART_TWO_BITS] = "restarts appending two bits";
    names[LEV_RESTART_CFI_BIT] = "restarts appending the resolved branch";
    names[LEV_OVERRIDE] = "s3 overrides";
    names[LEV_OVERRIDE_CHANGED_BITS] = "s3 overrides with new directions";
    names[LEV_FULL] = "cycles with the stall";
    names[LEV_WRAP] = "pointer wraps";
    names[LEV_ALLOC] = "allocations";
    names[LEV_ALLOC_TWO] = "packets allocating twice";
    names[LEV_ALLOC_SAME_TAG] = "slot 1 sharing slot 0's new tag";
    names[LEV_ALLOC_OVER_CHOICE] = "allocations over a chooser step";
    names[LEV_CHOICE_UP] = "chooser steps up";
    names[LEV_CHOICE_DOWN] = "chooser steps down";
    names[LEV_LT_SAME_ROW] = "slot 1 training slot 0's row";
    names[LEV_TRAIN_SAME_CYCLE_LOOKUP] = "lookups in a packet's cycle";
    names[LEV_LT_STEP] = "pattern counters stepped";
    names[LEV_USEFUL_SET] = "useful bits set";
    names[LEV_TRY_USEFUL] = "tries that met a useful entry";
    names[LEV_KEPT_BITS] = "restart bits appended a cycle late";
    names[LEV_KEPT_DROPPED] = "kept bits dropped by a second restart";
    names[LEV_SLOT_MISMATCH] = "slots that name another branch";
    names[LEV_LT_BYPASS] = "counter reads through the last write";
    for (int i = 0; i < LEV_COUNT; i++)
      $display("%s: model %-44s %0d", test_name, names[i], lvf_local_ref_coverage(i));
  endfunction

  function automatic longint model_event(event_e which);
    return lvf_local_ref_coverage(int'(which));
  endfunction

  task automatic progress(int unsigned count);
    for (int unsigned done = 0; done < count; done += 5000) begin
      run_cycles(count - done < 5000 ? count - done : 5000);
      $display("%s: cycle %0d, %0d s3 results compared, %0d golden lookups, %0d restarts, %0d packets", test_name,
               cycle, cover_compared, cover_golden, cover_restarts, cover_packets);
    end
  endtask

  // Random traffic on a program of the given shape
  // Random traffic on programs of the given shape, a new one each round
  task automatic test_traffic(int unsigned cycles, int unsigned parcels, int unsigned count, int unsigned twins,
                              int unsigned rounds = 1);
    for (int unsigned round = 0; round < rounds; round++) begin
      build_program(parcels, count, 10, twins);
      reset_unit(rng.range(1, 4));
      progress(cycles / rounds);
      drain();
    end
  endtask

  // New branches, fewer than the entries, with TAGE-SC wrong on every one
  // for the first laps, so that each branch allocates when it first commits
  // and hits from then on
  task automatic test_new_branches(int unsigned cycles, int unsigned count);
    int unsigned saved;
    saved = tsc_right_percent;
    tsc_right_percent = 0;
    build_chain(count);
    reset_unit(rng.range(1, 4));
    progress(2000);
    tsc_right_percent = saved;
    progress(cycles - 2000);
    drain();
  endtask

  task automatic test_reset(int unsigned rounds);
    build_program(512, 20, 10, 2);
    reset_unit(2);
    for (int unsigned round = 0; round < rounds; round++) begin
      progress(rng.range(2000, 5000));
      $display("%s: reset %0d in cycle %0d with %0d blocks in flight", test_name, round, cycle, ftq.size());
      reset_unit(rng.range(1, 5));
    end
    progress(3000);
    drain();
  endtask

  initial begin
    read_run_args("local_random");
    void'($value$plusargs("verbose=%d", verbose));
    rng = new(seed, RNG_OFFSET);
    lvf_local_ref_power_up();
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    cfg_local = 1'b1;
    s2_pc = '0;
    s2_ftb_hit = 1'b0;
    s2_entry = '0;
    s2_dir = '0;
    s3_tsc_taken = '0;
    restart_ptr = '0;
    restart_start_pc = '0;
    restart_slot_valid = '0;
    restart_slot_offset = '0;
    restart_cfi_valid = 1'b0;
    restart_cfi_offset = '0;
    restart_cfi_taken = 1'b0;
    restart_cfi_kind = CFI_NONE;
    restart_cfi_pc = '0;
    train_pc = '0;
    train_offset = '0;
    train_br_taken = '0;
    train_ptr = '0;
    train_meta = '0;
    idle_inputs();
    forget_traffic();
    $display("%s: seed %0d", test_name, seed);
    case (test_name)
      "local_random": begin
        random_outcome_percent = 5;
        test_traffic(40000, 768, 24, 4);
        test_new_branches(10000, 24);
        require_cover("golden lookups", cover_golden, 5000);
        require_cover("restarts", cover_restarts, 200);
        require_cover("replays", cover_restart_replay, 20);
        require_cover("restarts right after a restart", cover_back_to_back, 5);
        require_cover("kept restart bits dropped by a second restart", model_event(LEV_KEPT_DROPPED), 1);
        require_cover("restart bits appended a cycle late", model_event(LEV_KEPT_BITS), 100);
        require_cover("s3 overrides", cover_override, 200);
        require_cover("allocations", model_event(LEV_ALLOC), 10);
        require_cover("local direction used", model_event(LEV_USED), 500);
        require_cover("chooser steps up", model_event(LEV_CHOICE_UP), 20);
        require_cover("chooser steps down", model_event(LEV_CHOICE_DOWN), 20);
      end
      "local_inflight": begin
        // A loop of one block around one branch with slow commits, so the
        // branch has up to 64 instances in flight and the stall is reached,
        // then a block whose two branches share one entry, reached from the
        // loop and then alone
        commit_min = 40;
        commit_max = 120;
        commit_hold_permille = 20;
        resolve_max = 40;
        replay_permille = 20;
        s2_right_percent = 95;
        tsc_right_percent = 95;
        build_program(16, 1, 0, 0);

        // A period that does not divide 64, so a bit overwritten 64
        // outcomes later differs
        sites[0].period = 7;
        sites[0].pattern = 16'b0100_1101;
        sites[0].random_percent = 0;
        sites[0].target = vaddr_t'(BASE);
        reset_unit(2);
        progress(20000);
        drain();
        sites[0].target = vaddr_t'(64'h0FFF_FFF8);
        add_straddling_pair();
        random_outcome_percent = 30;
        sites.sort(st) with (st.pc);
        reset_unit(2);
        progress(20000);
        drain();

        // The shared-tag block alone: slot 0 never taken and slot 1 always
        // taken back to the block, so both train one counter row toward
        // opposite outcomes in every packet
        sites.delete();
        add_straddling_pair();
        sites[0].period = 2;
        sites[0].pattern = '0;
        sites[0].random_percent = 0;
        sites[1].period = 2;
        sites[1].pattern = '1;
        sites[1].random_percent = 0;
        sites[1].target = vaddr_t'(64'h0FFF_FFF8);
        random_outcome_percent = 0;
        start_pc = vaddr_t'(64'h0FFF_FFF8);
        reset_unit(2);
        progress(10000);
        drain();
        start_pc = vaddr_t'(BASE);
        require_cover("restarts with 3 or more instances of a branch in flight", cover_restart_crowded, 100);
        require_cover("cycles with the local stall", cover_full_stall, 100);
        require_cover("pointer wraps", model_event(LEV_WRAP), 100);
        require_cover("two bits appended to one entry", model_event(LEV_APPEND_TWO_ONE_ENTRY), 10);
        require_cover("both slots on one entry", model_event(LEV_SAME_ENTRY_BOTH_SLOTS), 10);
        require_cover("restarts appending two bits", model_event(LEV_RESTART_TWO_BITS), 10);
        require_cover("slot 1 training slot 0's row", model_event(LEV_LT_SAME_ROW), 20);
        require_cover("counter reads through the last write", model_event(LEV_LT_BYPASS), 10);
      end
      "local_full_queue": begin
        // Commit held until the queue holds 63 or 64 blocks, then a replay at
        // the oldest or the youngest
        full_queue_every = 200;
        commit_min = 2;
        commit_max = 10;
        test_traffic(60000, 1024, 40, 0);
        require_cover("cycles with 64 blocks in flight", cover_full_queue, 50);
        require_cover("restarts with 64 blocks in flight", cover_full_queue_restart, 5);
      end
      "local_overrides": begin
        // TAGE-SC often differs from the bimodal direction
        s2_right_percent = 50;
        tsc_right_percent = 70;
        target_override_permille = 60;
        test_traffic(40000, 512, 20, 2);
        require_cover("s3 overrides", cover_override, 2000);
        require_cover("s3 overrides of correct-path blocks", cover_override_correct, 500);
        require_cover("s3 overrides with new directions", model_event(LEV_OVERRIDE_CHANGED_BITS), 500);
        require_cover("kills with a block in s2", cover_kill_s2, 50);
      end
      "local_slots": begin
        // Dense branches: restarts inside a block move a branch from slot 1
        // to slot 0, and blocks that start apart hold the same branch. Stale
        // entries put a branch in another slot at lookup than at commit.
        stale_percent = 30;
        test_traffic(40000, 256, 40, 0, 4);
        require_cover("branches seen in both slots", cover_slot_move, 5);
        require_cover("branches held by two blocks", cover_two_blocks, 5);
        require_cover("packets whose slot 0 is another branch than the meta's", cover_stale_packets, 10);
        require_cover("slots that name another branch", model_event(LEV_SLOT_MISMATCH), 10);
      end
      "local_alias": begin
        // More branches than entries, and pairs with one local tag
        // TAGE-SC often wrong, so that many branches ask for an entry
        random_outcome_percent = 40;
        tsc_right_percent = 60;
        test_traffic(40000, 2048, 64, 8, 4);
        require_cover("allocations, more than the 32 entries", model_event(LEV_ALLOC), 33);
        require_cover("tries that met a useful entry", model_event(LEV_TRY_USEFUL), 20);
        require_cover("lookups of a branch with a tag twin", cover_alias, 100);
      end
      "local_cfg": begin
        cfg_toggle_permille = 20;
        test_traffic(30000, 512, 20, 2);
        require_cover("enable toggles", cover_cfg_toggles, 100);
        require_cover("local direction used", model_event(LEV_USED), 200);
      end
      "local_reset": begin
        test_reset(6);
        require_cover("golden lookups", cover_golden, 2000);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display("%s: most blocks in flight %0d", test_name, most_in_flight);
    report_model_coverage();
    report_verdict();
    $finish;
  end

  `include "lvf_tb_watchdog.svh"
