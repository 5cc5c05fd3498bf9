// BPU testbench: checks and reference stepping, once a cycle

  // Pipeline as the testbench follows it
  ftq_entry        s2_expect;
  ftq_entry        s3_expect;
  bit              s1_valid;
  longint unsigned s1_read_cycle;
  bit              last_stall;
  int unsigned     ready_low_run;

  // The next block s0 should send, and its history
  bit              exp_valid;
  vaddr_t          exp_start;
  bpu_snapshot_t   exp_snapshot;
  string           exp_reason;

  // A block offered while enq_ready was low
  bit              waiting;
  vaddr_t          wait_start;
  bpu_snapshot_t   wait_snapshot;

  // Reset and boot
  bit              booted;
  bit              start_seen;
  vaddr_t          boot_reg;
  bit              in_reset;
  int unsigned     reset_cycles;
  longint unsigned reset_release;
  bit              init_seen;
  longint unsigned boot_cycle;
  int unsigned     init_latency;

  function automatic void checks_reset();
    s2_expect = null;
    s3_expect = null;
    s1_valid = 1'b0;
    last_stall = 1'b0;
    ready_low_run = 0;
    exp_valid = 1'b0;
    waiting = 1'b0;
    booted = 1'b0;
    start_seen = 1'b0;
    init_seen = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset cycles: nothing offered, nothing accepted
  // ---------------------------------------------------------------------------

  function automatic void reset_cycle();
    if (!in_reset) reset_cycles = 0;
    in_reset = 1'b1;
    reset_cycles++;
    boot_reg = boot_pc;

    if (reset_cycles == 1 && update.valid === 1'b1) cover_reset_offer++;
    if (update.ready !== 1'b0) begin
      if (update.valid === 1'b1)
        fail($sformatf("update.ready is %b with update.valid in reset cycle %0d", update.ready, reset_cycles));
      else if (reset_cycles > 1) fail($sformatf("update.ready is %b in reset cycle %0d", update.ready, reset_cycles));
    end
    if (reset_cycles > 1) begin
      if (ftq.enq_valid !== 1'b0) fail($sformatf("enq_valid is %b in reset", ftq.enq_valid));
      if (ftq.s2_valid !== 1'b0) fail($sformatf("s2_valid is %b in reset", ftq.s2_valid));
      if (ftq.s3_valid !== 1'b0) fail($sformatf("s3_valid is %b in reset", ftq.s3_valid));
      if (ftq.s2_override !== 1'b0 || ftq.s3_override !== 1'b0) fail("override in reset");
      if (init_done !== 1'b0) fail($sformatf("init_done is %b in reset", init_done));
    end

    model.reset();
    harness_reset();
    checks_reset();
    packets.delete();
    packet_at.delete();
    arch.reset(prog.entry_pc);
  endfunction

  // ---------------------------------------------------------------------------
  // Normal cycles
  // ---------------------------------------------------------------------------

  function automatic void normal_cycle();
    bit          kill_now;
    bit          restart_now;
    bit          enq_valid;
    bit          enq_ready;
    bit          enq;
    bit          accepted;
    bit          s2_valid;
    bit          s2_override;
    bit          s3_valid;
    bit          s3_override;
    bit          override_now;
    bit          boot_now;
    bit          stall;
    bit          s0_fire;
    vaddr_t      s0_pc;
    bit          leaving;
    bit          accept;
    ftq_entry    entry;
    ftq_entry    override_entry;

    if (in_reset) begin
      in_reset = 1'b0;
      reset_release = cycle;
    end

    // Known controls
    if ($isunknown({ftq.enq_valid, ftq.s2_valid, ftq.s2_override, ftq.s3_valid, ftq.s3_override, update.ready,
                    init_done})) begin
      fail($sformatf("unknown control: enq_valid %b s2 %b/%b s3 %b/%b update.ready %b init_done %b", ftq.enq_valid,
                     ftq.s2_valid, ftq.s2_override, ftq.s3_valid, ftq.s3_override, update.ready, init_done));
    end

    kill_now = ftq.kill === 1'b1;
    restart_now = ftq.restart.valid === 1'b1;
    enq_valid = ftq.enq_valid === 1'b1;
    enq_ready = ftq.enq_ready === 1'b1;
    s2_valid = ftq.s2_valid === 1'b1;
    s2_override = ftq.s2_override === 1'b1;
    s3_valid = ftq.s3_valid === 1'b1;
    s3_override = ftq.s3_override === 1'b1;

    // Initialization and boot
    if (start) start_seen = 1'b1;
    if (init_done === 1'b1 && !init_seen) begin
      init_seen = 1'b1;
      init_latency = int'(cycle - reset_release);
      if (init_latency < 256 || init_latency > 260)
        fail($sformatf("init_done rose %0d cycles after reset, the walk takes 256", init_latency));
    end
    if (init_done !== 1'b1 && init_seen) fail("init_done fell outside reset");
    if (init_done !== 1'b1 && update.ready === 1'b1) fail("update.ready before init_done");
    boot_now = !booted && init_done === 1'b1 && start_seen;
    if (!booted && (enq_valid || s2_valid || s3_valid)) fail("prediction output before the first block");

    // Pipeline protocol
    override_now = (s2_valid && s2_override) || (s3_valid && s3_override);
    if (s2_override && !s2_valid) fail("s2_override without s2_valid");
    if (s3_override && !s3_valid) fail("s3_override without s3_valid");
    if (enq_valid && kill_now) fail("enq_valid in a kill cycle");
    if (enq_valid && override_now) fail("enq_valid in an override cycle");
    if (enq_valid && !s1_valid) fail("enq_valid, but no block can be in s1");
    if (s2_valid != (s2_expect != null && !(s3_valid && s3_override)))
      fail($sformatf("s2_valid is %b, the previous cycle %s%s", s2_valid,
                     s2_expect != null ? "enqueued a block" : "enqueued nothing",
                     (s3_valid && s3_override) ? " and s3 overrides" : ""));
    if (s3_valid != (s3_expect != null))
      fail($sformatf("s3_valid is %b, s2 %s in the previous cycle", s3_valid,
                     s3_expect != null ? "held a block" : "held nothing or was killed"));
    stall = s1_valid && !enq_valid && !kill_now && !override_now;
    enq = enq_valid && enq_ready;
    accepted = enq && !kill_now && !override_now;

    // A waiting block keeps its start and snapshot
    if (enq_valid && waiting) begin
      if (ftq.enq_pred.start_pc != wait_start || ftq.enq_snapshot != wait_snapshot)
        fail($sformatf("waiting block changed: start %h -> %h", wait_start, ftq.enq_pred.start_pc));
    end

    // Enqueue
    entry = null;
    if (accepted) entry = check_enqueue();

    // s2 and s3
    if (s2_valid && s2_expect != null) check_s2(s2_expect, s2_override);
    if (s3_valid && s3_expect != null) check_s3(s3_expect, s3_override);
    override_entry = apply_results(kill_now, s2_valid, s2_override, s3_valid, s3_override);

    // Write buffers: a stall or a low update.ready needs a full buffer. A
    // stall for a local history entry with too many outcomes in flight is
    // checked by the local history checker instead, and needs CTRL.LOCAL.
    if (stall && cfg.local_hist && dut.u_core.u_local.full) begin
      cover_local_stall++;
    end else if (stall) begin
      cover_stall++;
      event_stall.push_back(cycle);
      for (int bank = 0; bank < 2; bank++) if (model.fifo_fill(bank) >= FTB_WBUF_DEPTH) cover_bank_full[bank]++;
      if (model.fifo_fill(0) < FTB_WBUF_DEPTH && model.fifo_fill(1) < FTB_WBUF_DEPTH)
        fail($sformatf("s1 held its block with no full write buffer (at most %0d and %0d entries)",
                       model.fifo_fill(0), model.fifo_fill(1)));
      if (last_stall) fail("s1 held its block for a full write buffer two cycles in a row");
    end
    last_stall = stall && !(cfg.local_hist && dut.u_core.u_local.full);
    if (init_done === 1'b1 && update.ready !== 1'b1) begin
      cover_ready_low++;
      event_ready_low.push_back(cycle);
      ready_low_run++;
      if (!held) fail("update.ready low with no packet held");
      else if (!held_packet.ftb_write) fail("update.ready low for a held packet without an FTB write");
      else if (model.fifo_fill(held_packet.start_pc[5]) < FTB_WBUF_DEPTH)
        fail($sformatf("update.ready low, but bank %0d holds at most %0d writes", held_packet.start_pc[5],
                       model.fifo_fill(held_packet.start_pc[5])));
      if (ready_low_run > 16) fail("update.ready low for more than 16 cycles");
    end else begin
      ready_low_run = 0;
    end

    // s0 source and the banks it reads
    s0_fire = !kill_now && (restart_now || override_now || accepted || boot_now);
    s0_pc = boot_reg;
    if (restart_now) s0_pc = ftq.restart.target;
    else if (s3_valid && s3_override) s0_pc = ftq.s3_pred.next_pc;
    else if (s2_valid && s2_override) s0_pc = ftq.s2_pred.next_pc;
    else if (accepted) s0_pc = ftq.enq_pred.next_pc;
    if (!kill_now) begin
      if (s0_fire) model.fifo_drain(s0_pc[5] ? 0 : 1, cycle);
      else if (stall || !s1_valid) begin
        model.fifo_drain(0, cycle);
        model.fifo_drain(1, cycle);
      end
    end

    // uBTB write of the previous cycle's packet, after this cycle's s1 lookup
    model.ubtb_land();

    // Training: the held packet leaves when update.ready is high
    leaving = held && update.ready === 1'b1;
    accept = update.valid === 1'b1 && update.ready === 1'b1;
    if (leaving) model.train(held_packet, cfg, cycle);
    if (accept) begin
      if (packets.size() == 0) begin
        fail("testbench: packet accepted with none queued");
      end else begin
        held_packet = packets.pop_front();
        void'(packet_at.pop_front());
      end
    end
    held = accept ? 1'b1 : (leaving ? 1'b0 : held);

    // Redirect of this cycle
    if (kill_now) begin
      event_kill.push_back(cycle);
      apply_redirect();
    end
    last_kill = kill_now;

    // Next block expected from s0, by priority
    if (kill_now) begin
      exp_valid = 1'b0;
    end else if (restart_now) begin
      exp_valid = 1'b1;
      exp_start = ftq.restart.target;
      exp_snapshot = model.restore(restart_entry.expected, ftq.restart);
      exp_reason = $sformatf("restart of entry %s", ptr_text(ftq.restart.ptr));
      for (int k = 0; k < 2; k++) begin
        if (ftq.restart.pred.slot_valid[k] && ftq.restart.pred.slot_offset[k] < ftq.restart.cfi_offset) begin
          cover_restore_zeros++;
          break;
        end
      end
      if (ftq.restart.cfi_valid && ftq.restart.cfi_kind == CFI_BRANCH) begin
        if (ftq.restart.cfi_taken) cover_restore_taken++;
        else cover_restore_not_taken++;
      end
    end else if (override_entry != null) begin
      exp_valid = 1'b1;
      if (override_entry.s3_overrode) begin
        exp_start = override_entry.s3_pred.next_pc;
        exp_snapshot = model.advance(override_entry.expected, override_entry.s3_bits, override_entry.s3_pred.taken,
                                     override_entry.s3_pred.start_pc, override_entry.s3_pred.taken_offset);
        exp_reason = $sformatf("s3 override of entry %s", ptr_text(override_entry.ptr));
      end else begin
        exp_start = override_entry.s2_pred.next_pc;
        exp_snapshot = model.advance(override_entry.expected, override_entry.s2_bits, override_entry.s2_pred.taken,
                                     override_entry.s2_pred.start_pc, override_entry.s2_pred.taken_offset);
        exp_reason = $sformatf("s2 override of entry %s", ptr_text(override_entry.ptr));
      end
    end else if (entry != null) begin
      exp_valid = 1'b1;
      exp_start = entry.enq_pred.next_pc;
      exp_snapshot = model.advance(entry.expected, entry.s1_bits, entry.enq_pred.taken, entry.enq_pred.start_pc,
                                   entry.enq_pred.taken_offset);
      exp_reason = $sformatf("s1 of entry %s", ptr_text(entry.ptr));
    end else if (boot_now) begin
      exp_valid = 1'b1;
      exp_start = boot_reg;
      exp_snapshot = model.state_at(0, '0);
      exp_reason = "boot";
      booted = 1'b1;
      boot_cycle = cycle;
    end

    // s1 occupancy and the read cycle of the block that enters it
    if (s0_fire) s1_read_cycle = cycle;
    s1_valid = s0_fire || (s1_valid && !accepted && !kill_now && !override_now);
    if (kill_now || override_now || accepted) begin
      waiting = 1'b0;
    end else if (enq_valid && !enq_ready) begin
      if (!waiting) begin
        cover_wait++;
        wait_start = ftq.enq_pred.start_pc;
        wait_snapshot = ftq.enq_snapshot;
      end
      waiting = 1'b1;
    end

    // Stages of the next cycle
    s3_expect = (s2_expect != null && !kill_now && !(s3_valid && s3_override)) ? s2_expect : null;
    s2_expect = accepted ? entry : null;
    if (s2_valid && s2_override && !kill_now) begin
      cover_s2_override++;
      event_override.push_back(cycle);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // s1 enqueue: start, snapshot and prediction against the reference
  // ---------------------------------------------------------------------------

  function automatic ftq_entry check_enqueue();
    ftq_entry    entry;
    string       message;
    hist_shift_t bits;
    s1_source_e  source;

    entry = new();
    entry.id = next_id++;
    entry.ptr = bpu_ptr;
    entry.enq_cycle = cycle;
    entry.read_cycle = s1_read_cycle;
    entry.enq_pred = ftq.enq_pred;
    entry.pred = ftq.enq_pred;
    entry.snapshot = ftq.enq_snapshot;
    cover_enqueue++;

    // Start follows the previous prediction, the restart or boot
    if (!exp_valid) begin
      fail($sformatf("enqueue of %h, but no block was due", ftq.enq_pred.start_pc));
      entry.expected = ftq.enq_snapshot;
    end else begin
      if (ftq.enq_pred.start_pc != exp_start)
        fail($sformatf("entry %s starts at %h, expected %h after %s", ptr_text(entry.ptr), ftq.enq_pred.start_pc,
                       exp_start, exp_reason));
      if (history_part(ftq.enq_snapshot) != history_part(exp_snapshot))
        fail($sformatf("entry %s at %h snapshot after %s\n  seen     %s\n  expected %s", ptr_text(entry.ptr),
                       ftq.enq_pred.start_pc, exp_reason, snapshot_text(ftq.enq_snapshot),
                       snapshot_text(exp_snapshot)));
      else cover_snapshots++;
      entry.expected = exp_snapshot;
    end
    exp_valid = 1'b0;

    // s1 prediction from the NLP and uBTB reference
    message = model.check_s1(ftq.enq_pred.start_pc, cfg, ftq.enq_pred, bits, source);
    if (message != "") fail($sformatf("entry %s: %s", ptr_text(entry.ptr), message));
    entry.s1_bits = bits;
    entry.s1_source = source;
    entry.nlp_hit = cfg.nlp && model.nlp_hit(ftq.enq_pred.start_pc);
    entry.bim = model.bim[hash_bim_index(ftq.enq_pred.start_pc)];
    if (source == S1_UBTB) cover_ubtb_hit++;
    if (source == S1_NLP) cover_nlp_hit++;

    // FTQ side of the write
    entry.after_redirect = early_sent;
    entry.check_due = cycle + (early_sent ? 3 : ifu_latency) + rng.below(ifu_jitter + 1);
    early_sent = 1'b0;
    live.push_back(entry);
    bpu_ptr = ptr_after(bpu_ptr);
    if (!quiet && cover_enqueue % 20000 == 0)
      $display("%s: cycle %0d, %0d blocks enqueued, %0d live, %0d packets, %0d errors", test_name, cycle,
               cover_enqueue, live.size(), cover_packets, errors);
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // s2: FTB content, bimodal direction, override rule
  // ---------------------------------------------------------------------------

  function automatic void check_s2(ftq_entry entry, bit override_seen);
    block_pred_t seen;
    block_pred_t expected;
    ftb_entry_t  ftb;
    hist_shift_t bits;
    string       message;
    bit          exact;
    bit          override_expected;
    seen = ftq.s2_pred;
    ftb = ftq.s2_ftb_entry;

    if (ftq.s2_ptr != entry.ptr)
      fail($sformatf("s2_ptr %s, expected %s", ptr_text(ftq.s2_ptr), ptr_text(entry.ptr)));
    if (seen.start_pc != entry.enq_pred.start_pc)
      fail($sformatf("s2 start %h for entry %s at %h", seen.start_pc, ptr_text(entry.ptr), entry.enq_pred.start_pc));
    if (!seen.ftb_hit && ftb != '0) fail($sformatf("s2 FTB miss at %h with a non-zero entry", seen.start_pc));
    message = model.check_ftb(entry.enq_pred.start_pc, entry.read_cycle, entry.enq_cycle, seen.ftb_hit, ftb, exact);
    if (message != "") fail($sformatf("entry %s: %s", ptr_text(entry.ptr), message));
    if (probe_mode && entry.after_redirect && probe_set.exists(entry.enq_pred.start_pc)) begin
      cover_probes++;
      if (exact) cover_probe_exact++;
    end

    expected = seen.ftb_hit ? predict_entry(entry.enq_pred.start_pc, ftb, entry.bim)
                            : sequential_pred(entry.enq_pred.start_pc);
    if (!preds_match(expected, seen, 1'b1))
      fail($sformatf("entry %s s2 prediction %s, expected %s from its FTB entry and counters %0d %0d",
                     ptr_text(entry.ptr), pred_text(seen), pred_text(expected), entry.bim[0], entry.bim[1]));
    bits = seen.ftb_hit ? entry_bits(ftb, entry.bim) : hist_shift_t'('0);
    override_expected = preds_differ(entry.enq_pred, entry.s1_bits, seen, bits);
    if (override_seen != override_expected)
      fail($sformatf("entry %s s2_override %b, expected %b: s1 %s bits %s, s2 %s bits %s", ptr_text(entry.ptr),
                     override_seen, override_expected, pred_text(entry.enq_pred), shift_text(entry.s1_bits),
                     pred_text(seen), shift_text(bits)));
    entry.s2_seen = 1'b1;
    entry.tage_at_s2 = cfg.tage;
    entry.s2_pred = seen;
    entry.s2_entry = ftb;
    entry.s2_bits = bits;
  endfunction

  // ---------------------------------------------------------------------------
  // s3: s2's entry one cycle later with the final directions, and the meta
  // ---------------------------------------------------------------------------

  function automatic void check_s3(ftq_entry entry, bit override_seen);
    bpu_meta_t   meta;
    string       message;
    bit          found;
    bit          override_expected;
    block_pred_t candidate;
    hist_shift_t bits;
    ctr2_t [1:0] ctr;
    meta = ftq.s3_meta;
    if (ftq.s3_ptr != entry.ptr)
      fail($sformatf("s3_ptr %s, expected %s", ptr_text(ftq.s3_ptr), ptr_text(entry.ptr)));
    if (!entry.s2_seen) return;

    // TAGE-SC is not modelled: with it on, s3 must be the s2 entry's
    // prediction for some direction of each slot, and with it off, s2's
    if (!entry.tage_at_s2 && ftq.s3_pred != entry.s2_pred)
      fail($sformatf("entry %s s3 prediction %s differs from s2's %s with TAGE off", ptr_text(entry.ptr),
                     pred_text(ftq.s3_pred), pred_text(entry.s2_pred)));
    found = 1'b0;
    bits = '0;
    for (int unsigned dirs = 0; dirs < 4 && !found; dirs++) begin
      ctr[0] = dirs[0] ? 2'd3 : 2'd0;
      ctr[1] = dirs[1] ? 2'd3 : 2'd0;
      candidate = entry.s2_pred.ftb_hit ? predict_entry(entry.s2_pred.start_pc, entry.s2_entry, ctr) : entry.s2_pred;
      if (preds_match(candidate, ftq.s3_pred, 1'b1) && candidate.next_pc == ftq.s3_pred.next_pc) begin
        found = 1'b1;
        bits = entry.s2_pred.ftb_hit ? entry_bits(entry.s2_entry, ctr) : hist_shift_t'('0);
      end
    end
    if (!found)
      fail($sformatf("entry %s s3 prediction %s follows from no direction of its FTB entry", ptr_text(entry.ptr),
                     pred_text(ftq.s3_pred)));
    override_expected = preds_differ(entry.s2_pred, entry.s2_bits, ftq.s3_pred, bits);
    if (override_seen != override_expected)
      fail($sformatf("entry %s s3_override %b, expected %b: s2 %s bits %s, s3 %s bits %s", ptr_text(entry.ptr),
                     override_seen, override_expected, pred_text(entry.s2_pred), shift_text(entry.s2_bits),
                     pred_text(ftq.s3_pred), shift_text(bits)));
    if (override_seen) cover_s3_override++;
    entry.s3_seen = 1'b1;
    entry.s3_pred = ftq.s3_pred;
    entry.s3_bits = bits;
    if (ftq.s3_ftb_entry != entry.s2_entry) fail($sformatf("entry %s s3 FTB entry differs from s2's", ptr_text(entry.ptr)));
    if (meta.nlp_hit != entry.nlp_hit)
      fail($sformatf("entry %s meta nlp_hit %b, expected %b", ptr_text(entry.ptr), meta.nlp_hit, entry.nlp_hit));
    if (meta.ubtb_hit != (entry.s1_source == S1_UBTB))
      fail($sformatf("entry %s meta ubtb_hit %b, but the uBTB %s the s1 prediction", ptr_text(entry.ptr),
                     meta.ubtb_hit, entry.s1_source == S1_UBTB ? "provided" : "did not provide"));
    if (meta.ftb_hit != entry.s2_pred.ftb_hit)
      fail($sformatf("entry %s meta ftb_hit %b, s2 hit %b", ptr_text(entry.ptr), meta.ftb_hit, entry.s2_pred.ftb_hit));
    if (meta.bim_ctr != entry.bim)
      fail($sformatf("entry %s at %h meta bim_ctr %0d %0d, expected %0d %0d (read in cycle %0d)", ptr_text(entry.ptr),
                     entry.enq_pred.start_pc, meta.bim_ctr[0], meta.bim_ctr[1], entry.bim[0], entry.bim[1],
                     entry.enq_cycle));
    // TAGE, SC and ITTAGE fill their meta for every block, which this reference does not model
    if (meta.ftb_hit) begin
      message = model.check_way(entry.enq_pred.start_pc, meta.ftb_way);
      if (message != "") fail(message);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // FTQ writes of s2 and s3, with the priorities of the FTQ section
  // ---------------------------------------------------------------------------

  function automatic ftq_entry apply_results(bit kill_now, bit s2_valid, bit s2_override, bit s3_valid,
                                             bit s3_override);
    ftq_entry entry;
    ftq_entry overridden;
    overridden = null;

    if (s3_valid && is_live(s3_expect)) begin
      entry = s3_expect;
      if (!kill_now || entry.id <= rd_entry.id) begin
        entry.ftb_entry = ftq.s3_ftb_entry;
        entry.meta = ftq.s3_meta;
        if (!kill_now || (entry.id < rd_entry.id && !s3_override)) begin
          entry.pred = ftq.s3_pred;
          entry.ftb_hit = ftq.s3_pred.ftb_hit;
          entry.final_flag = 1'b1;
        end
        if (!kill_now && s3_override) begin
          truncate_after(entry);
          early_sent = 1'b0;
          entry.s3_overrode = 1'b1;
          overridden = entry;
        end
      end
    end

    if (s2_valid && !(s3_valid && s3_override) && is_live(s2_expect)) begin
      entry = s2_expect;
      if (!kill_now || entry.id <= rd_entry.id) begin
        entry.ftb_entry = ftq.s2_ftb_entry;
        if (!kill_now || (entry.id < rd_entry.id && !s2_override)) begin
          entry.pred = ftq.s2_pred;
          entry.ftb_hit = ftq.s2_pred.ftb_hit;
        end
        if (!kill_now && s2_override) begin
          truncate_after(entry);
          early_sent = 1'b0;
          overridden = entry;
        end
      end
    end
    return overridden;
  endfunction

  // Sample and step on every rising edge
  always @(posedge clk) begin
    if (running) begin
      if (!rst_n) reset_cycle();
      else normal_cycle();
      cycle++;
    end
  end
