// TAGE-SC testbench: traffic, model calls and checks

  // Knobs

  int unsigned issue_percent = 100;
  int unsigned advance_percent = 100;
  int unsigned stall_permille = 0;
  int unsigned replace_permille = 0;
  int unsigned mispredict_permille = 0;
  int unsigned commit_min = 2;
  int unsigned commit_max = 12;
  int unsigned commit_hold_permille = 0;
  int unsigned commit_hold_max = 100;
  int unsigned cfg_toggle_permille = 0;
  int unsigned base_random_percent = 0;
  bit          traffic_on = 1'b0;
  bit          issue_on = 1'b1;

  // Blocks by id, and the real path by sequence number

  block_t          blocks[int unsigned];
  block_t          real_by_seq[longint unsigned];
  int unsigned     next_id = 1;
  longint unsigned issue_seq;
  longint unsigned generated;
  longint unsigned commit_seq;
  tb_history       real_hist;
  int unsigned     real_site;

  // One block repeated on the real path with random outcomes
  bit              hot_on;
  block_t          hot;

  // Wrong path after a mispredicted block, and the restart that ends it
  bit              redirect_armed;
  longint unsigned redirect_cycle;
  tb_history       wrong_hist;
  int unsigned     wrong_site;

  // Probe lookups, never trained
  block_t          probe_queue[$];
  block_t          recent[$];

  // Pipeline mirror
  bit              s1_full;
  int unsigned     s1_id;
  bit              s2_full;
  int unsigned     stall_left;

  // Commit queue
  typedef struct {
    int unsigned     id;
    longint unsigned ready;
  } commit_t;
  commit_t         commit_queue[$];
  longint unsigned commit_last_ready;
  int unsigned     commit_hold_left;
  int unsigned     s0_id_now;
  int unsigned     train_meta_cycle;
  int unsigned     packet_run;

  // Base directions: two-bit counters per block start and slot
  logic [1:0]      base_ctr[vaddr_t][2];

  // Expected s3 result for the current cycle
  bit              expect_valid;
  int unsigned     expect_id;
  logic [1:0]      expect_taken;
  logic [31:0]     expect_tage_meta;
  logic [47:0]     expect_sc_meta;

  // Cover counters of the testbench
  int unsigned     cover_compared;
  int unsigned     cover_restores;
  int unsigned     cover_restore_replace;
  int unsigned     cover_wrong_s3;
  int unsigned     cover_relookups;
  int unsigned     cover_stalls;
  int unsigned     cover_cfg_toggles;
  int unsigned     cover_cfg_busy;
  int unsigned     cover_packets;
  int unsigned     cover_longest_run;
  int unsigned     cover_probes;
  int unsigned     cover_boundary;
  int unsigned     cover_boundary_alloc;

  // ---------------------------------------------------------------------------
  // Model step and comparison, at every clock edge
  // ---------------------------------------------------------------------------

  function automatic string meta_text(logic [31:0] tage_meta, logic [47:0] sc_meta);
    string text;
    text = "";
    for (int k = 0; k < 2; k++) begin
      logic [15:0] b;
      b = tage_meta[16*k+:16];
      text = {
        text,
        $sformatf(
            " slot%0d useful %0d %0d %0d %0d hit %b provider %0d ctr %0d alt %b tage %b sc %0d %0d %0d %0d;",
            k,
            b[9:8],
            b[11:10],
            b[13:12],
            b[15:14],
            b[7],
            b[6:5],
            $signed(b[4:2]),
            b[1],
            b[0],
            $signed(sc_meta[24*k+0+:6]),
            $signed(sc_meta[24*k+6+:6]),
            $signed(sc_meta[24*k+12+:6]),
            $signed(sc_meta[24*k+18+:6])
        )
      };
    end
    return text;
  endfunction

  task automatic check_s3();
    block_t b;
    b = blocks[expect_id];
    cover_compared++;
    if (s3_taken !== expect_taken || s3_tage_meta !== expect_tage_meta ||
        s3_sc_meta !== expect_sc_meta) begin
      fail($sformatf(
           "s3 of block %0d (pc %h, looked up in cycle %0d, %s): taken %b expected %b\n  seen    %s\n  expected%s\n  model: %s",
           expect_id,
           b.pc,
           b.lookup_cycle,
           b.probe ? "probe" : b.real_path ? "real path" : "wrong path",
           s3_taken,
           expect_taken,
           meta_text(s3_tage_meta, s3_sc_meta),
           meta_text(expect_tage_meta, expect_sc_meta),
           lvf_tage_ref_last()
           ));
    end
    if (!b.real_path) blocks.delete(expect_id);
  endtask

  // A block reaches s3 in the next cycle: keep its meta and queue its packet
  function automatic void s3_arrival(int unsigned id, logic [31:0] tage_meta,
                                     logic [47:0] sc_meta);
    block_t          b;
    longint unsigned ready;
    b = blocks[id];
    b.tage_meta = tage_meta;
    b.sc_meta = sc_meta;
    blocks[id] = b;
    if (!b.real_path) begin
      if (!b.probe) cover_wrong_s3++;
      return;
    end
    if (b.seq != commit_seq) begin
      fail($sformatf("testbench: real block %0d reached s3, expected %0d next", b.seq, commit_seq));
    end
    commit_seq = b.seq + 1;
    ready = cycle + 1 + rng.range(commit_min, commit_max);
    if (ready < commit_last_ready) ready = commit_last_ready;
    commit_last_ready = ready;
    commit_queue.push_back('{id: id, ready: ready});
  endfunction

  always @(posedge clk) begin
    int     out_valid;
    int     out_id;
    int     out_taken;
    int     out_tage_meta;
    longint out_sc_meta;
    if (expect_valid) check_s3();
    lvf_tage_ref_cycle(int'(rst_n), int'(init_valid), int'(init_row), int'(cfg_tage), int'(cfg_sc),
                       int'(s0_valid), int'(s0_id_now), longint'(s0_pc), s0_hist,
                       int'(s1_advance), int'(s1_base_taken), int'(train_valid),
                       longint'(train_pc), train_hist, int'(train_br_valid),
                       int'(train_br_taken), int'(train_tage_meta), longint'(train_sc_meta),
                       int'(train_meta_cycle), out_valid, out_id, out_taken, out_tage_meta,
                       out_sc_meta);
    if (lvf_tage_ref_errors() != 0) begin
      fail($sformatf("model: %s", lvf_tage_ref_message()));
      $fatal(1, "testbench stimulus broke a rule of the unit");
    end
    expect_valid = out_valid != 0;
    expect_id = out_id;
    expect_taken = 2'(out_taken);
    expect_tage_meta = 32'(out_tage_meta);
    expect_sc_meta = 48'(out_sc_meta);
    if (expect_valid) s3_arrival(expect_id, expect_tage_meta, expect_sc_meta);
    cycle++;
  end

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------

  function automatic void idle_inputs();
    s0_valid = 1'b0;
    s0_id_now = 0;
    s1_advance = 1'b0;
    train_valid = 1'b0;
  endfunction

  // Fill a new real-path block when the path reaches past the generated ones
  function automatic block_t real_block(longint unsigned seq);
    block_t b;
    if (seq < generated) return real_by_seq[seq];
    b = '{default: 0};
    if (hot_on) begin
      b = hot;
      b.br_taken = 2'(rng.below(4));
      if (b.br_taken[0]) b.br_valid[1] = 1'b0;
      b.br_taken &= b.br_valid;
    end else begin
      real_site = prog.run(real_site, real_hist, 1'b1, b);
    end
    b.real_path = 1'b1;
    b.seq = generated;
    real_by_seq[generated] = b;
    generated++;
    return b;
  endfunction

  function automatic block_t wrong_block();
    block_t b;
    b = '{default: 0};
    wrong_site = prog.run(wrong_site, wrong_hist, 1'b0, b);
    return b;
  endfunction

  function automatic void issue(block_t b);
    b.id = next_id++;
    b.lookup_cycle = cycle;
    blocks[b.id] = b;
    s0_valid = 1'b1;
    s0_id_now = b.id;
    s0_pc = b.pc;
    s0_hist = b.hist;
    s1_full = 1'b1;
    s1_id = b.id;
  endfunction

  function automatic logic [1:0] base_of(block_t b);
    logic [1:0] base;
    if (b.base_fixed) return b.base;
    if (!base_ctr.exists(b.pc)) begin
      base_ctr[b.pc][0] = 2'd2;
      base_ctr[b.pc][1] = 2'd2;
    end
    for (int k = 0; k < 2; k++) base[k] = base_ctr[b.pc][k][1];
    if (rng.chance(base_random_percent)) base = 2'(rng.below(4));
    return base;
  endfunction

  function automatic void drive_packet(block_t b);
    train_valid = 1'b1;
    train_pc = b.pc;
    train_hist = b.hist;
    train_br_valid = b.br_valid;
    train_br_taken = b.br_taken;
    train_tage_meta = b.tage_meta;
    train_sc_meta = b.sc_meta;
    train_meta_cycle = b.lookup_cycle;
    cover_packets++;
  endfunction

  // Commit side: one packet per cycle at most
  function automatic void drive_commit();
    block_t b;
    if (commit_hold_left > 0) begin
      commit_hold_left--;
      packet_run = 0;
      return;
    end
    if (rng.permille(commit_hold_permille)) commit_hold_left = rng.range(1, commit_hold_max);
    if (commit_queue.size() == 0 || commit_queue[0].ready > cycle) begin
      packet_run = 0;
      return;
    end
    b = blocks[commit_queue[0].id];
    commit_queue.pop_front();
    drive_packet(b);
    packet_run++;
    if (packet_run > cover_longest_run) cover_longest_run = packet_run;

    // Base counters train with the resolved directions
    for (int k = 0; k < 2; k++) begin
      if (b.br_valid[k]) base_ctr[b.pc][k] = ctr_step(base_ctr[b.pc][k], b.br_taken[k]);
    end
    blocks.delete(b.id);
    real_by_seq.delete(b.seq);
    recent.push_back(b);
    if (recent.size() > RECENT_BLOCKS) void'(recent.pop_front());
  endfunction

  // One cycle of lookups, advances, enable changes and packets
  function automatic void drive();
    bit     advance;
    bit     was_full;
    block_t held;
    idle_inputs();

    // Enables
    if (rng.permille(cfg_toggle_permille)) begin
      logic [1:0] next;
      next = 2'(rng.below(4));
      if (next != {cfg_tage, cfg_sc}) begin
        cover_cfg_toggles++;
        if (s2_full) cover_cfg_busy++;
      end
      {cfg_tage, cfg_sc} = next;
    end

    // s1 to s2
    if (stall_left > 0) stall_left--;
    else if (rng.permille(stall_permille)) begin
      stall_left = rng.range(1, STALL_MAX);
      cover_stalls++;
    end
    was_full = s1_full;
    advance = s1_full && stall_left == 0 && rng.chance(advance_percent);
    s2_full = advance;
    if (advance) begin
      block_t b;
      b = blocks[s1_id];
      b.base = base_of(b);
      blocks[s1_id] = b;
      s1_advance = 1'b1;
      s1_base_taken = b.base;
      s1_full = 1'b0;
    end

    // s0: restart, probe, wrong path, real path or a repeated lookup
    if (redirect_armed && cycle >= redirect_cycle) begin
      if (was_full && !advance) begin
        cover_restore_replace++;
        blocks.delete(s1_id);
      end
      issue(real_block(issue_seq));
      issue_seq++;
      redirect_armed = 1'b0;
      cover_restores++;
    end else if ((!was_full || advance) && rng.chance(issue_percent)) begin
      if (probe_queue.size() > 0) begin
        block_t b;
        b = probe_queue.pop_front();
        b.real_path = 1'b0;
        b.probe = 1'b1;
        issue(b);
        cover_probes++;
      end else if (redirect_armed) begin
        issue(wrong_block());
      end else if (issue_on) begin
        if (issue_seq == generated && generated > 0 && rng.permille(mispredict_permille)) begin
          wrong_hist = real_hist.copy();
          wrong_hist.flip_youngest();
          wrong_site = prog.group_first + rng.below(prog.group_size);
          redirect_armed = 1'b1;
          redirect_cycle = cycle + rng.range(1, 12);
          issue(wrong_block());
        end else begin
          issue(real_block(issue_seq));
          issue_seq++;
        end
      end
    end else if (was_full && !advance && rng.permille(replace_permille)) begin
      held = blocks[s1_id];
      blocks.delete(s1_id);
      cover_relookups++;
      if (held.real_path) issue(real_block(held.seq));
      else if (held.probe) issue(held);
      else issue(wrong_block());
    end

    drive_commit();
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      #1;
      if (traffic_on) drive();
    end
  end

  // ---------------------------------------------------------------------------
  // Reset, walk, program changes, drain and probe
  // ---------------------------------------------------------------------------

  task automatic run_cycles(int unsigned count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  // Drop every block in flight and restart the real path after the last one
  function automatic void forget_traffic();
    blocks.delete();
    real_by_seq.delete();
    commit_queue.delete();
    probe_queue.delete();
    issue_seq = generated;
    commit_seq = generated;
    commit_last_ready = 0;
    commit_hold_left = 0;
    redirect_armed = 1'b0;
    s1_full = 1'b0;
    s2_full = 1'b0;
    stall_left = 0;
    packet_run = 0;
  endfunction

  // Reset for a number of cycles, with random lookups and packets offered
  // while rst_n is low, then wait gap cycles and walk the arrays, in a
  // random row order ending at last_row when shuffled. A second reset can cut
  // the first walk after interrupt_row rows, and the walk then starts again.
  task automatic reset_and_walk(int unsigned cycles, int unsigned gap, bit junk,
                                bit shuffled = 1'b0, int unsigned interrupt_row = WALK_ROWS,
                                int unsigned last_row = WALK_ROWS - 1);
    int unsigned rows[$];
    traffic_on = 1'b0;
    #0;
    for (int unsigned pass = 0; pass < 2; pass++) begin
      rst_n = 1'b0;
      init_valid = 1'b0;
      idle_inputs();
      for (int unsigned i = 0; i < cycles; i++) begin
        if (junk) begin
          s0_valid = rng.chance(50);
          s0_pc = vaddr_t'(rng.next());
          s0_hist = hist_state_t'({rng.next(), rng.next()});
          s1_advance = rng.chance(50);
          s1_base_taken = 2'(rng.below(4));
          train_valid = rng.chance(50);
          train_pc = vaddr_t'(rng.next());
          train_hist = hist_state_t'({rng.next(), rng.next()});
          train_br_valid = 2'(rng.below(4));
          train_br_taken = 2'(rng.below(4));
          train_tage_meta = 32'(rng.next());
          train_sc_meta = 48'(rng.next());
        end
        run_cycles(1);
      end
      rst_n = 1'b1;
      idle_inputs();
      forget_traffic();
      run_cycles(gap);
      rows.delete();
      for (int unsigned row = 0; row < WALK_ROWS; row++) rows.push_back(row);
      if (shuffled) begin
        for (int i = WALK_ROWS - 1; i > 0; i--) begin
          int unsigned other;
          int unsigned swap;
          other = rng.below(i + 1);
          swap = rows[i];
          rows[i] = rows[other];
          rows[other] = swap;
        end
        for (int unsigned i = 0; i < WALK_ROWS; i++) begin
          if (rows[i] == last_row) begin
            rows[i] = rows[WALK_ROWS-1];
            rows[WALK_ROWS-1] = last_row;
          end
        end
      end
      for (int unsigned i = 0; i < WALK_ROWS; i++) begin
        if (pass == 0 && i == interrupt_row) break;
        init_valid = 1'b1;
        init_row = INIT_ROW_W'(rows[i]);
        run_cycles(1);
      end
      init_valid = 1'b0;
      init_row = '0;
      if (pass == 0 && interrupt_row >= WALK_ROWS) break;
    end
  endtask

  // Move the real path to a new group of sites
  function automatic void switch_program(int unsigned count, mix_t mix,
                                         int unsigned jump_percent = 10);
    int unsigned first;
    first = prog.sites.size();
    prog.add_sites(count, mix, jump_percent);
    real_site = first;
  endfunction

  // Stop new lookups and wait until every packet has been sent
  task automatic drain();
    int unsigned waited;
    issue_on = 1'b0;
    waited = 0;
    while ((commit_queue.size() > 0 || s1_full || s2_full || expect_valid || redirect_armed ||
            issue_seq != commit_seq) && waited < 20000) begin
      if (redirect_armed) redirect_cycle = cycle;
      run_cycles(1);
      waited++;
    end
    if (waited >= 20000) fail("traffic did not drain within 20,000 cycles");
    issue_on = 1'b1;
  endtask

  // Look up the most recently trained blocks again once every write has landed
  task automatic probe_recent();
    int unsigned waited;
    int unsigned compared_before;
    drain();
    run_cycles(3);
    compared_before = cover_compared;
    probe_queue = recent;
    issue_on = 1'b0;
    waited = 0;
    while ((probe_queue.size() > 0 || s1_full || s2_full || expect_valid) && waited < 20000) begin
      run_cycles(1);
      waited++;
    end
    issue_on = 1'b1;
    $display("%s: probe of %0d recently trained blocks, %0d results compared", test_name,
               recent.size(), cover_compared - compared_before);
    if (cover_compared - compared_before < recent.size()) fail("probe lookups did not all reach s3");
  endtask
