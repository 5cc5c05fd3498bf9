// BPU testbench: FTQ, fetch side, back end and commit unit

  typedef enum int {
    RD_BE_MISPREDICT,
    RD_BE_FLUSH,
    RD_IFU
  } redirect_kind_e;

  // FTQ

  ftq_entry    live[$];
  ftq_ptr_t    bpu_ptr;
  ftq_ptr_t    commit_ptr;
  bit          early_sent;
  int unsigned next_id;

  // Redirect chosen for the coming cycle, and the restart of the cycle after
  ftq_entry       rd_entry;
  redirect_kind_e rd_kind;
  offset_t        rd_offset;
  bit             rd_taken;
  vaddr_t         rd_target;
  check_t         rd_check;
  bit             restart_pending;
  bpu_restart_t   restart_reg;
  ftq_entry       restart_entry;
  bit             last_kill;

  // Spill bit of the last block checked, and its start
  bit     spill_valid;
  vaddr_t spill_start;

  // Update port
  packet_t         packets[$];
  longint unsigned packet_at[$];
  bit              held;
  packet_t         held_packet;
  bit              drive_first_reset;

  bit full_redirect_watch = 1'b0;

  // Detours: a back-end flush into a chain of jal blocks that were never
  // fetched, each of which the check stage must redirect, and back
  bit          detour_armed = 1'b0;
  int unsigned slot_flushes_armed = 0;
  int unsigned detours;
  vaddr_t      detour_start;

  // Probing the FTB: flush redirects to chosen targets
  vaddr_t probe_queue[$];
  bit     probe_mode = 1'b0;
  longint unsigned probe_next;

  // Measurement of a loop: iterations counted at its head block
  vaddr_t          measure_head;
  bit              measure_on = 1'b0;
  int unsigned     measure_iteration;
  int unsigned     measure_first;
  int unsigned     measure_last;
  longint unsigned measure_t0;
  longint unsigned measure_t1;
  int unsigned     measure_blocks;
  bit              measure_done;
  longint unsigned measure_prev_enq;
  int unsigned     measure_sources[3];
  longint unsigned event_override[$];
  longint unsigned event_stall[$];
  longint unsigned event_kill[$];
  longint unsigned event_ready_low[$];

  function automatic int unsigned live_count();
    return live.size();
  endfunction

  function automatic bit is_live(ftq_entry entry);
    if (entry == null) return 1'b0;
    foreach (live[i]) if (live[i] == entry) return 1'b1;
    return 1'b0;
  endfunction

  function automatic ftq_ptr_t ptr_after(ftq_ptr_t ptr);
    return ftq_ptr_inc(ptr);
  endfunction

  // Remove every entry younger than the given one
  function automatic void truncate_after(ftq_entry entry);
    while (live.size() > 0 && live[$].id > entry.id) void'(live.pop_back());
    bpu_ptr = ptr_after(entry.ptr);
  endfunction

  function automatic void harness_reset();
    live.delete();
    bpu_ptr = '0;
    commit_ptr = '0;
    early_sent = 1'b0;
    rd_entry = null;
    restart_pending = 1'b0;
    restart_reg = '0;
    restart_entry = null;
    last_kill = 1'b0;
    spill_valid = 1'b0;
    held = 1'b0;
    held_packet = '0;
    measure_on = 1'b0;
    probe_mode = 1'b0;
    probe_queue.delete();
    detour_armed = 1'b0;
    slot_flushes_armed = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Fetch side: check each block against the code, in FTQ order
  // ---------------------------------------------------------------------------

  function automatic bit ifu_step();
    ftq_entry entry;
    check_t   check;
    entry = null;
    foreach (live[i]) begin
      if (!live[i].checked) begin
        entry = live[i];
        break;
      end
    end
    if (entry == null || ifu_hold || !entry.final_flag || cycle < entry.check_due) return 1'b0;
    if (ifu_hold_armed && entry.pred.start_pc == ifu_hold_pc) return 1'b0;

    entry.skip = !entry.after_redirect && spill_valid && entry.pred.start_pc == spill_start + vaddr_t'(32);
    if (entry.skip) cover_skip++;
    check = ifu_check(prog, entry.pred, entry.skip);
    entry.checked = 1'b1;
    entry.pd = check.pd;
    entry.op_valid = check.op_valid;
    entry.spill = check.spill && !check.redirect;
    entry.exec_due = cycle + be_latency + rng.below(be_jitter + 1);
    spill_valid = entry.spill;
    spill_start = entry.pred.start_pc;
    if (!check.redirect) return 1'b0;

    rd_entry = entry;
    rd_kind = RD_IFU;
    rd_offset = check.offset;
    rd_taken = check.taken;
    rd_target = check.target;
    rd_check = check;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Back end: execute blocks of the real path in order
  // ---------------------------------------------------------------------------

  function automatic bit on_real_path(ftq_entry entry);
    if (entry.skip) return entry.pred.start_pc + vaddr_t'(2) == arch.pc;
    return entry.pred.start_pc == arch.pc;
  endfunction

  function automatic bit be_step();
    ftq_entry entry;
    inst_t    inst;
    bit       taken;
    vaddr_t   next;
    vaddr_t   op_pc;
    bit       predicted;
    entry = null;
    foreach (live[i]) begin
      if (!live[i].executed) begin
        entry = live[i];
        break;
      end
    end
    if (entry == null || be_hold || !entry.checked || cycle < entry.exec_due) return 1'b0;
    if (be_hold_armed && entry.pred.start_pc == be_hold_pc) return 1'b0;

    // A block off the real path means the chain of predictions broke
    if (!on_real_path(entry)) begin
      fail($sformatf("entry %s (id %0d) starts at %h%s, but the real path continues at %h", ptr_text(entry.ptr),
                     entry.id, entry.pred.start_pc, entry.skip ? " with skip" : "", arch.pc));
      rd_entry = entry;
      rd_kind = RD_BE_FLUSH;
      rd_offset = '0;
      rd_taken = 1'b0;
      rd_target = arch.pc;
      entry.executed = 1'b1;
      entry.commit_due = '1;
      entry.op_valid = '0;
      return 1'b1;
    end

    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      if (!entry.op_valid[p]) continue;
      op_pc = entry.pred.start_pc + vaddr_t'(2 * p);
      if (op_pc != arch.pc) begin
        fail($sformatf("entry %s op at %h, real path at %h", ptr_text(entry.ptr), op_pc, arch.pc));
        break;
      end
      if (detour_armed) begin
        detour_armed = 1'b0;
        rd_entry = entry;
        rd_kind = RD_BE_FLUSH;
        rd_offset = offset_t'(p);
        rd_taken = 1'b0;
        rd_target = place_detour(op_pc);
        entry.executed = 1'b1;
        entry.correct_path = 1'b1;
        entry.commit_due = '1;
        arch.pc = rd_target;
        return 1'b1;
      end
      // Flush at an op past a slot predicted not taken, so that the restart
      // rebuilds that slot
      if (slot_flushes_armed > 0 && slot_before(entry.pred, p)) begin
        slot_flushes_armed--;
        rd_entry = entry;
        rd_kind = RD_BE_FLUSH;
        rd_offset = offset_t'(p);
        rd_taken = 1'b0;
        rd_target = op_pc;
        entry.executed = 1'b1;
        entry.correct_path = 1'b1;
        entry.commit_due = '1;
        return 1'b1;
      end
      if (flush_permille > 0 && rng.below(1000) < flush_permille) begin
        rd_entry = entry;
        rd_kind = RD_BE_FLUSH;
        rd_offset = offset_t'(p);
        rd_taken = 1'b0;
        rd_target = op_pc;
        entry.executed = 1'b1;
        entry.correct_path = 1'b1;
        entry.commit_due = '1;
        return 1'b1;
      end
      arch.step(prog, inst, taken, next);
      if (inst.kind != CFI_NONE) begin
        predicted = entry.pred.taken && entry.pred.taken_offset == p;
        if (predicted ? (!taken || next != entry.pred.next_pc) : taken) begin
          rd_entry = entry;
          rd_kind = RD_BE_MISPREDICT;
          rd_offset = offset_t'(p);
          rd_taken = taken;
          rd_target = next;
          entry.executed = 1'b1;
          entry.correct_path = 1'b1;
          entry.commit_due = '1;
          return 1'b1;
        end
      end
    end
    entry.executed = 1'b1;
    entry.correct_path = 1'b1;
    entry.commit_due = cycle + commit_latency + rng.below(commit_jitter + 1);
    measure_block(entry);
    return 1'b0;
  endfunction

  function automatic bit slot_before(block_pred_t pred, int unsigned offset);
    for (int k = 0; k < 2; k++) if (pred.slot_valid[k] && pred.slot_offset[k] < offset) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit in_detour(ftq_entry entry);
    return detours > 0 && entry.pred.start_pc >= detour_start &&
        entry.pred.start_pc < detour_start + vaddr_t'(64 * DETOUR_BLOCKS);
  endfunction

  // Write a new chain of blocks that returns to the given PC
  function automatic vaddr_t place_detour(vaddr_t return_pc);
    vaddr_t base;
    base = DETOUR_BASE + vaddr_t'(DETOUR_STRIDE * detours);
    for (int unsigned k = 0; k < DETOUR_BLOCKS; k++) begin
      vaddr_t pc;
      pc = base + vaddr_t'(64 * k);
      if (k < DETOUR_BRANCHES) begin
        block_with_branch(pc, pc + vaddr_t'(64), prog.add_pattern(PAT_ALWAYS, 0, 0, 0, 0));
      end else if (k == DETOUR_BRANCHES) begin
        prog.fill_ops(pc, 64);
        prog.add_branch(pc + vaddr_t'(4), pc + vaddr_t'(12), prog.add_pattern(PAT_PERIODIC, 2, 64'h1, 0, 0));
        prog.add_branch(pc + vaddr_t'(28), pc, prog.add_pattern(PAT_LOOP, 0, 0, DETOUR_TRIPS, 0));
      end else begin
        block_with_jal(pc, k + 1 < DETOUR_BLOCKS ? pc + vaddr_t'(64) : return_pc);
      end
    end
    detours++;
    detour_start = base;
    $display("%s: detour %0d at cycle %0d, %0d blocks from %h back to %h", test_name, detours, cycle,
             DETOUR_BLOCKS, base, return_pc);
    return base;
  endfunction

  // Count loop iterations at the head block and time the window
  function automatic void measure_block(ftq_entry entry);
    cover_correct_blocks++;
    if (!measure_on || measure_done) return;
    if (entry.pred.start_pc == measure_head && !entry.skip) begin
      measure_iteration++;
      if (measure_iteration == measure_last + 1) begin
        measure_t1 = measure_prev_enq;
        measure_done = 1'b1;
        return;
      end
      if (measure_iteration == measure_first) measure_t0 = entry.enq_cycle;
    end
    if (measure_iteration >= measure_first && measure_iteration <= measure_last) begin
      measure_blocks++;
      measure_sources[entry.s1_source]++;
    end
    measure_prev_enq = entry.enq_cycle;
  endfunction

  function automatic void measure_arm(vaddr_t head, int unsigned first, int unsigned last);
    measure_head = head;
    measure_first = first;
    measure_last = last;
    measure_iteration = 0;
    measure_blocks = 0;
    measure_done = 1'b0;
    measure_t0 = 0;
    measure_t1 = 0;
    measure_sources = '{0, 0, 0};
    enq_ready_low_seen = 1'b0;
    measure_on = 1'b1;
  endfunction

  function automatic int unsigned events_between(ref longint unsigned events[$], input longint unsigned low,
                                                 input longint unsigned high);
    int unsigned count;
    count = 0;
    foreach (events[i]) if (events[i] >= low && events[i] <= high) count++;
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Commit unit: take the head, build its packet three cycles later
  // ---------------------------------------------------------------------------

  function automatic void commit_step();
    ftq_entry    entry;
    head_t       head;
    packet_t     packet;
    int unsigned in_flight;
    if (live.size() == 0 || commit_hold) return;
    entry = live[0];

    // Three blocks fit in the pipeline, not counting the packet on the port,
    // which leaves in this cycle unless update.ready is low
    in_flight = packets.size();
    if (in_flight > 0 && packet_at[0] <= cycle) in_flight--;
    if (!entry.executed || cycle < entry.commit_due || in_flight >= 3) return;
    void'(live.pop_front());
    commit_ptr = ptr_after(commit_ptr);
    if (entry.op_valid == '0) return;

    head = '0;
    head.pred = entry.pred;
    head.snapshot = entry.snapshot;
    head.meta = entry.meta;
    head.ftb_hit = entry.ftb_hit;
    head.ftb_entry = entry.ftb_entry;
    head.false_hit = entry.false_hit;
    head.pd = entry.pd;
    head.resolved = entry.resolved;
    head.resolved_taken = entry.resolved_taken;
    head.resolved_offset = entry.resolved_offset;
    head.resolved_target = entry.resolved_target;
    head.mispredict = entry.mispredict;
    packet = build_packet(head);
    packet.read_cycle = entry.read_cycle;
    packets.push_back(packet);
    packet_at.push_back(cycle + 3);
    cover_packets++;
    if (packet.ftb_write) cover_ftb_writes++;
  endfunction

  // ---------------------------------------------------------------------------
  // Redirect taken in this cycle: truncate, resolve, register the restart
  // ---------------------------------------------------------------------------

  function automatic void apply_redirect();
    ftq_entry    entry;
    int unsigned length;
    logic [15:0] keep;
    pd_block_t   pd;
    entry = rd_entry;
    if (!is_live(entry)) begin
      fail($sformatf("testbench: redirect at entry id %0d, which is not live", entry.id));
      return;
    end
    // A redirect at the oldest entry of a full queue, with history bits in flight behind it
    if (full_redirect_watch && live.size() >= FTQ_DEPTH - 1 && live[0] == entry) begin
      int unsigned bits;
      bits = 0;
      foreach (live[i]) begin
        if (i > 0) begin
          if (live[i].s3_seen) bits += live[i].s3_bits.count;
          else if (live[i].s2_seen) bits += live[i].s2_bits.count;
          else bits += live[i].s1_bits.count;
        end
      end
      if (bits >= FULL_RESTORE_BITS) cover_full_redirect++;
      $display("%s: redirect at the oldest of %0d live entries, %0d history bits behind it", test_name, live.size(),
               bits);
    end
    truncate_after(entry);
    early_sent = 1'b1;
    spill_valid = 1'b0;

    if (rd_kind == RD_IFU) begin
      entry.pd = rd_check.pd;
      entry.op_valid = rd_check.op_valid;
      if (rd_check.false_hit) entry.false_hit = 1'b1;
    end
    pd = entry.pd;
    length = pd.is_rvc[rd_offset] ? 1 : 2;

    // Offsets kept, mispredict bits, new end
    if (rd_kind == RD_BE_FLUSH) keep = (16'(1) << rd_offset) - 16'(1);
    else keep = (16'(1) << rd_offset) | ((16'(1) << rd_offset) - 16'(1));
    entry.op_valid &= keep;
    entry.mispredict &= keep;
    if (rd_kind != RD_BE_FLUSH) entry.mispredict[rd_offset] = 1'b1;
    entry.pred.taken = rd_kind == RD_BE_FLUSH ? 1'b0 : rd_taken;
    entry.pred.taken_offset = rd_offset;
    entry.pred.taken_is_rvc = rd_kind == RD_BE_FLUSH ? 1'b0 : pd.is_rvc[rd_offset];
    entry.pred.fall_through = rd_kind == RD_BE_FLUSH ? block_end_t'(rd_offset) : block_end_t'(rd_offset + length);
    entry.pred.next_pc = rd_target;
    entry.final_flag = 1'b1;
    entry.resolved = 1'b1;
    entry.resolved_taken = entry.pred.taken;
    entry.resolved_offset = rd_offset;
    entry.resolved_target = rd_target;
    if (rd_kind == RD_IFU) begin
      entry.checked = 1'b1;
    end else begin
      entry.executed = 1'b1;
      entry.correct_path = 1'b1;
      entry.commit_due = cycle + commit_latency + rng.below(commit_jitter + 1);
      if (entry.op_valid != '0) measure_block(entry);
    end

    restart_reg = '0;
    restart_reg.valid = 1'b1;
    restart_reg.backend = rd_kind != RD_IFU;
    restart_reg.ptr = entry.ptr;
    restart_reg.target = rd_target;
    restart_reg.snapshot = entry.snapshot;
    restart_reg.pred = entry.pred;
    restart_reg.cfi_offset = rd_offset;
    restart_reg.cfi_valid = rd_kind != RD_BE_FLUSH && pd.op_start[rd_offset] && pd.cfi_kind[rd_offset] != CFI_NONE;
    restart_reg.cfi_taken = entry.pred.taken;
    restart_reg.cfi_kind = pd.cfi_kind[rd_offset];
    restart_reg.cfi_is_call = pd.is_call[rd_offset];
    restart_reg.cfi_is_ret = pd.is_ret[rd_offset];
    restart_reg.cfi_is_rvc = pd.is_rvc[rd_offset];
    restart_reg.cfi_pc = entry.pred.start_pc + vaddr_t'(2 * rd_offset);
    restart_entry = entry;
    restart_pending = 1'b1;

    case (rd_kind)
      RD_BE_MISPREDICT: begin
        cover_be_mispredict++;
        if (in_detour(entry)) cover_detour_mispredict++;
      end
      RD_BE_FLUSH: cover_be_flush++;
      default: begin
        cover_ifu_redirect++;
        if (in_detour(entry)) cover_detour_redirect++;
      end
    endcase
    if (last_kill) cover_back_to_back++;
  endfunction

  // ---------------------------------------------------------------------------
  // Probe: a flush at the oldest entry to each queued target
  // ---------------------------------------------------------------------------

  function automatic bit probe_step();
    if (!probe_mode || probe_queue.size() == 0 || cycle < probe_next || live.size() == 0) return 1'b0;
    rd_entry = live[0];
    rd_kind = RD_BE_FLUSH;
    rd_offset = '0;
    rd_taken = 1'b0;
    rd_target = probe_queue.pop_front();
    probe_next = cycle + 8;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Drive the inputs of the coming cycle (called on the falling edge)
  // ---------------------------------------------------------------------------

  function automatic void drive_cycle();
    bit       redirect;
    int unsigned live_now;

    if (!rst_n) begin
      ftq.enq_ready = 1'b0;
      ftq.enq_ptr = '0;
      ftq.kill = 1'b0;
      ftq.restart = '0;
      restart_pending = 1'b0;

      // The commit unit resets with the block, so a packet stays offered
      // only in the first reset cycle, and only in the reset test
      if (!drive_first_reset || !reset_keeps_packet) update.valid = 1'b0;
      drive_first_reset = 1'b0;
      return;
    end

    drive_first_reset = 1'b1;

    // Restart registered in the kill cycle
    ftq.restart = restart_pending ? restart_reg : '0;
    restart_pending = 1'b0;

    // At most one redirect: the back end first, then the check stage
    redirect = 1'b0;
    if (probe_mode) begin
      redirect = probe_step();
    end else begin
      redirect = be_step();
      if (!redirect) redirect = ifu_step();
    end
    ftq.kill = redirect;

    // Room in the FTQ, from the state at the start of the cycle
    live_now = live_count();
    ftq.enq_ready = (live_now < FTQ_DEPTH - 1 || (early_sent && live_now < FTQ_DEPTH)) &&
        (enq_ready_percent >= 100 || rng.chance(enq_ready_percent));
    ftq.enq_ptr = bpu_ptr;

    if (!probe_mode) commit_step();

    // Training packet: the oldest one, held until it is taken
    if (packets.size() > 0 && packet_at[0] <= cycle) drive_packet(packets[0]);
    else update.valid = 1'b0;

    // Configuration changes at random
    if (cfg_toggle_permille > 0 && rng.below(1000) < cfg_toggle_permille) begin
      cfg.nlp = rng.chance(80);
      cfg.ubtb = rng.chance(80);
    end
    if (tage_toggle_permille > 0 && rng.below(1000) < tage_toggle_permille) begin
      cfg.tage = rng.chance(75);
      cfg.sc = rng.chance(75);
    end
  endfunction

  function automatic void drive_packet(packet_t packet);
    update.valid = 1'b1;
    update.start_pc = packet.start_pc;
    update.snapshot = packet.snapshot;
    update.meta = packet.meta;
    update.old_hit = packet.old_hit;
    update.old_entry = packet.old_entry;
    update.ftb_write = packet.ftb_write;
    update.new_entry = packet.new_entry;
    update.br_valid = packet.br_valid;
    update.br_taken = packet.br_taken;
    update.cfi_valid = packet.cfi_valid;
    update.cfi_taken = packet.cfi_taken;
    update.cfi_offset = packet.cfi_offset;
    update.cfi_kind = packet.cfi_kind;
    update.cfi_is_call = packet.cfi_is_call;
    update.cfi_is_ret = packet.cfi_is_ret;
    update.cfi_is_rvc = packet.cfi_is_rvc;
    update.cfi_target = packet.cfi_target;
    update.mispredict = packet.mispredict;
    update.false_hit = packet.false_hit;
    update.pred = packet.pred;
  endfunction

  // Drive on every falling edge
  always @(negedge clk) begin
    if (running) drive_cycle();
  end
