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
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    report_verdict();
    $finish;
  end

  `include "lvf_tb_watchdog.svh"
