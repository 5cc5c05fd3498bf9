// Local history testbench: branch sites and the correct path

  // A branch or jump of the program, 4 bytes long at an even parcel
  typedef struct {
    vaddr_t          pc;
    vaddr_t          target;
    bit              jump;
    int unsigned     period;
    logic [15:0]     pattern;
    int unsigned     random_percent;
    int unsigned     count;
  } site_t;

  // One resolved instance on the correct path
  typedef struct {
    int unsigned site;
    bit          taken;
    vaddr_t      next_pc;
  } step_t;

  site_t       sites[$];
  step_t       stream[$];
  vaddr_t      stream_pc;
  vaddr_t      start_pc = vaddr_t'(BASE);
  int unsigned random_outcome_percent = 0;

  function automatic bit site_at(vaddr_t pc);
    foreach (sites[i]) if (sites[i].pc == pc) return 1'b1;
    return 1'b0;
  endfunction

  // Keep sites 4 bytes apart, and a 4-byte gap free for the final jump
  function automatic bit space_free(vaddr_t pc);
    foreach (sites[i]) if (sites[i].pc + 4 > pc && pc + 4 > sites[i].pc) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void add_site(vaddr_t pc, vaddr_t target, bit jump);
    site_t s;
    s = '{default: 0};
    s.pc = pc;
    s.target = target;
    s.jump = jump;
    s.period = rng.range(2, 16);
    s.pattern = 16'(rng.next());
    if (s.pattern == 0) s.pattern = 16'h1;
    s.random_percent = rng.chance(15) ? 20 : 0;
    sites.push_back(s);
  endfunction

  // A region of branches at random even parcels, ending with a jump to BASE.
  // Targets land on even parcels of the main region. Jumps skip at most 28
  // bytes forward, and a backward branch is not taken once a period, so that
  // every lap of the path passes most sites and reaches the final jump.
  function automatic void make_region(vaddr_t start, int unsigned parcels, int unsigned count,
                                      int unsigned jump_percent, int unsigned main_parcels);
    int unsigned placed;
    int unsigned tries;
    placed = 0;
    tries = 0;
    while (placed < count && tries < 10000) begin
      vaddr_t      pc;
      int unsigned slot;
      bit          jump;
      slot = rng.below(parcels / 2 - 2);
      pc = start + vaddr_t'(4 * slot);
      tries++;
      if (!space_free(pc)) continue;
      jump = rng.chance(jump_percent);
      if (jump) begin
        add_site(pc, vaddr_t'(BASE) + vaddr_t'(4 * rng.range(slot + 1, slot + 8 < main_parcels / 2 - 2 ?
                                                                 slot + 8 : main_parcels / 2 - 2)), 1'b1);
      end else begin
        add_site(pc, vaddr_t'(BASE) + vaddr_t'(4 * rng.below(main_parcels / 2 - 2)), 1'b0);
        if (sites[$].target <= pc) sites[$].pattern[sites[$].period-1] = 1'b0;
      end
      placed++;
    end
    add_site(start + vaddr_t'(2 * parcels - 4), vaddr_t'(BASE), 1'b1);
  endfunction

  // Twin of a site at an address with the same local tag
  function automatic void add_twins(int unsigned count, int unsigned main_parcels);
    int unsigned first;
    first = sites.size();
    for (int unsigned i = 0; i < first && sites.size() - first < count; i++) begin
      vaddr_t twin;
      if (sites[i].jump) continue;
      twin = sites[i].pc ^ vaddr_t'(TWIN_FLIP);
      if (!space_free(twin) || !space_free(twin + 4)) continue;
      add_site(twin, vaddr_t'(BASE) + vaddr_t'(4 * rng.below(main_parcels / 2 - 2)), 1'b0);
      add_site(twin + 4, vaddr_t'(BASE), 1'b1);
      sites[i].target = twin;
    end
  endfunction

  // Two branches of one block with the same local tag: the block straddles
  // 0x1000_0000, where bits 28:15 and 14:1 of the address both change
  function automatic void add_straddling_pair();
    add_site(vaddr_t'(64'h0FFF_FFFC), vaddr_t'(BASE), 1'b0);
    add_site(vaddr_t'(64'h1000_0002), vaddr_t'(BASE) + 4, 1'b0);
    add_site(vaddr_t'(64'h1000_0006), vaddr_t'(BASE), 1'b1);
  endfunction

  function automatic void build_program(int unsigned parcels, int unsigned count,
                                        int unsigned jump_percent, int unsigned twins);
    sites.delete();
    make_region(vaddr_t'(BASE), parcels, count, jump_percent, parcels);
    add_twins(twins, parcels);
    sites.sort(s) with (s.pc);
    $display("%s: program of %0d sites over %0d parcels, %0d twins", test_name, sites.size(), parcels,
             twins);
  endfunction

  // A branch in each 64-byte step, every one at its own tag and passed once
  // a lap, and a jump back to BASE
  function automatic void build_chain(int unsigned count);
    sites.delete();
    for (int unsigned i = 0; i < count; i++)
      add_site(vaddr_t'(BASE) + vaddr_t'(64 * i + 4 * rng.below(8)), vaddr_t'(BASE) + vaddr_t'(64 * (i + 1)), 1'b0);
    add_site(vaddr_t'(BASE) + vaddr_t'(64 * count), vaddr_t'(BASE), 1'b1);
    $display("%s: chain of %0d branches and a jump", test_name, count);
  endfunction

  // First site at or after pc, or -1
  function automatic int next_site(vaddr_t pc);
    foreach (sites[i]) if (sites[i].pc >= pc) return i;
    return -1;
  endfunction

  function automatic void restart_program();
    stream.delete();
    stream_pc = start_pc;
    foreach (sites[i]) sites[i].count = 0;
  endfunction

  // Resolve the next instance of the correct path
  function automatic void extend_stream();
    step_t step;
    int    index;
    index = next_site(stream_pc);
    if (index < 0) begin
      fail($sformatf("testbench: no site after %h", stream_pc));
      index = 0;
    end
    step.site = index;
    if (sites[index].jump) step.taken = 1'b1;
    else if (rng.chance(sites[index].random_percent) || rng.chance(random_outcome_percent))
      step.taken = rng.chance(50);
    else step.taken = sites[index].pattern[sites[index].count%sites[index].period];
    sites[index].count++;
    step.next_pc = step.taken ? sites[index].target : sites[index].pc + 4;
    stream.push_back(step);
    stream_pc = step.next_pc;
  endfunction

  function automatic step_t step_at(int unsigned index);
    while (stream.size() <= index) extend_stream();
    return stream[index];
  endfunction
