// Local history testbench: pipeline, model calls and checks

  // Knobs

  int unsigned enqueue_percent = 85;
  int unsigned replay_permille = 5;
  int unsigned resolve_min = 1;
  int unsigned resolve_max = 12;
  int unsigned commit_min = 2;
  int unsigned commit_max = 20;
  int unsigned commit_hold_permille = 0;
  int unsigned commit_hold_max = 60;
  int unsigned s2_right_percent = 80;
  int unsigned tsc_right_percent = 85;
  int unsigned miss_percent = 5;
  int unsigned stale_percent = 5;
  int unsigned back_to_back_permille = 100;
  int unsigned target_override_permille = 10;
  int unsigned cfg_toggle_permille = 0;
  int unsigned full_queue_every = 0;
  bit          traffic_on = 1'b0;
  bit          verbose = 1'b0;

  // A block from enqueue to commit
  typedef struct {
    int unsigned     id;
    vaddr_t          pc;
    bit              miss;
    ftb_entry_t      entry;
    int              slot_site[2];
    ftb_entry_t      seen;
    int              seen_slot[2];
    int              seen_site[2];
    bit              stale;
    int unsigned     span;
    bit              correct;
    bit              live;
    logic [1:0]      s2_dir;
    logic [1:0]      tsc;
    logic [1:0]      final_dir;
    bit              target_override;
    bit [PTR_BITS-1:0] snapshot;
    logic [META_BITS-1:0] meta;
    int unsigned     cursor_start;
    int unsigned     cursor_end;
    int              slot_step[2];
    logic [1:0]      truth;
    logic [1:0]      executed;
    vaddr_t          true_next;
    vaddr_t          s2_next;
    vaddr_t          final_next;
    longint unsigned s2_cycle;
    longint unsigned s3_cycle;
    bit              s3_done;
    longint unsigned commit_ready;
    int unsigned     golden_before[ENTRIES];
    int              matched[2];
    logic [9:0]      golden_index0[2];
    logic [9:0]      golden_index1[2];
    bit              mispredicted;
    bit              cut;
    logic [1:0]      commit_valid;
  } block_t;

  // A restart waiting for the cycle after its kill
  typedef struct {
    int unsigned id;
    bit          replay;
    int unsigned cfi_slot;
    int unsigned offset;
    vaddr_t      continue_pc;
    int unsigned continue_cursor;
  } redirect_t;

  block_t          blocks[int unsigned];
  int unsigned     ftq[$];
  int unsigned     next_id = 1;
  vaddr_t          fetch_pc;
  bit              path_ok;
  int unsigned     correct_cursor;

  // Stage contents, 0 when empty
  int unsigned     s2_id;
  int unsigned     s3_id;

  // Redirects
  bit              mispredict_pending;
  int unsigned     mispredict_id;
  longint unsigned mispredict_due;
  bit              kill_now;
  redirect_t       kill_info;
  bit              restart_now;
  redirect_t       restart_info;
  block_t          restart_block;

  // This cycle's decisions
  bit              enqueue_now;
  int unsigned     enqueue_id;
  bit              override_now;
  bit              packet_now;
  int unsigned     packet_id;
  int unsigned     hold_left;
  bit              full_queue_episode;
  int unsigned     commits_since_episode;
  int unsigned     episode_age;

  // Golden histories of the correct path and the shadow of the entry tags
  bit              golden[ENTRIES][$];
  bit              shadow_valid[ENTRIES];
  bit              shadow_useful[ENTRIES];
  logic [13:0]     shadow_tag[ENTRIES];
  int unsigned     shadow_victim;

  // Cover counters
  int unsigned     cover_compared;
  int unsigned     cover_golden;
  int unsigned     cover_restarts;
  int unsigned     cover_restart_replay;
  int unsigned     cover_restart_crowded;
  int unsigned     cover_override;
  int unsigned     cover_override_correct;
  int unsigned     cover_full_queue;
  int unsigned     cover_full_stall;
  int unsigned     cover_full_queue_restart;
  int unsigned     cover_slot_move;
  int unsigned     cover_two_blocks;
  int unsigned     cover_alias;
  int unsigned     cover_packets;
  int unsigned     cover_cfg_toggles;
  int unsigned     cover_kill_s2;
  int unsigned     cover_stale_packets;
  int unsigned     cover_back_to_back;
  int unsigned     most_in_flight;
  bit              seen_slot[int][2];
  vaddr_t          seen_block[int];
  bit              seen_two[int];

  // ---------------------------------------------------------------------------
  // Entry shapes, predictions and the golden rules
  // ---------------------------------------------------------------------------

  function automatic logic [13:0] ltag(vaddr_t address);
    return address[14:1] ^ address[28:15];
  endfunction

  function automatic int shadow_match(vaddr_t address);
    for (int e = 0; e < ENTRIES; e++)
      if (shadow_valid[e] && shadow_tag[e] == ltag(address)) return e;
    return -1;
  endfunction

  function automatic bit is_branch_slot(ftb_entry_t entry, int k);
    return entry.slot[k].valid && entry.slot[k].kind == CFI_BRANCH;
  endfunction

  function automatic bit slot_taken(ftb_entry_t entry, int k, logic [1:0] direction);
    return entry.slot[k].valid &&
        (entry.slot[k].kind != CFI_BRANCH || entry.slot[k].always_taken || direction[k]);
  endfunction

  // History bits that a block appends, as (slot, bit) in order
  function automatic void block_appends(ftb_entry_t entry, logic [1:0] direction,
                                        ref int slot_list[$], ref bit bit_list[$]);
    slot_list.delete();
    bit_list.delete();
    if (is_branch_slot(entry, 0)) begin
      slot_list.push_back(0);
      bit_list.push_back(slot_taken(entry, 0, direction));
    end
    if (is_branch_slot(entry, 1) && !slot_taken(entry, 0, direction)) begin
      slot_list.push_back(1);
      bit_list.push_back(slot_taken(entry, 1, direction));
    end
  endfunction

  function automatic vaddr_t predicted_next(block_t b, logic [1:0] direction);
    if (b.miss) return b.pc + vaddr_t'(2 * WINDOW_PARCELS);
    for (int k = 0; k < 2; k++)
      if (slot_taken(b.seen, k, direction)) return sites[b.seen_site[k]].target;
    return b.pc + vaddr_t'(2 * b.span);
  endfunction

  // Index hashes, written from the rules apart from the model
  function automatic logic [9:0] reverse10(logic [9:0] x);
    logic [9:0] r;
    for (int i = 0; i < 10; i++) r[i] = x[9-i];
    return r;
  endfunction

  function automatic logic [15:0] golden_window(int e);
    logic [15:0] w;
    int unsigned size;
    size = golden[e].size();
    for (int i = 0; i < HISTORY_BITS; i++) w[i] = golden[e][size-1-i];
    return w;
  endfunction

  function automatic logic [9:0] expected_index0(logic [15:0] w, logic [4:0] e);
    return w[9:0] ^ {4'b0, w[15:10]} ^ {e, e};
  endfunction

  function automatic logic [9:0] expected_index1(logic [15:0] w, logic [4:0] e);
    logic [4:0] e_reversed;
    for (int i = 0; i < 5; i++) e_reversed[i] = e[4-i];
    return reverse10(w[15:6]) ^ {w[5:0], 4'b0} ^ {e_reversed, e};
  endfunction

  function automatic void golden_reset();
    for (int e = 0; e < ENTRIES; e++) begin
      golden[e].delete();
      for (int i = 0; i < HISTORY_BITS; i++) golden[e].push_back(1'b0);
      shadow_valid[e] = 1'b0;
      shadow_useful[e] = 1'b0;
      shadow_tag[e] = '0;
    end
    shadow_victim = 0;
  endfunction

  function automatic void golden_truncate(block_t b);
    for (int e = 0; e < ENTRIES; e++)
      while (golden[e].size() > b.golden_before[e]) void'(golden[e].pop_back());
  endfunction

  // ---------------------------------------------------------------------------
  // Fetch: a block at fetch_pc along the predicted path
  // ---------------------------------------------------------------------------

  function automatic block_t fetch_block();
    block_t b;
    int     window[$];
    b = '{entry: ftb_entry_t'(0), seen: ftb_entry_t'(0), default: 0};
    b.id = next_id++;
    b.pc = fetch_pc;
    b.slot_site = '{-1, -1};
    b.slot_step = '{-1, -1};
    b.matched = '{-1, -1};
    b.entry = '0;
    foreach (sites[i])
      if (sites[i].pc >= fetch_pc && sites[i].pc < fetch_pc + vaddr_t'(2 * WINDOW_PARCELS))
        window.push_back(i);

    // Entry of the first two sites, slot 0 only for a branch
    b.span = WINDOW_PARCELS;
    if (window.size() > 0) begin
      int used;
      used = 0;
      if (!sites[window[0]].jump) begin
        b.slot_site[0] = window[0];
        used = 1;
      end
      if (window.size() > used) b.slot_site[1] = window[used];
      if (b.slot_site[1] >= 0) b.span = int'((sites[b.slot_site[1]].pc - fetch_pc) / 2) + 2;
      b.entry.valid = 1'b1;
      b.entry.fall_through = block_end_t'(b.span);
      for (int k = 0; k < 2; k++) begin
        site_t s;
        if (b.slot_site[k] < 0) continue;
        s = sites[b.slot_site[k]];
        b.entry.slot[k].valid = 1'b1;
        b.entry.slot[k].offset = 4'((s.pc - fetch_pc) / 2);
        b.entry.slot[k].kind = s.jump ? CFI_JAL : CFI_BRANCH;
        b.entry.slot[k].target = s.target;
      end
    end

    // An FTB miss covers the window, so only windows whose sites all fit the
    // entry can miss
    b.miss = window.size() == 0 ||
        (rng.chance(miss_percent) && window.size() <= (b.slot_site[0] >= 0 ? 2 : 1));
    if (b.miss) b.span = WINDOW_PARCELS;

    // The FTB entry that s2 sees: the real one, or a stale one that lacks
    // the first branch, so that the second site sits in another slot than
    // the commit unit's entry gives it. The block keeps its end.
    b.seen = b.entry;
    b.seen_slot = '{0, 1};
    b.seen_site = b.slot_site;
    if (!b.miss && window.size() >= 2 && b.slot_site[0] >= 0 && rng.chance(stale_percent)) begin
      b.stale = 1'b1;
      b.seen = '0;
      b.seen.valid = 1'b1;
      b.seen_site = '{-1, -1};
      if (!sites[b.slot_site[1]].jump) begin
        b.seen.slot[0] = b.entry.slot[1];
        b.seen_slot = '{-1, 0};
        b.seen_site[0] = b.slot_site[1];
      end else begin
        b.seen.slot[1] = b.entry.slot[1];
        b.seen_slot = '{-1, 1};
        b.seen_site[1] = b.slot_site[1];
      end
      b.seen.fall_through = block_end_t'(b.span);
    end

    // Directions of s2 and of TAGE-SC at s3
    b.correct = path_ok;
    if (b.correct) begin
      int unsigned cursor;
      cursor = correct_cursor;
      b.cursor_start = cursor;
      b.true_next = b.pc + vaddr_t'(2 * b.span);
      for (int k = 0; k < 2; k++) begin
        step_t st;
        if (b.slot_site[k] < 0) continue;
        st = step_at(cursor);
        if (st.site != b.slot_site[k]) begin
          fail($sformatf("testbench: block %h expects site %h, the path is at %h", b.pc,
                         sites[b.slot_site[k]].pc, sites[st.site].pc));
        end
        b.slot_step[k] = cursor;
        b.truth[k] = st.taken;
        b.executed[k] = 1'b1;
        cursor++;
        if (st.taken) begin
          b.true_next = st.next_pc;
          break;
        end
      end
      b.cursor_end = cursor;
    end
    for (int j = 0; j < 2; j++) begin
      logic truth;
      truth = 1'(rng.below(2));
      for (int k = 0; k < 2; k++)
        if (b.seen_slot[k] == j && b.correct && b.executed[k]) truth = b.truth[k];
      b.s2_dir[j] = rng.chance(s2_right_percent) ? truth : !truth;
      b.tsc[j] = rng.chance(tsc_right_percent) ? truth : !truth;
    end
    if (b.miss) b.s2_next = b.pc + vaddr_t'(2 * WINDOW_PARCELS);
    else b.s2_next = predicted_next(b, b.s2_dir);
    b.target_override = !b.miss && rng.permille(target_override_permille);
    return b;
  endfunction

  // ---------------------------------------------------------------------------
  // Edge: model step, comparisons and bookkeeping
  // ---------------------------------------------------------------------------

  function automatic logic [15:0] pack_slots(ftb_entry_t entry);
    logic [15:0] packed_slots;
    for (int k = 0; k < 2; k++)
      packed_slots[8*k+:8] = {
        entry.slot[k].always_taken,
        entry.slot[k].kind == CFI_BRANCH ? 2'd0 : 2'd1,
        4'(entry.slot[k].offset),
        entry.slot[k].valid
      };
    return packed_slots;
  endfunction

  function automatic logic [15:0] pack_restart_slots();
    logic [15:0] packed_slots;
    for (int k = 0; k < 2; k++) packed_slots[8*k+:8] = {3'b0, restart_slot_offset[k], restart_slot_valid[k]};
    return packed_slots;
  endfunction

  function automatic string meta_text(logic [META_BITS-1:0] meta);
    string text;
    text = "";
    for (int k = 0; k < 2; k++) begin
      logic [META_SLOT_BITS-1:0] m;
      m = meta[META_SLOT_BITS*k+:META_SLOT_BITS];
      text = {text, $sformatf(" slot%0d branch %b offset %0d hit %b entry %0d index0 %03h index1 %03h local %b confident %b tsc %b;",
                              k, m[33], m[32:29], m[28], m[27:23], m[22:13], m[12:3], m[2], m[1], m[0])};
    end
    return text;
  endfunction

  function automatic string ptr_diff(logic [PTR_BITS-1:0] seen, bit [PTR_BITS-1:0] expected);
    string text;
    text = "";
    for (int e = 0; e < ENTRIES; e++)
      if (seen[6*e+:6] !== expected[6*e+:6])
        text = {text, $sformatf(" entry %0d %0d expected %0d;", e, seen[6*e+:6], expected[6*e+:6])};
    return text;
  endfunction

  // Golden check of a correct-path block's lookup, against the meta seen
  function automatic void check_golden(block_t b, logic [META_BITS-1:0] meta);
    for (int k = 0; k < 2; k++) begin
      logic [META_SLOT_BITS-1:0] m;
      vaddr_t a;
      m = meta[META_SLOT_BITS*k+:META_SLOT_BITS];
      a = b.pc + vaddr_t'(2 * b.seen.slot[k].offset);
      if (b.miss || !is_branch_slot(b.seen, k) || b.matched[k] < 0) begin
        if (m[28] !== 1'b0) fail($sformatf("golden: block %h slot %0d hits entry %0d, the branch has no entry", b.pc, k, m[27:23]));
        continue;
      end
      cover_golden++;
      if (m[28] !== 1'b1 || m[27:23] !== 5'(b.matched[k])) begin
        fail($sformatf("golden: block %h slot %0d meta hit %b entry %0d, expected entry %0d", b.pc, k, m[28], m[27:23],
                       b.matched[k]));
        continue;
      end
      if (m[22:13] !== b.golden_index0[k] || m[12:3] !== b.golden_index1[k]) begin
        fail($sformatf("golden: block %h slot %0d (branch %h, entry %0d) indexes %03h %03h, the correct path's history %04h gives %03h %03h",
                       b.pc, k, a, b.matched[k], m[22:13], m[12:3], golden_window(b.matched[k]), b.golden_index0[k],
                       b.golden_index1[k]));
      end
    end
  endfunction

  function automatic void edge_work();
    bit     [PTR_BITS-1:0] exp_s1_ptr;
    int                    exp_full;
    int                    exp_s3_valid;
    int                    exp_s3_taken;
    bit    [META_BITS-1:0] exp_s3_meta;
    block_t                b;

    lvf_local_ref_cycle(int'(rst_n), int'(cfg_local), 1, int'(s2_block), longint'(s2_pc), int'(s2_ftb_hit), pack_slots(s2_entry),
                        int'(s2_dir), int'(s3_tsc_taken), int'(s3_override), int'(restart_valid), restart_ptr,
                        longint'(restart_start_pc), pack_restart_slots(), int'(restart_cfi_valid),
                        int'(restart_cfi_offset), int'(restart_cfi_taken), restart_cfi_kind == CFI_BRANCH ? 0 : 1,
                        longint'(restart_cfi_pc), int'(train_valid), longint'(train_pc),
                        int'({train_offset[1], train_offset[0]}), int'(train_br_valid), int'(train_br_taken),
                        train_ptr, train_meta, exp_s1_ptr, exp_full, exp_s3_valid, exp_s3_taken,
                        exp_s3_meta);
    if (lvf_local_ref_errors() != 0) begin
      fail($sformatf("model: %s", lvf_local_ref_message()));
      $fatal(1, "testbench stimulus broke a rule of the unit");
    end
    if (!rst_n) return;
    if (verbose)
      $display("[%0d] s2 %b %h dir %b | s3 tsc %b override %b taken %b | restart %b ptr %h | train %b %h valid %b ptr %h | s1_ptr %h full %b",
               cycle, s2_block, s2_pc, s2_dir, s3_tsc_taken, s3_override, s3_taken, restart_valid,
               restart_valid ? restart_ptr : '0, train_valid, train_pc, train_br_valid, train_valid ? train_ptr : '0, s1_ptr,
               full);

    // Outputs against the model
    if (full !== 1'(exp_full)) fail($sformatf("full %b, expected %b", full, exp_full));
    if (!restart_valid && !s3_override && s1_ptr !== exp_s1_ptr)
      fail($sformatf("s1_ptr differs:%s", ptr_diff(s1_ptr, exp_s1_ptr)));
    if (exp_s3_valid != 0) begin
      cover_compared++;
      if (s3_taken !== 2'(exp_s3_taken) || s3_meta !== exp_s3_meta) begin
        string which;
        which = s3_id != 0 && blocks.exists(s3_id) ? $sformatf("block %h", blocks[s3_id].pc) : "a dropped block";
        fail($sformatf("s3 of %s: taken %b expected %b\n  seen    %s\n  expected%s", which, s3_taken,
                       2'(exp_s3_taken), meta_text(s3_meta), meta_text(exp_s3_meta)));
      end
    end
    if (full) cover_full_stall++;

    // Golden bookkeeping, from the shadow tags at the start of the cycle
    if (restart_valid) golden_restart();
    else if (s3_override && s3_id != 0) golden_override();
    else if (s2_block && s2_id != 0) golden_s2();

    // s3 block: keep the meta the FTQ stores, check it against the golden history
    if (s3_id != 0 && blocks.exists(s3_id)) begin
      b = blocks[s3_id];
      b.meta = s3_meta;
      b.final_dir = s3_taken;
      blocks[s3_id] = b;
      if (b.live && b.correct) check_golden(b, s3_meta);
    end

    // Enqueue takes the snapshot
    if (enqueue_now) begin
      b = blocks[enqueue_id];
      b.snapshot = s1_ptr;
      blocks[enqueue_id] = b;
    end

    // Packet: shadow tags change at the end of the cycle
    if (train_valid) shadow_train();
  endfunction

  function automatic void golden_s2();
    block_t b;
    int     slot_list[$];
    bit     bit_list[$];
    b = blocks[s2_id];
    for (int e = 0; e < ENTRIES; e++) b.golden_before[e] = golden[e].size();
    for (int k = 0; k < 2; k++) begin
      b.matched[k] = -1;
      if (b.miss || !is_branch_slot(b.seen, k)) continue;
      b.matched[k] = shadow_match(b.pc + vaddr_t'(2 * b.seen.slot[k].offset));
    end
    blocks[s2_id] = b;
    if (!b.correct || b.miss) return;

    // Expected indexes now, before the block's own bits
    for (int k = 0; k < 2; k++) begin
      if (b.matched[k] < 0) continue;
      b.golden_index0[k] = expected_index0(golden_window(b.matched[k]), 5'(b.matched[k]));
      b.golden_index1[k] = expected_index1(golden_window(b.matched[k]), 5'(b.matched[k]));
    end
    blocks[s2_id] = b;
    block_appends(b.seen, b.s2_dir, slot_list, bit_list);
    foreach (slot_list[i]) if (b.matched[slot_list[i]] >= 0) golden[b.matched[slot_list[i]]].push_back(bit_list[i]);
    if (verbose) $display("[%0d] golden s2 of block %0d %h: slots %p bits %p entries %p", cycle, b.id, b.pc, slot_list, bit_list, b.matched);
  endfunction

  function automatic void golden_override();
    block_t b;
    int     slot_list[$];
    bit     bit_list[$];
    b = blocks[s3_id];
    if (!b.correct || b.miss) return;
    golden_truncate(b);
    block_appends(b.seen, s3_taken, slot_list, bit_list);
    foreach (slot_list[i]) if (b.matched[slot_list[i]] >= 0) golden[b.matched[slot_list[i]]].push_back(bit_list[i]);
    if (verbose) $display("[%0d] golden override of block %0d %h: slots %p bits %p", cycle, b.id, b.pc, slot_list, bit_list);
  endfunction

  function automatic void golden_restart();
    block_t b;
    vaddr_t address[$];
    bit     value[$];
    b = restart_block;
    golden_truncate(b);
    for (int k = 0; k < 2; k++)
      if (restart_slot_valid[k] && restart_slot_offset[k] < restart_cfi_offset) begin
        address.push_back(restart_start_pc + vaddr_t'(2 * restart_slot_offset[k]));
        value.push_back(1'b0);
      end
    if (restart_cfi_valid && restart_cfi_kind == CFI_BRANCH) begin
      address.push_back(restart_cfi_pc);
      value.push_back(restart_cfi_taken);
    end
    for (int i = 0; i < address.size() && i < 2; i++) begin
      int e;
      e = shadow_match(address[i]);
      if (e >= 0) golden[e].push_back(value[i]);
      if (verbose) $display("[%0d] golden restart of block %0d: %h bit %b entry %0d", cycle, b.id, address[i], value[i], e);
    end
  endfunction

  // Allocation of the shadow tags. Matches and useful bits are those at the
  // start of the cycle, and an allocation beats a useful set, which beats
  // the clear of an examined entry.
  function automatic void shadow_train();
    int          match_before[2];
    bit          names[2];
    bit          tried;
    logic [13:0] tried_tag;
    bit          set_useful[ENTRIES];
    bit          clear_useful[ENTRIES];
    bit          allocated[ENTRIES];
    for (int e = 0; e < ENTRIES; e++) begin
      set_useful[e] = 1'b0;
      clear_useful[e] = 1'b0;
      allocated[e] = 1'b0;
    end
    for (int k = 0; k < 2; k++) begin
      logic [META_SLOT_BITS-1:0] m;
      m = train_meta[META_SLOT_BITS*k+:META_SLOT_BITS];
      match_before[k] = shadow_match(train_pc + vaddr_t'(2 * train_offset[k]));
      names[k] = m[33] && m[32:29] == train_offset[k];
      if (train_br_valid[k] && names[k] && m[28] && m[1] && m[2] == train_br_taken[k]) set_useful[m[27:23]] = 1'b1;
    end
    tried = 1'b0;
    tried_tag = '0;
    for (int k = 0; k < 2; k++) begin
      logic [13:0] tag;
      tag = ltag(train_pc + vaddr_t'(2 * train_offset[k]));
      if (!train_br_valid[k] || match_before[k] >= 0) continue;
      if (names[k] && train_meta[META_SLOT_BITS*k] == train_br_taken[k]) continue;
      if (k == 1 && tried && tried_tag == tag) continue;
      tried = 1'b1;
      tried_tag = tag;
      if (shadow_useful[shadow_victim]) begin
        clear_useful[shadow_victim] = 1'b1;
      end else begin
        allocated[shadow_victim] = 1'b1;
        shadow_valid[shadow_victim] = 1'b1;
        shadow_tag[shadow_victim] = tag;
      end
      shadow_victim = (shadow_victim + 1) % ENTRIES;
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (allocated[e]) shadow_useful[e] = 1'b0;
      else if (set_useful[e]) shadow_useful[e] = 1'b1;
      else if (clear_useful[e]) shadow_useful[e] = 1'b0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Redirects and commits
  // ---------------------------------------------------------------------------

  function automatic int ftq_position(int unsigned id);
    foreach (ftq[i]) if (ftq[i] == id) return i;
    return -1;
  endfunction

  // Drop every block younger than the one at position
  function automatic void drop_younger(int position);
    while (ftq.size() > position + 1) begin
      int unsigned id;
      block_t      b;
      id = ftq.pop_back();
      b = blocks[id];
      b.live = 1'b0;
      blocks[id] = b;
    end
  endfunction

  // Instances in flight of the sites of a block, itself included
  function automatic int unsigned crowd_of(block_t r);
    int unsigned most;
    most = 0;
    for (int k = 0; k < 2; k++) begin
      int unsigned count;
      if (r.slot_site[k] < 0) continue;
      count = 0;
      foreach (ftq[i]) begin
        block_t b;
        b = blocks[ftq[i]];
        if (b.slot_site[0] == r.slot_site[k] || b.slot_site[1] == r.slot_site[k]) count++;
      end
      if (count > most) most = count;
    end
    return most;
  endfunction

  // The first slot at which a correct-path block's final directions go wrong
  function automatic int wrong_slot(block_t b);
    for (int k = 0; k < 2; k++) begin
      bit predicted;
      if (!b.executed[k]) continue;
      predicted = !b.miss && b.seen_slot[k] >= 0 && slot_taken(b.seen, b.seen_slot[k], b.final_dir);
      if (predicted != b.truth[k]) return k;
      if (b.truth[k]) return -1;
    end
    return -1;
  endfunction

  // Start a kill of this cycle for a mispredicted block or a replay
  function automatic void kill_for(int unsigned id, bit replay, int unsigned slot_or_offset);
    block_t    b;
    redirect_t r;
    int        position;
    b = blocks[id];
    position = ftq_position(id);
    r = '{default: 0};
    r.id = id;
    r.replay = replay;
    if (replay) begin
      r.offset = slot_or_offset;
      r.continue_pc = b.pc + vaddr_t'(2 * r.offset);
      r.continue_cursor = b.cursor_start;
      for (int k = 0; k < 2; k++)
        if (b.executed[k] && b.entry.slot[k].offset < r.offset) r.continue_cursor++;
    end else begin
      site_t s;
      r.cfi_slot = slot_or_offset;
      s = sites[b.slot_site[r.cfi_slot]];
      r.offset = b.entry.slot[r.cfi_slot].offset;
      r.continue_pc = b.truth[r.cfi_slot] ? s.target : s.pc + 4;
      r.continue_cursor = b.slot_step[r.cfi_slot] + 1;
    end
    if (crowd_of(b) >= 3) cover_restart_crowded++;
    if (ftq.size() >= FTQ_DEPTH) cover_full_queue_restart++;
    if (s2_id != 0) cover_kill_s2++;
    if (mispredict_pending && ftq_position(mispredict_id) > position) mispredict_pending = 1'b0;
    drop_younger(position);
    kill_now = 1'b1;
    kill_info = r;
    if (!replay) mispredict_pending = 1'b0;
  endfunction

  // Pick this cycle's kill, if any
  function automatic void choose_kill();
    // A second restart right after a restart, at an older block
    if (restart_now) begin
      if (ftq.size() > 1 && rng.permille(back_to_back_permille)) begin
        block_t b;
        b = blocks[ftq[rng.below(ftq.size() - 1)]];
        if (b.s3_done && b.correct && replay_offset_ok(b)) begin
          kill_for(b.id, 1'b1, replay_offset(b));
          cover_back_to_back++;
        end
      end
      return;
    end
    if (mispredict_pending && cycle >= mispredict_due) begin
      block_t b;
      b = blocks[mispredict_id];
      kill_for(mispredict_id, 1'b0, wrong_slot(b));
      return;
    end

    // Replay of a correct block past s3, or an episode with the queue full.
    // The local stall can keep the queue from filling, so an episode also
    // ends after a while.
    if (full_queue_episode) episode_age++;
    if (full_queue_episode && (ftq.size() >= FTQ_DEPTH || episode_age > 400)) begin
      int unsigned position;
      position = rng.chance(50) ? 0 : ftq.size() - 1;
      for (int i = position; i >= 0; i--) begin
        block_t b;
        b = blocks[ftq[i]];
        if (b.s3_done && b.correct && !(mispredict_pending && mispredict_id == b.id) && replay_offset_ok(b)) begin
          kill_for(b.id, 1'b1, replay_offset(b));
          full_queue_episode = 1'b0;
          hold_left = 0;
          return;
        end
      end
      for (int i = 0; i < ftq.size(); i++) begin
        block_t b;
        b = blocks[ftq[i]];
        if (b.s3_done && b.correct && !(mispredict_pending && mispredict_id == b.id) && replay_offset_ok(b)) begin
          kill_for(b.id, 1'b1, replay_offset(b));
          full_queue_episode = 1'b0;
          hold_left = 0;
          return;
        end
      end
    end
    if (full_queue_episode && episode_age > 800) full_queue_episode = 1'b0;
    if (ftq.size() > 0 && rng.permille(replay_permille)) begin
      block_t b;
      b = blocks[ftq[rng.chance(30) ? 0 : rng.below(ftq.size())]];
      if (b.s3_done && b.correct && !(mispredict_pending && mispredict_id == b.id) && replay_offset_ok(b))
        kill_for(b.id, 1'b1, replay_offset(b));
    end
  endfunction

  // A replay refetches an op after the block start and no later than its taken slot
  function automatic int unsigned replay_limit(block_t b);
    for (int k = 0; k < 2; k++) if (b.executed[k] && b.truth[k]) return b.entry.slot[k].offset;
    return b.span - 2;
  endfunction

  function automatic bit replay_offset_ok(block_t b);
    return !b.miss && !b.cut && replay_limit(b) >= 2;
  endfunction

  function automatic int unsigned replay_offset(block_t b);
    return 2 * rng.range(1, replay_limit(b) / 2);
  endfunction

  // Slots a block commits, given the kill that cut it
  function automatic logic [1:0] committed_slots(block_t b, bit cut, redirect_t r);
    logic [1:0] slots;
    slots = '0;
    for (int k = 0; k < 2; k++) begin
      if (!b.executed[k]) continue;
      if (b.miss ? sites[b.slot_site[k]].jump : !is_branch_slot(b.entry, k)) continue;
      if (cut && r.replay && b.entry.slot[k].offset >= r.offset) continue;
      if (cut && !r.replay && k > r.cfi_slot) continue;
      slots[k] = 1'b1;
    end
    return slots;
  endfunction

  function automatic void drive_packet(block_t b);
    train_valid = 1'b1;
    train_pc = b.pc;
    for (int k = 0; k < 2; k++) train_offset[k] = b.slot_site[k] >= 0 ? 4'((sites[b.slot_site[k]].pc - b.pc) / 2) : 4'd0;
    train_br_valid = b.commit_valid;
    train_br_taken = b.truth & b.commit_valid;
    train_ptr = b.snapshot;
    train_meta = b.meta;
    cover_packets++;
  endfunction

  function automatic void choose_packet();
    block_t b;
    if (hold_left > 0) begin
      hold_left--;
      return;
    end
    if (full_queue_episode) return;
    if (rng.permille(commit_hold_permille)) hold_left = rng.range(1, commit_hold_max);
    if (ftq.size() == 0) return;
    b = blocks[ftq[0]];
    if (!b.s3_done || cycle < b.commit_ready) return;
    if (mispredict_pending && mispredict_id == b.id) return;
    if (kill_now && kill_info.id == b.id) return;
    if (!b.correct) begin
      fail($sformatf("testbench: wrong-path block %h is the oldest in flight", b.pc));
      return;
    end
    if (b.commit_valid === 2'bxx) b.commit_valid = committed_slots(b, 1'b0, kill_info);
    drive_packet(b);
    if (b.stale && b.commit_valid[0] && b.meta[28]) cover_stale_packets++;
    void'(ftq.pop_front());
    blocks.delete(b.id);
    commits_since_episode++;
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle of stimulus
  // ---------------------------------------------------------------------------

  function automatic void idle_inputs();
    s2_block = 1'b0;
    s3_override = 1'b0;
    restart_valid = 1'b0;
    train_valid = 1'b0;
    train_br_valid = '0;
  endfunction

  // First half: stages move, restart, kill and packet
  function automatic void drive_first();
    block_t b;
    idle_inputs();
    override_now = 1'b0;
    enqueue_now = 1'b0;
    packet_now = 1'b0;

    // Stages: the block enqueued last cycle is in s2, the s2 block in s3
    s3_id = s2_id;
    s2_id = enqueue_id;
    enqueue_id = 0;
    if (s3_id != 0) begin
      b = blocks[s3_id];
      b.s3_cycle = cycle;
      blocks[s3_id] = b;
    end

    // Restart after a kill
    restart_now = kill_now;
    kill_now = 1'b0;
    if (restart_now) begin
      restart_info = kill_info;
      b = blocks[restart_info.id];
      if (s2_id != 0 || (s3_id != 0 && blocks[s3_id].live))
        fail("testbench: a live block in s2 or s3 in a restart cycle");
      restart_valid = 1'b1;
      restart_ptr = b.snapshot;
      restart_start_pc = b.pc;
      for (int k = 0; k < 2; k++) begin
        restart_slot_valid[k] = b.seen.slot[k].valid && !b.miss;
        restart_slot_offset[k] = b.miss ? 4'd0 : 4'(b.seen.slot[k].offset);
      end
      restart_cfi_offset = 4'(restart_info.offset);
      restart_cfi_valid = !restart_info.replay;
      restart_cfi_taken = restart_info.replay ? 1'b0 : b.truth[restart_info.cfi_slot];
      restart_cfi_kind = restart_info.replay ? CFI_NONE :
          sites[b.slot_site[restart_info.cfi_slot]].jump ? CFI_JAL : CFI_BRANCH;
      restart_cfi_pc = b.pc + vaddr_t'(2 * restart_info.offset);
      b.commit_valid = committed_slots(b, 1'b1, restart_info);
      b.cut = 1'b1;
      blocks[restart_info.id] = b;
      restart_block = b;
      fetch_pc = restart_info.continue_pc;
      correct_cursor = restart_info.continue_cursor;
      path_ok = 1'b1;
      cover_restarts++;
      if (restart_info.replay) cover_restart_replay++;
      s2_id = 0;
      s3_id = 0;
    end

    // s2 inputs
    if (s2_id != 0) begin
      b = blocks[s2_id];
      b.s2_cycle = cycle;
      blocks[s2_id] = b;
      s2_block = 1'b1;
      s2_pc = b.pc;
      s2_ftb_hit = !b.miss;
      s2_entry = b.miss ? ftb_entry_t'({4{rng.next()}}) : b.seen;
      s2_dir = b.s2_dir;
      note_slots(b);
    end

    // s3 inputs
    if (s3_id != 0) begin
      b = blocks[s3_id];
      s3_tsc_taken = b.tsc;
    end

    // Enable
    if (rng.permille(cfg_toggle_permille)) begin
      cfg_local = !cfg_local;
      cover_cfg_toggles++;
    end

    choose_kill();
    choose_packet();
  endfunction

  // Second half: the s3 decision from the unit's direction, then enqueue
  function automatic void drive_second();
    block_t b;
    if (s3_id != 0 && blocks[s3_id].live && !kill_now && !restart_now) begin
      b = blocks[s3_id];
      b.final_dir = s3_taken;
      b.final_next = b.miss ? b.s2_next : predicted_next(b, s3_taken);
      b.s3_done = 1'b1;
      b.commit_ready = cycle + rng.range(commit_min, commit_max);
      b.commit_valid = 2'bxx;
      if (b.final_next != b.s2_next || b.target_override) begin
        override_now = 1'b1;
        s3_override = 1'b1;
        cover_override++;
        if (b.correct) cover_override_correct++;
        if (s2_id != 0) begin
          block_t dropped;
          if (ftq.size() == 0 || ftq[ftq.size()-1] != s2_id) fail("testbench: the s2 block is not the youngest");
          dropped = blocks[s2_id];
          dropped.live = 1'b0;
          blocks[s2_id] = dropped;
          void'(ftq.pop_back());
        end
        fetch_pc = b.final_next;
        if (b.correct) correct_cursor = b.cursor_end;
        path_ok = b.correct && b.final_next == b.true_next;
      end
      if (b.correct && !mispredict_pending && b.final_next != b.true_next) begin
        b.mispredicted = 1'b1;
        mispredict_pending = 1'b1;
        mispredict_id = b.id;
        mispredict_due = cycle + rng.range(resolve_min, resolve_max);
      end
      blocks[s3_id] = b;
    end

    // Enqueue along the path
    if (traffic_on && !kill_now && !restart_now && !override_now && full !== 1'b1 && ftq.size() < FTQ_DEPTH &&
        rng.chance(enqueue_percent)) begin
      b = fetch_block();
      b.live = 1'b1;
      blocks[b.id] = b;
      ftq.push_back(b.id);
      enqueue_now = 1'b1;
      enqueue_id = b.id;
      fetch_pc = b.s2_next;
      if (b.correct) correct_cursor = b.cursor_end;
      path_ok = b.correct && b.s2_next == b.true_next;
      if (ftq.size() > most_in_flight) most_in_flight = ftq.size();
    end
    if (ftq.size() >= FTQ_DEPTH) cover_full_queue++;
    if (full_queue_every != 0 && !full_queue_episode && commits_since_episode >= full_queue_every) begin
      full_queue_episode = 1'b1;
      commits_since_episode = 0;
      episode_age = 0;
    end
  endfunction

  // Sites seen in both slots and in two blocks
  function automatic void note_slots(block_t b);
    for (int k = 0; k < 2; k++) begin
      int s;
      s = b.seen_site[k];
      if (s < 0 || b.miss) continue;
      if (!seen_slot.exists(s)) seen_slot[s] = '{0, 0};
      if (!seen_slot[s][k]) begin
        seen_slot[s][k] = 1'b1;
        if (seen_slot[s][0] && seen_slot[s][1]) cover_slot_move++;
      end
      if (!seen_block.exists(s)) seen_block[s] = b.pc;
      else if (seen_block[s] != b.pc && !seen_two.exists(s)) begin
        seen_two[s] = 1'b1;
        cover_two_blocks++;
      end
      for (int t = 0; t < sites.size(); t++)
        if (t != s && ltag(sites[t].pc) == ltag(sites[s].pc) && !sites[t].jump && k == 0) begin
          cover_alias++;
          break;
        end
    end
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      edge_work();
      cycle++;
      #1;
      if (traffic_on) drive_first();
      #1;
      if (traffic_on) drive_second();
    end
  end

  // ---------------------------------------------------------------------------
  // Reset and run control
  // ---------------------------------------------------------------------------

  task automatic run_cycles(int unsigned count);
    repeat (count) @(posedge clk);
    #3;
  endtask

  function automatic void forget_traffic();
    blocks.delete();
    ftq.delete();
    s2_id = 0;
    s3_id = 0;
    enqueue_id = 0;
    enqueue_now = 1'b0;
    kill_now = 1'b0;
    restart_now = 1'b0;
    mispredict_pending = 1'b0;
    hold_left = 0;
    full_queue_episode = 1'b0;
    restart_program();
    fetch_pc = start_pc;
    correct_cursor = 0;
    path_ok = 1'b1;
    golden_reset();
  endfunction

  task automatic reset_unit(int unsigned cycles);
    traffic_on = 1'b0;
    #0;
    rst_n = 1'b0;
    idle_inputs();
    for (int unsigned i = 0; i < cycles; i++) begin
      // Junk on the inputs, which reset ignores
      s2_block = 1'(rng.below(2));
      s2_pc = vaddr_t'(rng.next());
      s3_override = 1'(rng.below(2));
      restart_valid = 1'(rng.below(2));
      train_valid = 1'(rng.below(2));
      train_ptr = {6{32'(rng.next())}};
      run_cycles(1);
    end
    rst_n = 1'b1;
    idle_inputs();
    forget_traffic();
    traffic_on = 1'b1;
  endtask

  // Stop fetching and let every block commit
  task automatic drain();
    int unsigned waited;
    int unsigned saved;
    saved = enqueue_percent;
    enqueue_percent = 0;
    waited = 0;
    while ((ftq.size() > 0 || kill_now || restart_now) && waited < 20000) begin
      if (mispredict_pending) mispredict_due = cycle;
      hold_left = 0;
      full_queue_episode = 1'b0;
      run_cycles(1);
      waited++;
    end
    if (waited >= 20000) fail("traffic did not drain within 20,000 cycles");
    enqueue_percent = saved;
  endtask
