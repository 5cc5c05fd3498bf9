// BPU testbench: synthetic programs

  localparam vaddr_t CODE_BASE = 50'h0_0000_8000_0000;

  // Two-piece placement: pieces 512 KiB apart, the first 14 segments of each
  // piece jumping to the other, so that each such block shares its NLP index
  // and low PC bits with a block of the other piece. The visits of a pair lie
  // half an iteration apart. Offsets from the base, in execution order.
  localparam int unsigned SPREAD_PAIRS = 1;
  localparam vaddr_t PAIR_ORDER[63] = '{
      50'h780, 50'h0, 50'h81000, 50'h81080, 50'h80380, 50'h800,
      50'h880, 50'h80, 50'h81100, 50'h81180, 50'h80400, 50'h900,
      50'h980, 50'h100, 50'h81200, 50'h80480, 50'ha00, 50'h180,
      50'h81280, 50'h80500, 50'ha80, 50'h200, 50'h81300, 50'h80580,
      50'hb00, 50'h280, 50'h81380, 50'h80600, 50'hb80, 50'h300,
      50'h81400, 50'h80680, 50'hc00, 50'h380, 50'h81480, 50'h80000,
      50'hc80, 50'h400, 50'h81500, 50'h80080, 50'hd00, 50'h480,
      50'h81580, 50'h80100, 50'hd80, 50'h500, 50'h81600, 50'h80180,
      50'he00, 50'h580, 50'h81680, 50'h80200, 50'he80, 50'h600,
      50'h81700, 50'h80280, 50'hf00, 50'h680, 50'h81780, 50'h80300,
      50'hf80, 50'h81800, 50'h700
  };

  // Detour chains lie past the random programs' 512 KiB window, 4 KiB apart,
  // and within a jal's reach of it. Six blocks end in a taken branch, one
  // loops 200 times over an alternating branch, which the bimodal counters
  // cannot follow and TAGE can, and seven end in a jal, the last one back.
  // So two detours alone reach the bounds of 10 back-end mispredicts and
  // 10 IFU redirects.
  localparam vaddr_t DETOUR_BASE = CODE_BASE + vaddr_t'(20'h9_0000);
  localparam int unsigned DETOUR_STRIDE = 4096;
  localparam int unsigned DETOUR_BRANCHES = 6;
  localparam int unsigned DETOUR_JUMPS = 7;
  localparam int unsigned DETOUR_BLOCKS = DETOUR_BRANCHES + 1 + DETOUR_JUMPS;
  localparam int unsigned DETOUR_TRIPS = 200;

  // Benchmark loop segments, in the order they run
  vaddr_t bench_segments[$];

  function automatic void new_program();
    prog.clear();
  endfunction

  // Benchmark loop: 62 segments of 32 instructions and one of 16, each aligned
  // to 32 bytes and ending in a jal to the next segment in a shuffled order;
  // the last ends in a bne back to the first. Scattered placements put each
  // segment at a random 32-byte aligned place in a window of spread bytes.
  function automatic void gen_benchmark(vaddr_t base, int unsigned spread, int unsigned iterations);
    vaddr_t      address[63];
    int unsigned bytes[63];
    int unsigned order[$];
    int unsigned slots[$];
    int unsigned pattern;
    vaddr_t      last_pc;

    new_program();
    for (int k = 0; k < 63; k++) bytes[k] = k == 62 ? 64 : 128;

    // Placement
    if (spread == 0) begin
      for (int k = 0; k < 63; k++) address[k] = base + vaddr_t'(128 * k);
    end else if (spread == SPREAD_PAIRS) begin
      for (int k = 0; k < 63; k++) begin
        address[k] = base + PAIR_ORDER[k];
        bytes[k] = PAIR_ORDER[k] == 50'h81800 ? 64 : 128;
      end
    end else begin
      for (int unsigned slot = 0; slot < spread / 256; slot++) slots.push_back(slot);
      rng.shuffle(slots);
      for (int k = 0; k < 63; k++)
        address[k] = base + vaddr_t'(256 * slots[k]) + vaddr_t'(32 * rng.below((256 - bytes[k]) / 32 + 1));
    end

    // Execution order
    for (int unsigned k = 0; k < 63; k++) order.push_back(k);
    if (spread != SPREAD_PAIRS) rng.shuffle(order);
    bench_segments.delete();
    pattern = prog.add_pattern(PAT_LOOP, 0, 0, iterations, 0);
    for (int j = 0; j < 63; j++) begin
      int unsigned segment;
      segment = order[j];
      bench_segments.push_back(address[segment]);
      prog.fill_ops(address[segment], bytes[segment] - 4);
      last_pc = address[segment] + vaddr_t'(bytes[segment] - 4);
      if (j < 62) prog.add_jal(last_pc, address[order[j+1]]);
      else prog.add_branch(last_pc, address[order[0]], pattern);
    end
    prog.entry_pc = address[order[0]];
  endfunction

  // Straight blocks of plain ops ending in a control-flow instruction at parcel 14
  function automatic void block_with_jal(vaddr_t pc, vaddr_t target);
    prog.fill_ops(pc, 28);
    prog.add_jal(pc + vaddr_t'(28), target);
  endfunction

  function automatic void block_with_branch(vaddr_t pc, vaddr_t target, int unsigned pattern);
    prog.fill_ops(pc, 28);
    prog.add_branch(pc + vaddr_t'(28), target, pattern);
  endfunction

  // Loops taken once a cycle: a one-block loop, a three-block loop, and a
  // loop whose block holds a not-taken branch before the taken one
  vaddr_t loop_heads[$];

  function automatic void gen_loops(int unsigned trips);
    vaddr_t      pc;
    new_program();
    loop_heads.delete();

    pc = CODE_BASE;
    loop_heads.push_back(pc);
    block_with_branch(pc, pc, prog.add_pattern(PAT_LOOP, 0, 0, trips, 0));

    pc = CODE_BASE + vaddr_t'(32);
    loop_heads.push_back(pc);
    prog.fill_ops(pc, 64);
    block_with_branch(pc + vaddr_t'(64), pc, prog.add_pattern(PAT_LOOP, 0, 0, trips, 0));

    // The first branch is taken three times, so the FTB entry keeps it as a
    // not-taken slot ahead of the loop branch
    pc = CODE_BASE + vaddr_t'(128);
    loop_heads.push_back(pc);
    prog.fill_ops(pc, 32);
    prog.add_branch(pc + vaddr_t'(4), pc, prog.add_pattern(PAT_EARLY, 0, 0, 3, 0));
    prog.add_branch(pc + vaddr_t'(20), pc, prog.add_pattern(PAT_LOOP, 0, 0, trips, 0));

    // The third loop falls through into a parked jal loop
    pc = CODE_BASE + vaddr_t'(160);
    prog.fill_ops(pc, 32);
    block_with_jal(CODE_BASE + vaddr_t'(192), CODE_BASE + vaddr_t'(192));
    prog.entry_pc = CODE_BASE;
  endfunction

  // A cycle of jal blocks whose targets cross a region boundary, each into
  // the next or previous region, with one bne that crosses too
  vaddr_t region_blocks[$];

  function automatic void gen_region_crossing(vaddr_t boundary);
    gen_region_cycle('{boundary - vaddr_t'(32), boundary + vaddr_t'(64), boundary - vaddr_t'(512),
                       boundary + vaddr_t'(13'h1f00), boundary + vaddr_t'(14'h2100),
                       boundary + vaddr_t'(128)});
  endfunction

  // Far jal targets around an 8 MiB boundary: jumps of up to 960 KiB into the
  // next and the previous region, and one of 508 KiB inside a region, so
  // every target lies more than one 8 KiB region away from its block
  function automatic void gen_far_region_crossing(vaddr_t boundary);
    gen_region_cycle('{boundary - vaddr_t'(8'h40), boundary + vaddr_t'(20'h6_0000),
                       boundary - vaddr_t'(20'h9_0000), boundary - vaddr_t'(20'h1_1000),
                       boundary + vaddr_t'(16'h8000), boundary + vaddr_t'(8'h80)});
  endfunction

  // A cycle of six taken blocks: five jal and a closing branch
  function automatic void gen_region_cycle(vaddr_t blocks[6]);
    bit seen[int unsigned];
    new_program();
    region_blocks.delete();
    for (int k = 0; k < 6; k++) begin
      region_blocks.push_back(blocks[k]);
      if (seen.exists(hash_nlp_index(blocks[k])))
        fail($sformatf("testbench: region blocks share NLP index %0d", hash_nlp_index(blocks[k])));
      seen[hash_nlp_index(blocks[k])] = 1'b1;
    end
    for (int k = 0; k < 5; k++) block_with_jal(blocks[k], blocks[k+1]);
    block_with_branch(blocks[5], blocks[0], prog.add_pattern(PAT_ALWAYS, 0, 0, 0, 0));
    prog.entry_pc = blocks[0];
  endfunction

  // Taken blocks that share one NLP index with different tags
  vaddr_t alias_blocks[$];

  function automatic void gen_nlp_alias(vaddr_t base, int unsigned count);
    new_program();
    alias_blocks.delete();
    for (int unsigned k = 0; k < count; k++) alias_blocks.push_back(base + vaddr_t'((k << 12) | (k << 5)));
    for (int unsigned k = 0; k < count; k++) begin
      if (hash_nlp_index(alias_blocks[k]) != hash_nlp_index(alias_blocks[0]))
        fail("testbench: alias blocks do not share an NLP index");
      block_with_jal(alias_blocks[k], alias_blocks[(k+1)%count]);
    end
    prog.entry_pc = alias_blocks[0];
  endfunction

  // A cycle of taken jal blocks at 64-byte steps
  function automatic void gen_jal_cycle(vaddr_t base, int unsigned count);
    new_program();
    for (int unsigned k = 0; k < count; k++)
      block_with_jal(base + vaddr_t'(64 * k), base + vaddr_t'(64 * ((k + 1) % count)));
    prog.entry_pc = base;
  endfunction

  // Blocks of two conditional branches, each taken at first so that the FTB
  // learns both slots; the second one for eight runs, because warm-up
  // mispredicts on the first send some of its early runs down a path that
  // starts four bytes into the block. Both outcomes lead to the next block, so the path
  // stays sequential while every block shifts two history bits. Block 0's
  // first branch is the one tests flip.
  vaddr_t      chain_blocks[$];
  int unsigned chain_flip;

  function automatic void gen_two_branch_chain(vaddr_t base, int unsigned count);
    vaddr_t      pc;
    new_program();
    chain_blocks.delete();
    chain_flip = prog.add_pattern(PAT_EARLY, 0, 0, 1, 0);
    for (int unsigned k = 0; k < count; k++) begin
      pc = base + vaddr_t'(32 * k);
      chain_blocks.push_back(pc);
      prog.fill_ops(pc, 32);
      prog.add_branch(pc + vaddr_t'(4), pc + vaddr_t'(32), k == 0 ? chain_flip : prog.add_pattern(PAT_EARLY, 0, 0, 1, 0));
      prog.add_branch(pc + vaddr_t'(28), pc + vaddr_t'(32),
                      rng.chance(50) ? prog.add_pattern(PAT_ALWAYS, 0, 0, 0, 0) : prog.add_pattern(PAT_EARLY, 0, 0, 8, 0));
    end
    block_with_jal(base + vaddr_t'(32 * count), base);
    prog.entry_pc = base;
  endfunction

  // Write-buffer pressure: a cycle of new jal blocks W (written once each)
  // and a hot loop H. With one_bank, every block starts in bank 0; else
  // the banks of W come in runs of eight and H alternates.
  vaddr_t wbuf_blocks[$];
  vaddr_t wbuf_hot;
  vaddr_t wbuf_exit;

  function automatic void gen_wbuf(bit one_bank, int unsigned count, int unsigned hot_trips);
    vaddr_t      w_base;
    vaddr_t      h_base;
    vaddr_t      pc;
    vaddr_t      next;
    int unsigned hot_blocks;
    new_program();
    wbuf_blocks.delete();
    w_base = CODE_BASE + vaddr_t'(20'h10000);
    h_base = CODE_BASE;
    hot_blocks = 8;

    // Hot loop, its last block branching back while trips remain
    for (int unsigned k = 0; k < hot_blocks; k++) begin
      pc = h_base + vaddr_t'(one_bank ? 64 * k : 32 * k);
      next = h_base + vaddr_t'(one_bank ? 64 * (k + 1) : 32 * (k + 1));
      if (k + 1 < hot_blocks) block_with_jal(pc, next);
      else block_with_branch(pc, h_base, prog.add_pattern(PAT_LOOP, 0, 0, hot_trips, 0));
    end
    wbuf_hot = h_base;
    wbuf_exit = h_base + vaddr_t'(one_bank ? 64 * (hot_blocks - 1) + 32 : 32 * hot_blocks);

    // New blocks, then back to the hot loop
    for (int unsigned k = 0; k < count; k++) begin
      if (one_bank) pc = w_base + vaddr_t'(64 * k);
      else pc = w_base + vaddr_t'(64 * k + ((k / 8) % 2) * 32);
      wbuf_blocks.push_back(pc);
    end
    block_with_jal(wbuf_exit, wbuf_blocks[0]);
    for (int unsigned k = 0; k < count; k++)
      block_with_jal(wbuf_blocks[k], k + 1 < count ? wbuf_blocks[k+1] : h_base);
    prog.entry_pc = h_base;
  endfunction

  // Random program: regions of straight code with forward and loop branches
  // of several patterns, calls to leaf functions with returns, indirect
  // jumps, and a tail jump to another region
  function automatic void gen_random(int unsigned regions, bit rvc, int unsigned branch_percent = 8);
    vaddr_t      region_base[$];
    vaddr_t      function_base[$];
    vaddr_t      pc;
    vaddr_t      targets[$];
    int unsigned ops;
    int unsigned parcels;
    int unsigned functions;
    vaddr_t      starts[$];
    int unsigned slots[$];
    new_program();
    functions = 4;

    // Place regions and functions in distinct 4 KiB slots of a 512 KiB window,
    // at a random 32-byte step inside the slot
    for (int unsigned slot = 0; slot < 128; slot++) slots.push_back(slot);
    rng.shuffle(slots);
    for (int unsigned k = 0; k < regions + functions; k++) begin
      vaddr_t at;
      at = CODE_BASE + vaddr_t'(slots[k] * 4096 + 2 * rng.below(1024));
      if (k < regions) region_base.push_back(at);
      else function_base.push_back(at);
    end

    // Leaf functions: straight code, a loop, a return
    foreach (function_base[f]) begin
      pc = function_base[f];
      ops = rng.range(3, 20);
      for (int unsigned i = 0; i < ops; i++) begin
        parcels = (rvc && rng.chance(30)) ? 1 : 2;
        if (i == ops / 2 && rng.chance(50)) begin
          prog.add_branch(pc, function_base[f], prog.add_pattern(PAT_LOOP, 0, 0, rng.range(2, 5), 0), parcels);
        end else begin
          prog.add_op(pc, parcels);
        end
        pc += vaddr_t'(2 * parcels);
      end
      targets.delete();
      prog.add_jalr(pc, targets, 1'b0, 1'b1);
    end

    // Regions
    foreach (region_base[r]) begin
      pc = region_base[r];
      starts.delete();
      ops = rng.range(8, 48);
      for (int unsigned i = 0; i < ops; i++) begin
        int unsigned choice;
        starts.push_back(pc);
        parcels = (rvc && rng.chance(30)) ? 1 : 2;
        choice = rng.below(100);
        if (choice < branch_percent) begin
          // Forward branch over a few ops
          prog.add_branch(pc, pc + vaddr_t'(2 * parcels + 4 * rng.range(1, 6)), random_pattern(), parcels);
          prog.fill_ops(pc + vaddr_t'(2 * parcels), 28);
          pc += vaddr_t'(2 * parcels + 28);
          continue;
        end else if (choice < branch_percent + 4 && starts.size() > 3) begin
          // Loop back a few ops
          prog.add_branch(pc, starts[starts.size()-1-rng.range(1, starts.size() - 1 < 12 ? starts.size() - 1 : 12)],
                          prog.add_pattern(PAT_LOOP, 0, 0, rng.range(2, 9), 0), parcels);
        end else if (choice < branch_percent + 7) begin
          prog.add_jal(pc, function_base[rng.below(functions)], 1'b1);
          parcels = 2;
        end else begin
          prog.add_op(pc, parcels);
        end
        pc += vaddr_t'(2 * parcels);
      end

      // Leave the region by a jal or an indirect jump
      if (rng.chance(80)) begin
        prog.add_jal(pc, region_base[rng.below(regions)]);
      end else begin
        targets.delete();
        for (int i = 0; i < 3; i++) targets.push_back(region_base[rng.below(regions)]);
        prog.add_jalr(pc, targets, 1'b0, 1'b0);
      end
    end
    prog.entry_pc = region_base[0];
  endfunction

  function automatic int unsigned random_pattern();
    int unsigned choice;
    choice = rng.below(100);
    if (choice < 10) return prog.add_pattern(PAT_NEVER, 0, 0, 0, 0);

    // Taken a few times, then never: the FTB keeps a not-taken slot
    if (choice < 30) return prog.add_pattern(PAT_EARLY, 0, 0, rng.range(1, 4), 0);
    if (choice < 40) return prog.add_pattern(PAT_ALWAYS, 0, 0, 0, 0);
    if (choice < 85) return prog.add_pattern(PAT_PERIODIC, rng.range(2, 16), rng.next(), 0, 0);
    if (choice < 95) return prog.add_pattern(PAT_LOOP, 0, 0, rng.range(2, 12), 0);
    return prog.add_pattern(PAT_RANDOM, 0, 0, 0, rng.range(5, 50));
  endfunction
