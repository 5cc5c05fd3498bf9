// Memory-side tests

  function automatic void require(string name, int unsigned count, int unsigned minimum);
    if (count < minimum) env.fail($sformatf("scenario %s reached %0d times, at least %0d needed", name, count, minimum));
    else $display("%s: scenario %s reached %0d times", test_name, name, count);
  endfunction

  task automatic issue(vaddr_t vaddr, bit fast = 1'b0);
    issue_q.push_back(vaddr);
    fast_q.push_back(fast);
  endtask

  task automatic wait_issued();
    int unsigned waited;
    waited = 0;
    while (issue_q.size() > 0 || req_live) begin
      step();
      waited++;
      if (waited > DRAIN_LIMIT) begin
        env.fail("requests not accepted");
        break;
      end
    end
  endtask

  task automatic set_context(fetch_ctx_t ctx);
    drain();
    redirect(ctx);
    step(2);
  endtask

  // Fetch every line of a range once so later windows hit
  task automatic warm(vaddr_t base, int unsigned lines);
    for (int line = 0; line < lines; line++) issue(base + vaddr_t'(line * LINE_BYTES));
    drain();
  endtask

  // Sequential windows in machine mode
  task automatic test_smoke();
    issue_gap_percent = 0;
    for (int block = 0; block < 48; block++) issue(vaddr_t'(CODE_PA) + vaddr_t'(block * 32 + 6));
    drain();
    for (int block = 0; block < 48; block++) issue(vaddr_t'(CODE_PA) + vaddr_t'(block * 32 + 6));
    drain();
  endtask

  // Windows at every even vaddr[5:0] over resident lines answer in two cycles without an AXI read
  task automatic hit_sweep(vaddr_t base);
    int unsigned reads_before;
    warm(base, 5);
    issue_gap_percent  = 0;
    resp_ready_percent = 100;
    reads_before = ar_total;
    for (int line = 0; line < 4; line++) begin
      for (int offset = 0; offset < LINE_BYTES; offset += 2) begin
        issue(base + vaddr_t'(line * LINE_BYTES + offset), 1'b1);
      end
    end
    drain();
    if (ar_total != reads_before)
      env.fail($sformatf("hit sweep at %h made %0d AXI reads", base, ar_total - reads_before));
    issue_gap_percent = 20;
  endtask

  task automatic test_hit_offsets();
    hit_sweep(vaddr_t'(CODE_PA) + vaddr_t'(16'h1FC0));
    set_context(space_ctx(PRIV_U, 0));
    hit_sweep(CODE_VA + vaddr_t'(12'hF40));
    set_context(space_ctx(PRIV_S, 1));
    hit_sweep(MEGA_VA + vaddr_t'(20'h4_0F40));
  endtask

  // One read per cold line, merged requests share it, and four MSHRs stay busy
  task automatic test_miss_merge();
    int unsigned reads_before;
    vaddr_t base;
    base = vaddr_t'(CODE_PA) + vaddr_t'(16'h2000);
    issue_gap_percent = 0;

    reads_before = ar_total;
    issue(base + vaddr_t'(4));
    drain();
    if (ar_total - reads_before != 1) env.fail($sformatf("single miss made %0d reads", ar_total - reads_before));

    reads_before = ar_total;
    issue(base + vaddr_t'(64 + 2));
    issue(base + vaddr_t'(64 + 20));
    issue(base + vaddr_t'(64 + 28));
    drain();
    if (ar_total - reads_before != 1) env.fail($sformatf("three windows on one line made %0d reads", ar_total - reads_before));

    reads_before = ar_total;
    issue(base + vaddr_t'(128 + 40));
    drain();
    if (ar_total - reads_before != 2) env.fail($sformatf("window over two cold lines made %0d reads", ar_total - reads_before));

    env.read_latency_min = 80;
    env.read_latency_max = 160;
    reads_before = ar_total;
    for (int line = 0; line < 10; line++) issue(base + vaddr_t'(16'h400 + line * 128 + 10));
    for (int line = 0; line < 10; line++) issue(base + vaddr_t'(16'h400 + line * 128 + 20));
    drain();
    if (ar_total - reads_before != 10) env.fail($sformatf("ten cold lines, each fetched twice, made %0d reads", ar_total - reads_before));

    reads_before = ar_total;
    for (int line = 0; line < 6; line++) issue(base + vaddr_t'(16'h1000 + line * 64 + 62));
    drain();
    if (ar_total - reads_before != 7) env.fail($sformatf("six crossing windows over seven cold lines made %0d reads", ar_total - reads_before));
    env.read_latency_min = 4;
    env.read_latency_max = 40;
  endtask

  // Random traffic across contexts, kills, errors and backpressure
  task automatic random_traffic(int unsigned blocks, bit with_kills, bit with_context, bit with_errors);
    fetch_ctx_t ctx;
    int unsigned sent;
    if (with_errors) begin
      for (int index = 0; index < 12; index++) begin
        env.world.set_line_error(CODE_PA + paddr_t'(env.rng.below(8 * 64) * 64), env.rng.chance(50) ? 2'b10 : 2'b11,
                                 env.rng.below(2));
      end
    end
    ctx  = machine_ctx();
    sent = 0;
    while (sent < blocks) begin
      if (issue_q.size() < 4) begin
        issue(random_address(ctx));
        sent++;
      end
      if (with_kills && env.rng.chance(3) && pending.size() > 0) begin
        kill_at(env.rng.chance(30), pending[env.rng.below(pending.size())].ptr);
      end
      if (with_context && env.rng.chance(1)) begin
        int space;
        space = env.rng.below(4);
        ctx = space_ctx(priv_e'(env.rng.chance(50) ? PRIV_U : PRIV_S), space);
        if (space == 3 || env.rng.chance(20)) ctx = pmp_open(machine_ctx());
        issue_q.delete();
        fast_q.delete();
        redirect(ctx);
      end
      if (env.rng.chance(2)) resp_ready_percent = env.rng.chance(50) ? 100 : env.rng.range(20, 90);
      step();
    end
    resp_ready_percent = 100;
  endtask

  task automatic test_random();
    env.spurious_percent = 1;
    random_traffic(8000, 1'b1, 1'b1, 1'b1);
  endtask

  task automatic test_kill();
    env.read_latency_min = 10;
    env.read_latency_max = 90;
    issue_gap_percent    = 0;
    random_traffic(1500, 1'b1, 1'b0, 1'b0);
    set_context(space_ctx(PRIV_S, 0));
    random_traffic(1500, 1'b1, 1'b0, 1'b0);
  endtask

  task automatic test_backpressure();
    resp_ready_percent = 30;
    issue_gap_percent  = 0;
    for (int block = 0; block < 600; block++) begin
      issue(random_address(machine_ctx()));
      if (issue_q.size() > 8) wait_issued();
      if (env.rng.chance(5)) resp_ready_percent = env.rng.range(5, 60);
    end
    drain();
    resp_ready_percent = 100;
  endtask

  // Fills in flight at a fence.i must not install, and later fetches see the new code
  task automatic test_fence_i();
    vaddr_t base;
    sfence_t no_sfence;
    no_sfence = '0;
    for (int round = 0; round < 6; round++) begin
      int unsigned reads_before;
      base = vaddr_t'(CODE_PA) + vaddr_t'(32'h10000 + round * 32'h800);
      warm(base, 16);
      env.read_latency_min = 30;
      env.read_latency_max = 80;
      for (int line = 16; line < 24; line++) issue(base + vaddr_t'(line * LINE_BYTES + 2 * env.rng.below(32)));
      step(env.rng.range(5, 40));

      // Rewrite the code in L2, then fence.i
      for (int line = 0; line < 24; line++) env.world.bump_line(paddr_t'(base) + paddr_t'(line * LINE_BYTES));
      issue_q.delete();
      fast_q.delete();
      redirect(machine_ctx(), 1'b1, no_sfence);
      env.read_latency_min = 4;
      env.read_latency_max = 40;

      reads_before = ar_total;
      for (int line = 0; line < 24; line++) issue(base + vaddr_t'(line * LINE_BYTES + 2 * env.rng.below(32)));
      drain();
      if (ar_total - reads_before < 24)
        env.fail($sformatf("fence.i round %0d: %0d reads for 24 invalidated lines", round, ar_total - reads_before));
    end
  endtask

  // Remap a page and return its virtual base
  function automatic void remap(logic [SATP_PPN_W-1:0] root, vaddr_t vaddr, logic global_map);
    logic [PPN_W-1:0] ppn;
    ppn = PPN_W'((48'h0000_C000_0000 >> 12) + env.rng.below(4096));
    env.world.add_leaf(root, global_map, 0, VPN_W'(vaddr >> 12), ppn, 1'b1, global_map ? 1'b0 : 1'b1, 2'd0);
  endfunction

  task automatic sfence_case(fetch_ctx_t ctx, logic addr_valid, logic asid_valid, vaddr_t addr, asid_t asid);
    sfence_t sfence;
    sfence            = '0;
    sfence.valid      = 1'b1;
    sfence.addr_valid = addr_valid;
    sfence.asid_valid = asid_valid;
    sfence.addr       = pc_to_port(addr);
    sfence.asid       = asid;
    redirect(ctx, 1'b0, sfence);
  endtask

  task automatic test_sfence();
    fetch_ctx_t ctx_user;
    fetch_ctx_t ctx_super;
    int unsigned walks_before;
    ctx_user  = space_ctx(PRIV_U, 0);
    ctx_super = space_ctx(PRIV_S, 0);

    // By address: the remapped page is walked again
    set_context(ctx_user);
    warm(CODE_VA, 64);
    remap(ROOT_A, CODE_VA + vaddr_t'(4096), 1'b0);
    sfence_case(ctx_user, 1'b1, 1'b0, CODE_VA + vaddr_t'(4096 + 8), '0);
    warm(CODE_VA, 64);

    // By ASID: every non-global page of the space, while global pages survive
    set_context(ctx_super);
    warm(GLOBAL_VA, 8);
    set_context(ctx_user);
    remap(ROOT_A, CODE_VA, 1'b0);
    remap(ROOT_A, CODE_VA + vaddr_t'(2 * 4096), 1'b0);
    drain();
    sfence_case(ctx_super, 1'b0, 1'b1, '0, ASID_A);
    walks_before = env.walk_count;
    warm(GLOBAL_VA, 8);
    if (env.walk_count != walks_before)
      env.fail($sformatf("sfence.vma by ASID dropped a global entry (%0d walks)", env.walk_count - walks_before));
    set_context(ctx_user);
    warm(CODE_VA, 128);

    // By ASID of another space: space A keeps its entries
    sfence_case(ctx_user, 1'b0, 1'b1, '0, ASID_C);
    walks_before = env.walk_count;
    warm(CODE_VA, 128);
    if (env.walk_count != walks_before)
      env.fail($sformatf("sfence.vma of ASID %h removed entries of ASID %h", ASID_C, ASID_A));

    // By address and ASID, and by address on a global page
    remap(ROOT_A, CODE_VA + vaddr_t'(3 * 4096), 1'b0);
    sfence_case(ctx_user, 1'b1, 1'b1, CODE_VA + vaddr_t'(3 * 4096), ASID_A);
    warm(CODE_VA + vaddr_t'(3 * 4096), 8);
    set_context(ctx_super);
    remap('0, GLOBAL_VA, 1'b1);
    sfence_case(ctx_super, 1'b1, 1'b0, GLOBAL_VA + vaddr_t'(100), '0);
    warm(GLOBAL_VA, 8);

    // Inside a superpage
    warm(GIGA_VA + vaddr_t'(32'h1234_5000), 4);
    env.world.add_leaf(ROOT_A, 1'b0, 2, VPN_W'(GIGA_VA >> 12), PPN_W'((GIGA_PA >> 12) + (1 << 18)), 1'b1, 1'b0, 2'd0);
    sfence_case(ctx_super, 1'b1, 1'b0, GIGA_VA + vaddr_t'(32'h0800_0000), '0);
    warm(GIGA_VA + vaddr_t'(32'h1234_5000), 4);

    // All
    set_context(ctx_user);
    warm(CODE_VA, 32);
    remap(ROOT_A, CODE_VA, 1'b0);
    remap(ROOT_C, CODE_VA, 1'b0);
    sfence_case(ctx_user, 1'b0, 1'b0, '0, '0);
    warm(CODE_VA, 32);
    set_context(space_ctx(PRIV_U, 2));
    warm(CODE_VA, 32);

    // Walks in flight at the sfence.vma are dropped and walked again
    for (int round = 0; round < 8; round++) begin
      vaddr_t page;
      page = CODE_VA + vaddr_t'(env.rng.below(6) * 4096);
      set_context(ctx_user);
      sfence_case(ctx_user, 1'b0, 1'b0, '0, '0);
      env.walk_latency_min = 20;
      env.walk_latency_max = 60;
      walks_before = env.walk_count;
      issue(page + vaddr_t'(2 * env.rng.below(2048)));
      while (env.walk_count == walks_before) step();
      step(env.rng.range(1, 15));
      remap(ROOT_A, page, 1'b0);
      sfence_case(ctx_user, env.rng.chance(50), 1'b1, page, ASID_A);
      env.walk_latency_min = 2;
      env.walk_latency_max = 30;
      warm(page, 4);
    end

    // A walker response in the sfence.vma cycle is dropped
    for (int round = 0; round < 4; round++) begin
      vaddr_t page;
      page = CODE_VA + vaddr_t'(env.rng.below(6) * 4096);
      set_context(ctx_user);
      sfence_case(ctx_user, 1'b0, 1'b0, '0, '0);
      env.walk_hold        = 1'b1;
      env.walk_latency_min = 1;
      env.walk_latency_max = 2;
      walks_before  = env.walk_count;
      issue(page + vaddr_t'(2 * env.rng.below(2048)));
      while (env.walk_count == walks_before) step();
      step(3);
      remap(ROOT_A, page, 1'b0);

      // Release the held response so that it arrives in the redirect cycle
      env.walk_hold = 1'b0;
      step();
      sfence_case(ctx_user, 1'b1, 1'b0, page, '0);
      env.walk_latency_min = 2;
      env.walk_latency_max = 30;
      warm(page, 4);
    end
  endtask

  // Page faults, walker access faults and AXI errors, on either line of a window
  task automatic test_faults();
    fetch_ctx_t ctx;
    env.world.set_line_error(paddr_t'(CODE_PA) + paddr_t'(16'h5000), 2'b10, 0);
    env.world.set_line_error(paddr_t'(CODE_PA) + paddr_t'(16'h5080), 2'b11, 1);
    env.world.set_line_error(paddr_t'(CODE_PA) + paddr_t'(16'h50C0), 2'b10, 1);
    for (int pass = 0; pass < 2; pass++) begin
      for (int offset = 0; offset < 256; offset += 6) issue(vaddr_t'(CODE_PA) + vaddr_t'(16'h4FC0 + offset));
      drain();
    end
    for (int space = 0; space < 3; space++) begin
      for (int priv = 0; priv < 2; priv++) begin
        ctx = space_ctx(priv ? PRIV_S : PRIV_U, space);
        set_context(ctx);
        for (int page = 0; page < CODE_PAGES; page++) begin
          issue(CODE_VA + vaddr_t'(page * 4096 + 2 * env.rng.below(2048)));
          issue(CODE_VA + vaddr_t'(page * 4096 + 4096 - 2 * env.rng.range(1, 16)));
        end
        drain();
      end
    end
  endtask

  // PMP modes, lock and privilege, on either line of a window
  function automatic fetch_ctx_t random_pmp(fetch_ctx_t ctx);
    paddr_t base;
    base = paddr_t'(CODE_PA);
    for (int index = 0; index < PMP_ENTRIES; index++) begin
      int unsigned kind;
      logic [PMP_ADDR_W-1:0] address;
      kind    = env.rng.below(4);
      address = PMP_ADDR_W'((base + paddr_t'(env.rng.below(8 * 4096))) >> 2);
      if (kind == 3) begin
        int unsigned size;
        size    = env.rng.range(4, 12);
        address = (address & ~((PMP_ADDR_W'(1) << size) - 1)) | ((PMP_ADDR_W'(1) << (size - 1)) - 1);
      end
      ctx.pmpcfg[index]  = {env.rng.chance(30), 2'b00, 2'(kind), env.rng.chance(60), 2'b00};
      ctx.pmpaddr[index] = address;
    end
    if (env.rng.chance(50)) begin
      ctx.pmpcfg[15]  = {env.rng.chance(50), 7'h1C};
      ctx.pmpaddr[15] = '1;
    end
    return ctx;
  endfunction

  task automatic test_pmp();
    fetch_ctx_t ctx;

    // Directed: TOR, NA4 and NAPOT edges in supervisor and machine mode
    ctx = machine_ctx();
    ctx.pmpcfg[0]  = 8'h0C;
    ctx.pmpaddr[0] = PMP_ADDR_W'((CODE_PA + 48'h1000) >> 2);
    ctx.pmpcfg[1]  = 8'h88;
    ctx.pmpaddr[1] = PMP_ADDR_W'((CODE_PA + 48'h1040) >> 2);
    ctx.pmpcfg[2]  = 8'h94;
    ctx.pmpaddr[2] = PMP_ADDR_W'((CODE_PA + 48'h1100) >> 2);
    ctx.pmpcfg[3]  = 8'h98;
    ctx.pmpaddr[3] = PMP_ADDR_W'((CODE_PA + 48'h1180) >> 2) | PMP_ADDR_W'(15);
    ctx.pmpcfg[4]  = 8'h18;
    ctx.pmpaddr[4] = PMP_ADDR_W'((CODE_PA + 48'h1200) >> 2) | PMP_ADDR_W'(7);
    ctx.pmpcfg[5]  = 8'h1C;
    ctx.pmpaddr[5] = PMP_ADDR_W'((CODE_PA) >> 2) | PMP_ADDR_W'(16'h7FF);
    for (int priv = 0; priv < 3; priv++) begin
      ctx.priv = (priv == 0) ? PRIV_M : (priv == 1) ? PRIV_S : PRIV_U;
      set_context(ctx);
      for (int offset = 0; offset < 16'h300; offset += 10) issue(vaddr_t'(CODE_PA) + vaddr_t'(16'h0F80 + offset));
      drain();
    end

    // Random configurations, windows near the region edges
    for (int round = 0; round < 40; round++) begin
      ctx      = random_pmp(machine_ctx());
      ctx.priv = (round % 3 == 0) ? PRIV_M : (round % 3 == 1) ? PRIV_S : PRIV_U;
      set_context(ctx);
      for (int block = 0; block < 40; block++) issue(random_offset(vaddr_t'(CODE_PA), 8 * 4096));
      drain();
    end

    // Translated fetches: the checker sees the physical line
    ctx = random_pmp(space_ctx(PRIV_U, 0));
    set_context(ctx);
    for (int block = 0; block < 200; block++) issue(random_address(ctx));
    drain();
  endtask

  // Addresses outside the mode's canonical range
  task automatic test_noncanonical();
    fetch_ctx_t ctx;
    for (int offset = 0; offset < 128; offset += 2) issue(50'h0_FFFF_FFFF_FF80 + vaddr_t'(offset));
    issue(50'h1_0000_0000_1000);
    issue(50'h3_FFFF_FFFF_FFF0);
    drain();

    // Windows resolved by their exception alone answer in two cycles
    issue_gap_percent  = 0;
    resp_ready_percent = 100;
    for (int block = 0; block < 40; block++) begin
      issue({2'(env.rng.range(1, 3)), 48'(env.rng.next() & 48'hFFFF_FFFF_FFFE)}, 1'b1);
    end
    drain();
    issue_gap_percent = 20;
    for (int pass = 0; pass < 4; pass++) begin
      int space;
      space = pass % 2;
      ctx = space_ctx((pass < 2) ? PRIV_S : PRIV_U, space);
      set_context(ctx);
      for (int offset = 0; offset < 256; offset += 2) begin
        issue(((space == 0) ? TOP39_VA : TOP48_VA) + vaddr_t'(12'hF00 + offset));
      end
      for (int offset = 0; offset < 128; offset += 14) begin
        issue(((space == 0) ? NEG39_VA : NEG48_VA) + vaddr_t'(offset));
        issue(((space == 0) ? 50'h0_0040_0000_0000 : 50'h0_8000_0000_0000) + vaddr_t'(offset));
        issue(((space == 0) ? 50'h3_FFBF_FFFF_F000 : 50'h3_7FFF_FFFF_F000) + vaddr_t'(offset));
      end
      drain();
    end
  endtask

  // Reset in mid-traffic, with stale L2 beats and walker responses after it
  task automatic test_reset();
    env.stale_after_reset = 1'b1;
    for (int round = 0; round < 6; round++) begin
      fetch_ctx_t ctx;
      ctx = (round % 2 == 0) ? machine_ctx() : space_ctx(PRIV_U, 0);
      if (round % 2 == 1) set_context(ctx);
      env.read_latency_min = 10;
      env.read_latency_max = 60;
      for (int block = 0; block < 30; block++) issue(random_address(ctx));
      step(env.rng.range(10, 80));
      do_reset(env.rng.range(1, 6));
      if (init_done) env.fail("init_done high during reset");

      // Access in the first cycle after reset
      issue_gap_percent = 0;
      issue(random_address(machine_ctx()));
      issue(random_address(machine_ctx()));
      step();
      issue_gap_percent = 20;
      wait_init();
      drain();
    end
    env.stale_after_reset = 1'b0;
    env.read_latency_min  = 4;
    env.read_latency_max  = 40;
  endtask

  // Entries of one page in Sv39 and in Sv48 are separate, so switching modes back and forth walks each once
  task automatic test_itlb_modes();
    fetch_ctx_t ctx_sv39 [2];
    fetch_ctx_t ctx_sv48 [2];
    vaddr_t     base [2];
    int unsigned walks_before;

    // Add an Sv48 space with the ASID of space A
    env.world.add_space(ROOT_A48, ASID_A, SATP_SV48);
    for (int page = 0; page < 4; page++) begin
      env.world.add_leaf(ROOT_A48, 1'b0, 0, VPN_W'((CODE_VA >> 12) + page),
                         PPN_W'((CODE_C_PA >> 12) + 16 + page), 1'b1, 1'b1, 2'd0);
    end

    // Pick global pages, then pages of one ASID
    ctx_sv39[0] = space_ctx(PRIV_S, 0);
    ctx_sv48[0] = space_ctx(PRIV_S, 1);
    base[0]     = GLOBAL_VA;
    ctx_sv39[1] = space_ctx(PRIV_U, 0);
    ctx_sv48[1] = ctx_sv39[1];
    ctx_sv48[1].satp_mode = SATP_SV48;
    ctx_sv48[1].satp_ppn  = ROOT_A48;
    base[1]     = CODE_VA;

    for (int kind = 0; kind < 2; kind++) begin
      int unsigned lines;
      lines = (kind == 0) ? 2 * 64 : 4 * 64;
      $display("%s: %s pages at %h", test_name, (kind == 0) ? "global" : "ASID", base[kind]);

      // Start from an empty ITLB and fill both modes
      set_context(ctx_sv39[kind]);
      sfence_case(ctx_sv39[kind], 1'b0, 1'b0, '0, '0);
      warm(base[kind], lines);
      set_context(ctx_sv48[kind]);
      warm(base[kind], lines);

      // Switch back and forth, expecting hits alone
      for (int round = 0; round < 4; round++) begin
        fetch_ctx_t ctx;
        ctx = (round % 2 == 0) ? ctx_sv39[kind] : ctx_sv48[kind];
        set_context(ctx);
        walks_before = env.walk_count;
        warm(base[kind], lines);
        if (env.walk_count != walks_before)
          env.fail($sformatf("%s pages at %h in %s: %0d walks after both modes were filled",
                             (kind == 0) ? "global" : "ASID", base[kind], ctx.satp_mode.name(),
                             env.walk_count - walks_before));
        cover_mode_return++;
      end
    end
  endtask

  // A waiting request is not replayed before its walk or fill is done, so req_ready stays high meanwhile
  task automatic wait_first_event(string what, vaddr_t vaddr, bit on_walk, output longint unsigned event_cycle);
    longint unsigned accepted;
    longint unsigned now;
    int unsigned waited;

    issue(vaddr);
    waited = 0;
    while (!accepted_now) begin
      step();
      waited++;
      if (waited > DRAIN_LIMIT) begin
        env.fail($sformatf("%s at %h: request not accepted", what, vaddr));
        event_cycle = 0;
        return;
      end
    end
    accepted = env.cycle;

    // The values seen now belong to the cycle that the monitor counts next
    step(2);
    forever begin
      now = env.cycle + 1;
      if (on_walk ? ptw_resp_valid : (axi_rvalid && axi_rlast)) break;
      if (!ifu.req_ready)
        env.fail($sformatf("%s at %h: req_ready low %0d cycles after acceptance, before the %s came back", what,
                           vaddr, now - accepted, on_walk ? "walk" : "line"));
      cover_wait_cycles++;
      if (now - accepted > DRAIN_LIMIT) begin
        env.fail($sformatf("%s at %h: no %s after %0d cycles", what, vaddr, on_walk ? "walk response" : "last beat",
                           DRAIN_LIMIT));
        break;
      end
      step();
    end
    event_cycle = now;
  endtask

  task automatic test_fill_wait();
    fetch_ctx_t ctx;
    longint unsigned last_beat;
    longint unsigned walk_back;
    issue_gap_percent  = 0;
    resp_ready_percent = 100;

    // Wait on cold lines in machine mode
    for (int round = 0; round < 12; round++) begin
      vaddr_t vaddr;
      vaddr = vaddr_t'(CODE_PA) + vaddr_t'(32'h3_0000 + round * 32'h240 + 2 * env.rng.below(16));
      env.read_latency_min = 20 + 10 * round;
      env.read_latency_max = env.read_latency_min;
      wait_first_event("cold line", vaddr, 1'b0, last_beat);
      drain();
      if (last_response_cycle < last_beat + 4)
        env.fail($sformatf("cold line at %h answered %0d cycles after its last beat, at least 4 expected", vaddr,
                           last_response_cycle - last_beat));
    end

    // Requests behind the oldest one wait on the same fill and replay right after it
    for (int round = 0; round < 4; round++) begin
      vaddr_t line;
      line = vaddr_t'(CODE_PA) + vaddr_t'(32'h3_8000 + round * 32'h400);
      env.read_latency_min = 60;
      env.read_latency_max = 60;
      response_cycles.delete();
      record_responses = 1'b1;
      for (int block = 0; block < 4; block++) issue(line + vaddr_t'(block * 8));
      drain();
      record_responses = 1'b0;
      if (response_cycles.size() != 4) begin
        env.fail($sformatf("four requests on the cold line at %h got %0d responses", line, response_cycles.size()));
      end else begin
        for (int k = 1; k < 4; k++) begin
          if (response_cycles[k] != response_cycles[k-1] + 1)
            env.fail($sformatf("request %0d on the cold line at %h answered %0d cycles after the one before it, expected 1",
                               k, line, response_cycles[k] - response_cycles[k-1]));
        end
      end
    end
    env.read_latency_min = 4;
    env.read_latency_max = 40;

    // Wait on ITLB misses in user mode
    ctx = space_ctx(PRIV_U, 0);
    set_context(ctx);
    for (int round = 0; round < 6; round++) begin
      sfence_case(ctx, 1'b0, 1'b0, '0, '0);
      step(2);
      env.walk_latency_min = 20 + 10 * round;
      env.walk_latency_max = env.walk_latency_min;
      wait_first_event("ITLB miss", CODE_VA + vaddr_t'(round * 4096 + 2 * env.rng.below(2048)), 1'b1, walk_back);
      drain();
    end
    env.walk_latency_min = 2;
    env.walk_latency_max = 30;
    issue_gap_percent = 20;
  endtask

  // Offer blocks to the prefetcher and wait until it has taken them and the L2 is quiet
  // The block's pointer lies the given number of entries after the last demand request
  task automatic prefetch(vaddr_t vaddr, int unsigned ahead = 20);
    ftq_ptr_t ptr;
    ptr = ptr_before(next_ptr);
    for (int step_index = 0; step_index < ahead; step_index++) ptr = ftq_ptr_inc(ptr);
    pf_q.push_back(vaddr);
    pf_ahead_q.push_back(ptr);
  endtask

  task automatic prefetch_drain();
    int unsigned waited;
    waited = 0;
    while (pf_q.size() > 0 || pf_live || env.cycle - last_axi_activity < 80 || env.walks_busy > 0
           || env.reads_busy > 0 || ptw_req_valid || env.cycle - last_pf_activity < 40) begin
      step();
      waited++;
      if (waited > DRAIN_LIMIT) begin
        env.fail("prefetch blocks not taken");
        break;
      end
    end
    step(20);
  endtask

  // Prefetched lines are read once and then hit; lines repeated in a row and lines
  // already in flight make no second read
  task automatic test_prefetch();
    vaddr_t base;
    int unsigned reads_before;
    int unsigned events_before;
    base = vaddr_t'(CODE_PA) + vaddr_t'(16'h3000);
    issue_gap_percent = 0;

    // The second block of each line crosses into the next one, so the last also prefetches
    // the ninth line
    $display("%s: eight cold lines, two blocks each, the second crossing", test_name);
    reads_before  = ar_total;
    events_before = pf_events;
    for (int line = 0; line < 8; line++) begin
      prefetch(base + vaddr_t'(line * LINE_BYTES));
      prefetch(base + vaddr_t'(line * LINE_BYTES + 32));
    end
    prefetch_drain();
    if (ar_total - reads_before != 9) env.fail($sformatf("eight crossing pairs made %0d reads, expected 9", ar_total - reads_before));
    if (pf_events - events_before != 9) env.fail($sformatf("eight crossing pairs made %0d prefetch events, expected 9", pf_events - events_before));
    for (int line = 0; line < 9; line++) issue(base + vaddr_t'(line * LINE_BYTES + 4), 1'b1);
    drain();
    if (ar_total - reads_before != 9) env.fail("prefetched lines missed on the demand fetch");

    $display("%s: blocks close behind the demand fetch are left to it", test_name);
    reads_before = ar_total;
    for (int line = 0; line < 8; line++) prefetch(base + vaddr_t'(16'h4000 + line * LINE_BYTES), 1 + line);
    prefetch(base + vaddr_t'(16'h4000 + 8 * LINE_BYTES), 9);
    prefetch_drain();
    if (ar_total - reads_before != 1)
      env.fail($sformatf("blocks 1 to 9 entries ahead of the demand fetch made %0d reads, expected 1", ar_total - reads_before));

    // Each block crosses from a line that was not the last one handled, so
    // the prefetcher reads its own line first and then the next one
    $display("%s: crossing blocks in cold lines apart", test_name);
    reads_before  = ar_total;
    events_before = pf_events;
    for (int pair = 0; pair < 4; pair++) prefetch(base + vaddr_t'(16'h7000 + pair * 16'h100 + 32));
    prefetch_drain();
    if (ar_total - reads_before != 8) env.fail($sformatf("four crossing blocks apart made %0d reads, expected 8", ar_total - reads_before));
    if (pf_events - events_before != 8) env.fail($sformatf("four crossing blocks apart made %0d prefetch events, expected 8", pf_events - events_before));
    for (int pair = 0; pair < 4; pair++) begin
      issue(base + vaddr_t'(16'h7000 + pair * 16'h100 + 4), 1'b1);
      issue(base + vaddr_t'(16'h7000 + pair * 16'h100 + LINE_BYTES + 4), 1'b1);
    end
    drain();
    if (ar_total - reads_before != 8) env.fail("lines of crossing blocks missed on the demand fetch");

    $display("%s: prefetch of resident lines", test_name);
    reads_before  = ar_total;
    events_before = pf_events;
    for (int line = 0; line < 8; line++) prefetch(base + vaddr_t'(line * LINE_BYTES + 16));
    prefetch_drain();
    if (ar_total != reads_before || pf_events != events_before)
      env.fail($sformatf("prefetch of resident lines made %0d reads", ar_total - reads_before));

    $display("%s: demand misses and prefetches of the same lines", test_name);
    for (int round = 0; round < 6; round++) begin
      vaddr_t lines;
      lines = base + vaddr_t'(16'h1000 + round * 16'h200);
      env.read_latency_min = 10 + 10 * round;
      env.read_latency_max = 20 + 20 * round;
      reads_before = ar_total;
      for (int line = 0; line < 6; line++) begin
        if (env.rng.chance(50)) begin
          prefetch(lines + vaddr_t'(line * LINE_BYTES));
          issue(lines + vaddr_t'(line * LINE_BYTES + 8));
        end else begin
          issue(lines + vaddr_t'(line * LINE_BYTES + 8));
          prefetch(lines + vaddr_t'(line * LINE_BYTES));
        end
      end
      prefetch_drain();
      drain();
      if (ar_total - reads_before != 6)
        env.fail($sformatf("six lines fetched and prefetched together made %0d reads", ar_total - reads_before));
    end
    env.read_latency_min = 4;
    env.read_latency_max = 40;

    $display("%s: reserve with every MSHR busy", test_name);
    env.read_latency_min = 150;
    env.read_latency_max = 200;
    reads_before  = ar_total;
    events_before = pf_events;
    for (int line = 0; line < 4; line++) issue(base + vaddr_t'(16'h2000 + line * 2 * LINE_BYTES + 2));
    wait_issued();
    while (env.reads_busy < 4) step();
    for (int line = 0; line < 6; line++) prefetch(base + vaddr_t'(16'h2800 + line * LINE_BYTES));
    step(100);
    if (pf_events != events_before) env.fail("prefetch took an MSHR while all four were busy");
    env.read_latency_min = 4;
    env.read_latency_max = 40;
    prefetch_drain();
    drain();
    prefetch_drain();
    if (pf_events - events_before != 6) env.fail($sformatf("six prefetches behind busy MSHRs made %0d events", pf_events - events_before));
    if (ar_total - reads_before != 10) env.fail($sformatf("reserve case made %0d reads, expected 10", ar_total - reads_before));

    $display("%s: enable cleared and set in mid-run", test_name);
    reads_before = ar_total;
    cfg.prefetch = 1'b0;
    for (int line = 0; line < 4; line++) prefetch(base + vaddr_t'(16'h3000 + line * LINE_BYTES));
    step(200);
    if (ar_total != reads_before) env.fail("prefetcher read lines while disabled");
    cfg.prefetch = 1'b1;
    prefetch_drain();
    if (ar_total - reads_before != 4) env.fail($sformatf("prefetch enabled again made %0d reads, expected 4", ar_total - reads_before));

    $display("%s: reset with prefetches in flight, and a block offered right after it", test_name);
    for (int round = 0; round < 3; round++) begin
      for (int line = 0; line < 6; line++) prefetch(base + vaddr_t'(16'h5000 + round * 16'h400 + line * LINE_BYTES));
      step(env.rng.range(3, 40));
      do_reset(env.rng.range(1, 4));
      prefetch(base + vaddr_t'(16'h6000 + round * LINE_BYTES));
      wait_init();
      prefetch_drain();
    end

    $display("%s: back-end redirect with prefetches in the stages", test_name);
    for (int round = 0; round < 8; round++) begin
      prefetch(base + vaddr_t'(16'h3800 + round * 16'h100));
      step(env.rng.range(1, 4));
      redirect(machine_ctx());
      prefetch_drain();
    end
  endtask

  // Prefetch walks: ID 1, faults, a busy walk, and an sfence.vma by ASID with the answer after it
  task automatic test_prefetch_walk();
    fetch_ctx_t ctx_user;
    fetch_ctx_t ctx_super;
    int unsigned reads_before;
    int unsigned pf_walks_before;
    int unsigned demand_before;
    ctx_user  = space_ctx(PRIV_U, 0);
    ctx_super = space_ctx(PRIV_S, 0);
    issue_gap_percent = 0;

    $display("%s: prefetch of a page missing in the ITLB", test_name);
    set_context(ctx_user);
    sfence_case(ctx_user, 1'b0, 1'b0, '0, '0);
    pf_walks_before = pf_walks;
    reads_before = ar_total;
    prefetch(CODE_VA + vaddr_t'(3 * 4096 + 64));
    prefetch_drain();
    if (pf_walks - pf_walks_before != 1) env.fail($sformatf("prefetch ITLB miss made %0d prefetch walks", pf_walks - pf_walks_before));
    if (ar_total - reads_before != 1) env.fail($sformatf("prefetch after its walk made %0d reads", ar_total - reads_before));
    demand_before = demand_walks;
    issue(CODE_VA + vaddr_t'(3 * 4096 + 64 + 4));
    drain();
    if (demand_walks != demand_before) env.fail("demand fetch walked a page that the prefetch walk installed");

    $display("%s: prefetch walks that fault", test_name);
    set_context(ctx_super);
    for (int index = 0; index < 4; index++) begin
      int page;
      page = (index == 3) ? 8 : 9 + index;
      pf_walks_before = pf_walks;
      reads_before = ar_total;
      prefetch(CODE_VA + vaddr_t'(page * 4096 + 128));
      prefetch_drain();
      if (ar_total != reads_before) env.fail($sformatf("faulting prefetch in page %0d made a read", page));
      demand_before = demand_walks;
      issue(CODE_VA + vaddr_t'(page * 4096 + 128));
      drain();
      if (page != 8 && demand_walks == demand_before)
        env.fail($sformatf("page %0d: a prefetch walk fault was installed", page));
    end

    $display("%s: prefetch skipped while the prefetch walk is busy", test_name);
    set_context(ctx_user);
    sfence_case(ctx_user, 1'b0, 1'b0, '0, '0);
    env.walk_latency_min = 80;
    env.walk_latency_max = 100;
    pf_walks_before = pf_walks;
    reads_before = ar_total;
    prefetch(CODE_VA + vaddr_t'(1 * 4096));
    while (pf_walks == pf_walks_before) step();
    redirect(ctx_user);
    prefetch(CODE_VA + vaddr_t'(2 * 4096));
    step(150);
    if (pf_walks - pf_walks_before != 1) env.fail("second prefetch walk started while the first was outstanding");
    env.walk_latency_min = 2;
    env.walk_latency_max = 30;
    prefetch_drain();

    $display("%s: sfence.vma by ASID during a prefetch walk, answer after it", test_name);
    for (int round = 0; round < 6; round++) begin
      vaddr_t page;
      page = CODE_VA + vaddr_t'((round % 5) * 4096);
      set_context(ctx_user);
      sfence_case(ctx_user, 1'b0, 1'b0, '0, '0);
      env.walk_latency_min = 40;
      env.walk_latency_max = 60;
      pf_walks_before = pf_walks;
      reads_before = ar_total;
      prefetch(page + vaddr_t'(256));
      while (pf_walks == pf_walks_before) step();
      step(env.rng.range(1, 20));
      sfence_case(ctx_user, 1'b0, 1'b1, '0, ASID_A);
      while (env.walks_busy > 0) step();
      step(10);
      if (ar_total != reads_before) env.fail("prefetch used a walk answered after an sfence.vma");
      env.walk_latency_min = 2;
      env.walk_latency_max = 30;
      demand_before = demand_walks;
      issue(page + vaddr_t'(256 + 6));
      drain();
      if (demand_walks == demand_before) env.fail("a prefetch walk answered after an sfence.vma was installed");
    end
  endtask

  task automatic run_test(string name);
    wait_init();
    last_response_cycle = env.cycle;
    case (name)
      "mem_smoke":         test_smoke();
      "mem_hit_offsets":   test_hit_offsets();
      "mem_miss_merge":    test_miss_merge();
      "mem_random":        test_random();
      "mem_kill":          test_kill();
      "mem_backpressure":  test_backpressure();
      "mem_fence_i":       test_fence_i();
      "mem_sfence":        test_sfence();
      "mem_faults":        test_faults();
      "mem_pmp":           test_pmp();
      "mem_noncanonical":  test_noncanonical();
      "mem_reset":         test_reset();
      "mem_itlb_modes":    test_itlb_modes();
      "mem_fill_wait":     test_fill_wait();
      "mem_prefetch":      test_prefetch();
      "mem_prefetch_walk": test_prefetch_walk();
      default: env.fail($sformatf("unknown test %s", name));
    endcase
  endtask

  // Scenarios each test must have reached
  task automatic check_scenarios(string name);
    case (name)
      "mem_hit_offsets":  require("hit answered in two cycles", fast_checked, 384);
      "mem_miss_merge":   require("four reads outstanding", env.max_reads_outstanding, 4);
      "mem_random": begin
        require("AXI error beat", env.error_beats, 1);
        require("walker response with no walk", env.spurious_responses, 1);
        require("interleaved read data", env.interleaved_beats, 1);
        require("kill", kills_seen, 20);
      end
      "mem_kill": begin
        require("kill while a response is valid", cover_kill_response, 10);
        require("request accepted in a kill cycle", cover_kill_request, 10);
      end
      "mem_backpressure": require("response held by resp_ready", cover_resp_held, 100);
      "mem_fence_i":      require("fence.i with fills in flight", cover_fence_fill, 4);
      "mem_sfence": begin
        require("walker response in the sfence.vma cycle", cover_sfence_response, 4);
        require("sfence.vma with a walk in flight", cover_sfence_walk, 8);
      end
      "mem_faults":       require("AXI error beat", env.error_beats, 2);
      "mem_pmp":          require("window with an exception", exceptions_seen, 100);
      "mem_noncanonical": require("exception answered in two cycles", fast_checked, 40);
      "mem_itlb_modes":   require("return to a mode whose entries were kept", cover_mode_return, 8);
      "mem_fill_wait":    require("cycle checked while a request waits", cover_wait_cycles, 400);
      "mem_prefetch": begin
        require("prefetch taken", pf_taken, 60);
        require("prefetch offered in the first cycle after reset", cover_first_cycle_prefetch, 3);
        require("prefetch with a read outstanding", pf_alloc_busy, 1);
      end
      "mem_prefetch_walk": require("prefetch walk", pf_walks, 12);
      "mem_reset": begin
        require("request in the first cycle after reset", cover_first_cycle_request, 6);
        require("read beat after reset for an earlier read", env.stale_beats, 1);
      end
      default: ;
    endcase
  endtask
