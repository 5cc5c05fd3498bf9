// BPU testbench reference

package lvf_bpu_tb_pkg;

  import lvf_pkg::*;
  import lvf_tb_common_pkg::*;
  import lvf_bpu_pkg::*;

  localparam int unsigned HIST_BITS = 512;
  localparam int unsigned NO_PATTERN = 32'hffff_ffff;

  // Offset of the random streams
  localparam longint unsigned RNG_OFFSET = 64'h6A09_E667_F3BC_C909;

  // ---------------------------------------------------------------------------
  // Program: instructions by PC, branch outcome patterns, indirect targets
  // ---------------------------------------------------------------------------

  typedef enum int {
    PAT_NEVER,
    PAT_ALWAYS,
    PAT_PERIODIC,
    PAT_LOOP,
    PAT_EARLY,
    PAT_RANDOM
  } pattern_kind_e;

  typedef struct {
    pattern_kind_e   kind;
    int unsigned     period;
    longint unsigned bits;
    int unsigned     trips;
    int unsigned     percent;
    bit              flip;
  } pattern_t;

  typedef struct {
    int unsigned parcels;
    cfi_kind_e   kind;
    bit          is_call;
    bit          is_ret;
    vaddr_t      target;
    int unsigned pattern;
    int unsigned table_base;
    int unsigned table_size;
  } inst_t;

  class program_t;
    inst_t       code[vaddr_t];
    pattern_t    patterns[$];
    vaddr_t      table_targets[$];
    vaddr_t      entry_pc;

    function void clear();
      code.delete();
      patterns.delete();
      table_targets.delete();
    endfunction

    // Code outside the layout reads as 4-byte plain ops
    function inst_t fetch(vaddr_t pc);
      inst_t inst;
      if (code.exists(pc)) return code[pc];
      inst = '{parcels: 2, kind: CFI_NONE, is_call: 0, is_ret: 0, target: '0, pattern: NO_PATTERN,
               table_base: 0, table_size: 0};
      return inst;
    endfunction

    function void add_op(vaddr_t pc, int unsigned parcels);
      inst_t inst;
      inst = '{parcels: parcels, kind: CFI_NONE, is_call: 0, is_ret: 0, target: '0, pattern: NO_PATTERN,
               table_base: 0, table_size: 0};
      code[pc] = inst;
    endfunction

    function int unsigned add_pattern(pattern_kind_e kind, int unsigned period, longint unsigned bits,
                                      int unsigned trips, int unsigned percent);
      pattern_t pattern;
      pattern = '{kind: kind, period: period, bits: bits, trips: trips, percent: percent, flip: 0};
      patterns.push_back(pattern);
      return patterns.size() - 1;
    endfunction

    function void add_branch(vaddr_t pc, vaddr_t target, int unsigned pattern, int unsigned parcels = 2);
      inst_t inst;
      inst = '{parcels: parcels, kind: CFI_BRANCH, is_call: 0, is_ret: 0, target: target, pattern: pattern,
               table_base: 0, table_size: 0};
      code[pc] = inst;
    endfunction

    function void add_jal(vaddr_t pc, vaddr_t target, bit is_call = 0, int unsigned parcels = 2);
      inst_t inst;
      inst = '{parcels: parcels, kind: CFI_JAL, is_call: is_call, is_ret: 0, target: target, pattern: NO_PATTERN,
               table_base: 0, table_size: 0};
      code[pc] = inst;
    endfunction

    function void add_jalr(vaddr_t pc, vaddr_t targets[$], bit is_call, bit is_ret);
      inst_t inst;
      inst = '{parcels: 2, kind: CFI_JALR, is_call: is_call, is_ret: is_ret, target: '0,
               pattern: patterns.size(), table_base: table_targets.size(), table_size: targets.size()};
      foreach (targets[i]) table_targets.push_back(targets[i]);
      void'(add_pattern(PAT_ALWAYS, 1, 0, 0, 0));
      code[pc] = inst;
    endfunction

    // Fill [pc, pc + bytes) with plain 4-byte ops
    function void fill_ops(vaddr_t pc, int unsigned bytes);
      for (int unsigned at = 0; at + 4 <= bytes; at += 4) add_op(pc + vaddr_t'(at), 2);
    endfunction
  endclass

  // Architectural state on the real path
  class arch_t;
    vaddr_t      pc;
    int unsigned executed[int unsigned];
    vaddr_t      stack[$];
    tb_rng       rng;

    function new(longint unsigned seed);
      rng = new(seed, RNG_OFFSET);
    endfunction

    function void reset(vaddr_t start);
      pc = start;
      executed.delete();
      stack.delete();
    endfunction

    function bit branch_outcome(program_t prog, int unsigned pattern);
      int unsigned count;
      bit taken;
      count = executed.exists(pattern) ? executed[pattern] : 0;
      case (prog.patterns[pattern].kind)
        PAT_NEVER:    taken = 1'b0;
        PAT_ALWAYS:   taken = 1'b1;
        PAT_PERIODIC: taken = prog.patterns[pattern].bits[count%prog.patterns[pattern].period];
        PAT_LOOP:     taken = (count % prog.patterns[pattern].trips) != prog.patterns[pattern].trips - 1;
        PAT_EARLY:    taken = count < prog.patterns[pattern].trips;
        default:      taken = rng.chance(prog.patterns[pattern].percent);
      endcase
      if (prog.patterns[pattern].flip) begin
        taken = !taken;
        prog.patterns[pattern].flip = 1'b0;
      end
      executed[pattern] = count + 1;
      return taken;
    endfunction

    // Execute the instruction at pc
    function void step(program_t prog, output inst_t inst, output bit taken, output vaddr_t next);
      vaddr_t fall;
      int unsigned count;
      inst = prog.fetch(pc);
      fall = pc + vaddr_t'(2 * inst.parcels);
      taken = 1'b0;
      next = fall;
      case (inst.kind)
        CFI_BRANCH: begin
          taken = branch_outcome(prog, inst.pattern);
          if (taken) next = inst.target;
        end
        CFI_JAL: begin
          taken = 1'b1;
          next = inst.target;
        end
        CFI_JALR: begin
          taken = 1'b1;
          if (inst.is_ret && stack.size() > 0) begin
            next = stack.pop_back();
          end else begin
            count = executed.exists(inst.pattern) ? executed[inst.pattern] : 0;
            next = inst.table_size > 0 ? prog.table_targets[inst.table_base+count%inst.table_size] : fall;
            executed[inst.pattern] = count + 1;
          end
        end
        default: ;
      endcase
      if (inst.kind != CFI_NONE && inst.kind != CFI_BRANCH && inst.is_call) begin
        stack.push_back(fall);
        if (stack.size() > 64) void'(stack.pop_front());
      end
      pc = next;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Check stage: the block end found in the code, as the IFU does it
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic          redirect;
    ifu_redirect_e reason;
    offset_t       offset;
    logic          taken;
    vaddr_t        target;
    logic          false_hit;
    pd_block_t     pd;
    logic [15:0]   op_valid;
    logic          spill;
    logic          stopped;
  } check_t;

  function automatic check_t ifu_check(program_t prog, block_pred_t pred, bit skip);
    check_t result;
    int unsigned parcel;
    int unsigned limit;
    int unsigned last;
    int unsigned last_parcels;
    bit any;
    inst_t inst;

    result = '0;
    parcel = skip ? 1 : 0;
    if (pred.taken) limit = int'(pred.taken_offset) + 1;
    else limit = pred.fall_through > 16 ? 16 : int'(pred.fall_through);
    any = 1'b0;
    last = 0;
    last_parcels = 0;

    while (parcel < limit && !result.stopped) begin
      inst = prog.fetch(pred.start_pc + vaddr_t'(2 * parcel));
      any = 1'b1;
      last = parcel;
      last_parcels = inst.parcels;
      result.op_valid[parcel] = 1'b1;
      result.pd.op_start[parcel] = 1'b1;
      result.pd.is_rvc[parcel] = inst.parcels == 1;
      result.pd.cfi_kind[parcel] = inst.kind;
      result.pd.is_call[parcel] = inst.is_call;
      result.pd.is_ret[parcel] = inst.is_ret;
      if (inst.kind == CFI_JAL) begin
        result.pd.jal_valid = 1'b1;
        result.pd.jal_offset = offset_t'(parcel);
        result.pd.jal_target = inst.target;
      end else begin
        result.pd.jal_valid = 1'b0;
      end

      // Select the stop rule of this instruction
      if (pred.taken && parcel <= pred.taken_offset && pred.taken_offset < parcel + inst.parcels) begin
        result.stopped = 1'b1;
        if (parcel != pred.taken_offset || inst.kind == CFI_NONE) begin
          result.redirect = 1'b1;
          result.reason = IFU_RD_FALSE_HIT;
          result.false_hit = 1'b1;
          result.taken = 1'b0;
          result.target = pred.start_pc + vaddr_t'(2 * (parcel + inst.parcels));
        end else if (inst.kind != CFI_JALR && inst.target != pred.next_pc) begin
          result.redirect = 1'b1;
          result.reason = IFU_RD_BAD_TARGET;
          result.taken = 1'b1;
          result.target = inst.target;
        end
      end else if (inst.kind == CFI_JAL) begin
        result.stopped = 1'b1;
        result.redirect = 1'b1;
        result.reason = IFU_RD_MISSED_JAL;
        result.taken = 1'b1;
        result.target = inst.target;
      end else if (inst.kind == CFI_JALR) begin
        result.stopped = 1'b1;
      end
      parcel += inst.parcels;
    end

    // A taken prediction whose parcel no instruction holds is a false hit too
    if (pred.taken && !result.stopped && any) begin
      result.redirect = 1'b1;
      result.reason = IFU_RD_FALSE_HIT;
      result.false_hit = 1'b1;
      result.taken = 1'b0;
      result.target = pred.start_pc + vaddr_t'(2 * (last + last_parcels));
    end

    // Not-taken end that cuts an instruction, or the spill case
    if (!pred.taken && !result.stopped && any) begin
      int unsigned ends;
      ends = last + last_parcels;
      if (ends != pred.fall_through && !(pred.fall_through == 16 && ends == 17)) begin
        result.redirect = 1'b1;
        result.reason = IFU_RD_CUT_END;
        result.false_hit = 1'b1;
        result.taken = 1'b0;
        result.target = pred.start_pc + vaddr_t'(2 * ends);
      end
      result.spill = pred.fall_through == 16 && ends == 17;
    end
    result.offset = offset_t'(last);
    if (!result.pd.jal_valid) begin
      result.pd.jal_offset = '0;
      result.pd.jal_target = '0;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Commit unit: FTB entry build and training packet
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic          valid;
    vaddr_t        start_pc;
    bpu_snapshot_t snapshot;
    bpu_meta_t     meta;
    logic          old_hit;
    ftb_entry_t    old_entry;
    logic          ftb_write;
    ftb_entry_t    new_entry;
    logic [1:0]    br_valid;
    logic [1:0]    br_taken;
    logic          cfi_valid;
    logic          cfi_taken;
    offset_t       cfi_offset;
    cfi_kind_e     cfi_kind;
    logic          cfi_is_call;
    logic          cfi_is_ret;
    logic          cfi_is_rvc;
    vaddr_t        cfi_target;
    logic          mispredict;
    logic          false_hit;
    block_pred_t   pred;
    longint unsigned read_cycle;
  } packet_t;

  // The FTQ head as the commit unit reads it
  typedef struct packed {
    block_pred_t   pred;
    bpu_snapshot_t snapshot;
    bpu_meta_t     meta;
    logic          ftb_hit;
    ftb_entry_t    ftb_entry;
    logic          false_hit;
    pd_block_t     pd;
    logic          resolved;
    logic          resolved_taken;
    offset_t       resolved_offset;
    vaddr_t        resolved_target;
    logic [15:0]   mispredict;
  } head_t;

  function automatic bit is_jump(cfi_kind_e kind);
    return kind == CFI_JAL || kind == CFI_JALR;
  endfunction

  function automatic packet_t build_packet(head_t head);
    packet_t     packet;
    int unsigned exec_end;
    bit          end_valid;
    int unsigned end_offset;
    bit          end_taken;
    vaddr_t      end_target;
    bit          rebuild;
    ftb_slot_t   list[$];
    ftb_slot_t   slot;
    block_end_t  fall_through;
    bit          jump_placed;
    bit          evicted;
    int          found;
    ftb_entry_t  entry;

    // Block end
    end_valid = 1'b0;
    end_offset = 0;
    end_taken = 1'b0;
    end_target = '0;
    if (head.resolved && head.mispredict[head.resolved_offset]) begin
      exec_end = int'(head.resolved_offset) + 1;
      end_valid = 1'b1;
      end_offset = head.resolved_offset;
      end_taken = head.resolved_taken;
      end_target = head.resolved_target;
    end else if (head.resolved) begin
      exec_end = head.resolved_offset;
    end else if (head.pred.taken) begin
      exec_end = int'(head.pred.taken_offset) + 1;
      end_valid = 1'b1;
      end_offset = head.pred.taken_offset;
      end_taken = 1'b1;
      end_target = head.pred.next_pc;
    end else begin
      exec_end = head.pred.fall_through > 16 ? 16 : int'(head.pred.fall_through);
    end
    if (end_valid && !(head.pd.op_start[end_offset] && head.pd.cfi_kind[end_offset] != CFI_NONE)) end_valid = 1'b0;

    // Starting list: the entry as predicted, or a rebuild from the predecode results
    rebuild = !head.ftb_hit || head.false_hit;
    jump_placed = 1'b0;
    evicted = 1'b0;
    if (!rebuild) begin
      fall_through = head.ftb_entry.fall_through;
      for (int k = 0; k < 2; k++) if (head.ftb_entry.slot[k].valid) list.push_back(head.ftb_entry.slot[k]);
    end else begin
      fall_through = block_end_t'(16);
      for (int unsigned p = 0; p < exec_end; p++) begin
        if (head.pd.op_start[p] && is_jump(head.pd.cfi_kind[p])) begin
          slot = '0;
          slot.valid = 1'b1;
          slot.offset = offset_t'(p);
          slot.is_rvc = head.pd.is_rvc[p];
          slot.kind = head.pd.cfi_kind[p];
          slot.is_call = head.pd.is_call[p];
          slot.is_ret = head.pd.is_ret[p];
          if (head.pd.cfi_kind[p] == CFI_JAL && head.pd.jal_valid && head.pd.jal_offset == p) begin
            slot.target = head.pd.jal_target;
            list.push_back(slot);
            jump_placed = 1'b1;
          end else if (end_valid && end_taken && end_offset == p) begin
            slot.target = end_target;
            list.push_back(slot);
            jump_placed = 1'b1;
          end
          break;
        end
      end
    end

    // Merge the taken end cfi
    if (end_valid && end_taken) begin
      found = -1;
      foreach (list[i]) if (list[i].offset == end_offset) found = i;
      if (found >= 0 && is_jump(list[found].kind) == is_jump(head.pd.cfi_kind[end_offset])) begin
        list[found].kind = head.pd.cfi_kind[end_offset];
        list[found].is_rvc = head.pd.is_rvc[end_offset];
        list[found].is_call = head.pd.is_call[end_offset];
        list[found].is_ret = head.pd.is_ret[end_offset];
        if (!head.pd.is_ret[end_offset]) list[found].target = end_target;
      end else begin
        if (found >= 0) list.delete(found);
        slot = '0;
        slot.valid = 1'b1;
        slot.offset = offset_t'(end_offset);
        slot.is_rvc = head.pd.is_rvc[end_offset];
        slot.kind = head.pd.cfi_kind[end_offset];
        slot.is_call = head.pd.is_call[end_offset];
        slot.is_ret = head.pd.is_ret[end_offset];
        slot.always_taken = !is_jump(slot.kind);
        slot.target = end_target;
        found = list.size();
        foreach (list[i]) if (list[i].offset > end_offset && found == list.size()) found = i;
        list.insert(found, slot);
        if (is_jump(slot.kind)) jump_placed = 1'b1;
      end
    end

    // Clear always_taken on a branch that executed and was not taken
    foreach (list[i]) begin
      if (list[i].kind == CFI_BRANCH && list[i].offset < exec_end &&
          !(end_valid && end_taken && list[i].offset == end_offset))
        list[i].always_taken = 1'b0;
    end

    // Drop anything after a jump, then evict a third slot
    foreach (list[i]) begin
      if (is_jump(list[i].kind)) begin
        while (list.size() > i + 1) void'(list.pop_back());
        break;
      end
    end
    if (list.size() > 2) begin
      fall_through = block_end_t'(list[2].offset);
      evicted = 1'b1;
      while (list.size() > 2) void'(list.pop_back());
    end
    if (!evicted && jump_placed) begin
      foreach (list[i]) begin
        if (is_jump(list[i].kind)) fall_through = block_end_t'(list[i].offset + (list[i].is_rvc ? 1 : 2));
      end
    end

    // Place the slots: slot 0 a branch only, slot 1 a branch or a jump
    entry = rebuild ? '0 : head.ftb_entry;
    entry.slot[0].valid = 1'b0;
    entry.slot[1].valid = 1'b0;
    if (list.size() == 2) begin
      entry.slot[0] = list[0];
      entry.slot[1] = list[1];
    end else if (list.size() == 1) begin
      if (is_jump(list[0].kind)) entry.slot[1] = list[0];
      else entry.slot[0] = list[0];
    end
    entry.slot[0].is_call = 1'b0;
    entry.slot[0].is_ret = 1'b0;
    entry.fall_through = fall_through;
    entry.valid = entry.slot[0].valid || entry.slot[1].valid;

    // Training packet
    packet = '0;
    packet.valid = 1'b1;
    packet.start_pc = head.pred.start_pc;
    packet.snapshot = head.snapshot;
    packet.meta = head.meta;
    packet.pred = head.pred;
    packet.old_hit = head.ftb_hit;
    packet.old_entry = head.ftb_entry;
    packet.new_entry = entry;
    if (!head.ftb_hit) packet.ftb_write = entry.valid;
    else if (head.false_hit) packet.ftb_write = 1'b1;
    else packet.ftb_write = entry != head.ftb_entry;
    for (int k = 0; k < 2; k++) begin
      packet.br_valid[k] = entry.slot[k].valid && entry.slot[k].kind == CFI_BRANCH && entry.slot[k].offset < exec_end;
      packet.br_taken[k] = packet.br_valid[k] && end_valid && end_taken && entry.slot[k].offset == end_offset;
    end
    packet.cfi_valid = end_valid;
    if (end_valid) begin
      packet.cfi_taken = end_taken;
      packet.cfi_offset = offset_t'(end_offset);
      packet.cfi_kind = head.pd.cfi_kind[end_offset];
      packet.cfi_is_call = head.pd.is_call[end_offset];
      packet.cfi_is_ret = head.pd.is_ret[end_offset];
      packet.cfi_is_rvc = head.pd.is_rvc[end_offset];
      packet.cfi_target = end_target;
    end
    packet.mispredict = |head.mispredict;
    packet.false_hit = head.false_hit;
    return packet;
  endfunction

  // ---------------------------------------------------------------------------
  // Predictor reference
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic        valid;
    logic        useful;
    logic [14:0] tag;
    logic [3:0]  offset;
    logic        is_rvc;
    logic        br_before;
    logic        taken_is_br;
    logic [21:0] target_low;
    logic [1:0]  region;
  } nlp_entry_t;

  typedef struct packed {
    logic         present;
    ftb_payload_t payload;
    logic         valid;
    ctr2_t [1:0]  ctr;
  } ubtb_cand_t;

  typedef struct packed {
    logic            valid;
    ftb_entry_t      entry;
    longint unsigned applied;
    logic            landed;
    longint unsigned landed_at;
  } ftb_version_t;

  typedef struct packed {
    vaddr_t      pc;
    int unsigned index;
  } pending_write_t;

  // Where the s1 prediction came from
  typedef enum int {
    S1_MISS,
    S1_NLP,
    S1_UBTB
  } s1_source_e;

  // Table hashes, as the predictor section gives them

  function automatic int unsigned hash_nlp_index(vaddr_t pc);
    return int'(pc[11:5] ^ pc[18:12]);
  endfunction

  function automatic logic [14:0] hash_nlp_tag(vaddr_t pc);
    return {pc[4:1], pc[22:12]};
  endfunction

  function automatic logic [19:0] hash_ubtb_tag(vaddr_t pc);
    return pc[20:1] ^ {1'b0, pc[39:21]} ^ {10'b0, pc[49:40]};
  endfunction

  function automatic int unsigned hash_ftb_set(vaddr_t pc);
    return int'({pc[5], pc[13:6] ^ pc[21:14] ^ {4'b0, pc[4:1]}});
  endfunction

  function automatic int unsigned hash_bim_index(vaddr_t pc);
    return int'(pc[10:1] ^ pc[20:11]);
  endfunction

  // Region of a target relative to a block start, lsb 13 (8 KiB) or 23 (8 MiB)
  function automatic logic [1:0] region_of(vaddr_t pc, vaddr_t target, int unsigned lsb);
    vaddr_t delta;
    delta = (target >> lsb) - (pc >> lsb);
    delta = delta & ((vaddr_t'(1) << (VADDR_W - lsb)) - 1);
    if (delta == 0) return 2'd0;
    if (delta == 1) return 2'd1;
    if (delta == (vaddr_t'(1) << (VADDR_W - lsb)) - 1) return 2'd2;
    return 2'd3;
  endfunction

  function automatic vaddr_t region_target(vaddr_t pc, int unsigned lsb, vaddr_t low, logic [1:0] region);
    vaddr_t upper;
    upper = pc & ~((vaddr_t'(1) << lsb) - 1);
    if (region == 2'd1) upper = upper + (vaddr_t'(1) << lsb);
    else if (region == 2'd2) upper = upper - (vaddr_t'(1) << lsb);
    return upper | (low << 1);
  endfunction

  function automatic ftb_payload_t compress_entry(vaddr_t pc, ftb_entry_t entry);
    ftb_payload_t payload;
    payload = '0;
    payload.fall_through = entry.fall_through;
    payload.br.valid = entry.slot[0].valid;
    payload.br.offset = entry.slot[0].offset;
    payload.br.is_rvc = entry.slot[0].is_rvc;
    payload.br.always_taken = entry.slot[0].always_taken;
    payload.br.target_low = entry.slot[0].target[12:1];
    payload.br.region = region_e'(region_of(pc, entry.slot[0].target, 13));
    payload.tail.valid = entry.slot[1].valid;
    payload.tail.offset = entry.slot[1].offset;
    payload.tail.is_rvc = entry.slot[1].is_rvc;
    payload.tail.kind = entry.slot[1].kind;
    payload.tail.is_call = entry.slot[1].is_call;
    payload.tail.is_ret = entry.slot[1].is_ret;
    payload.tail.always_taken = entry.slot[1].always_taken;
    payload.tail.target_low = entry.slot[1].target[22:1];
    payload.tail.region = region_e'(region_of(pc, entry.slot[1].target, 23));
    return payload;
  endfunction

  function automatic ftb_entry_t expand_entry(vaddr_t pc, ftb_payload_t payload, logic valid);
    ftb_entry_t entry;
    entry = '0;
    entry.valid = valid;
    // A stored fall-through of zero reads as a full block
    entry.fall_through = payload.fall_through == 0 ? block_end_t'(16) : payload.fall_through;
    if (payload.br.valid) begin
      entry.slot[0].valid = 1'b1;
      entry.slot[0].offset = payload.br.offset;
      entry.slot[0].is_rvc = payload.br.is_rvc;
      entry.slot[0].kind = CFI_BRANCH;
      entry.slot[0].always_taken = payload.br.always_taken;
      entry.slot[0].target = region_target(pc, 13, vaddr_t'(payload.br.target_low), payload.br.region);
    end
    if (payload.tail.valid) begin
      entry.slot[1].valid = 1'b1;
      entry.slot[1].offset = payload.tail.offset;
      entry.slot[1].is_rvc = payload.tail.is_rvc;
      entry.slot[1].kind = payload.tail.kind;
      entry.slot[1].is_call = payload.tail.is_call;
      entry.slot[1].is_ret = payload.tail.is_ret;
      entry.slot[1].always_taken = payload.tail.always_taken;
      entry.slot[1].target = region_target(pc, 23, vaddr_t'(payload.tail.target_low), payload.tail.region);
    end
    return entry;
  endfunction

  function automatic block_pred_t sequential_pred(vaddr_t pc);
    block_pred_t pred;
    pred = '0;
    pred.start_pc = pc;
    pred.fall_through = block_end_t'(16);
    pred.next_pc = pc + vaddr_t'(32);
    return pred;
  endfunction

  // Direction of each slot: a jump, always_taken, or a counter of 2 or more
  function automatic logic [1:0] slots_taken(ftb_entry_t entry, ctr2_t [1:0] ctr);
    logic [1:0] taken;
    for (int k = 0; k < 2; k++)
      taken[k] = entry.slot[k].valid &&
          (entry.slot[k].kind != CFI_BRANCH || entry.slot[k].always_taken || ctr[k] >= 2);
    return taken;
  endfunction

  function automatic block_pred_t predict_entry(vaddr_t pc, ftb_entry_t entry, ctr2_t [1:0] ctr);
    block_pred_t pred;
    logic [1:0] taken;
    taken = slots_taken(entry, ctr);
    pred = '0;
    pred.start_pc = pc;
    pred.ftb_hit = 1'b1;
    pred.fall_through = entry.fall_through;
    for (int k = 0; k < 2; k++) begin
      pred.slot_valid[k] = entry.slot[k].valid;
      pred.slot_offset[k] = entry.slot[k].offset;
    end
    pred.next_pc = pc + vaddr_t'(2 * entry.fall_through);
    for (int k = 1; k >= 0; k--) begin
      if (taken[k]) begin
        pred.taken = 1'b1;
        pred.taken_offset = entry.slot[k].offset;
        pred.taken_is_rvc = entry.slot[k].is_rvc;
        pred.next_pc = entry.slot[k].target;
      end
    end
    return pred;
  endfunction

  function automatic hist_shift_t entry_bits(ftb_entry_t entry, ctr2_t [1:0] ctr);
    hist_shift_t shift;
    logic [1:0] taken;
    bit bits[$];
    taken = slots_taken(entry, ctr);
    for (int k = 0; k < 2; k++) begin
      if (entry.slot[k].valid && entry.slot[k].kind == CFI_BRANCH) bits.push_back(taken[k]);
      if (taken[k]) break;
    end
    shift = '0;
    shift.count = 2'(bits.size());
    if (bits.size() > 0) shift.first = bits[0];
    if (bits.size() > 1) shift.second = bits[1];
    return shift;
  endfunction

  function automatic bit shifts_equal(hist_shift_t a, hist_shift_t b);
    if (a.count != b.count) return 1'b0;
    if (a.count >= 1 && a.first != b.first) return 1'b0;
    if (a.count == 2 && a.second != b.second) return 1'b0;
    return 1'b1;
  endfunction

  // The override rule of the predictor section
  function automatic bit preds_differ(block_pred_t a, hist_shift_t a_bits, block_pred_t b,
                                      hist_shift_t b_bits);
    return a.taken != b.taken || (a.taken && a.taken_offset != b.taken_offset) || a.next_pc != b.next_pc ||
        !shifts_equal(a_bits, b_bits);
  endfunction

  // Compare the fields a prediction defines; the taken fields only when taken,
  // slot offsets only for valid slots
  function automatic bit preds_match(block_pred_t a, block_pred_t b, bit check_rvc);
    if (a.start_pc != b.start_pc || a.next_pc != b.next_pc || a.taken != b.taken) return 1'b0;
    if (a.fall_through != b.fall_through || a.ftb_hit != b.ftb_hit || a.slot_valid != b.slot_valid) return 1'b0;
    if (a.taken && a.taken_offset != b.taken_offset) return 1'b0;
    if (a.taken && check_rvc && a.taken_is_rvc != b.taken_is_rvc) return 1'b0;
    for (int k = 0; k < 2; k++) if (a.slot_valid[k] && a.slot_offset[k] != b.slot_offset[k]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string pred_text(block_pred_t pred);
    string text;
    text = $sformatf("start %h next %h", pred.start_pc, pred.next_pc);
    if (pred.taken) text = {text, $sformatf(" taken@%0d%s", pred.taken_offset, pred.taken_is_rvc ? "c" : "")};
    else text = {text, " not-taken"};
    text = {text, $sformatf(" ft %0d hit %0d", pred.fall_through, pred.ftb_hit)};
    for (int k = 0; k < 2; k++) if (pred.slot_valid[k]) text = {text, $sformatf(" s%0d@%0d", k, pred.slot_offset[k])};
    return text;
  endfunction

  function automatic string shift_text(hist_shift_t shift);
    if (shift.count == 0) return "-";
    if (shift.count == 1) return $sformatf("%0d", shift.first);
    return $sformatf("%0d%0d", shift.first, shift.second);
  endfunction

  // The history fields of a snapshot. The return stack fields are checked by
  // the return stack's own testbench and the top-level call-stack check.
  function automatic bpu_snapshot_t history_part(bpu_snapshot_t snap);
    bpu_snapshot_t hist;
    hist = '0;
    hist.ghist_ptr = snap.ghist_ptr;
    hist.path_hist = snap.path_hist;
    hist.folded_hist = snap.folded_hist;
    hist.hist_oldest = snap.hist_oldest;
    return hist;
  endfunction

  function automatic string snapshot_text(bpu_snapshot_t snap);
    return $sformatf("ptr %0d path %h folds %h oldest %h", snap.ghist_ptr, snap.path_hist, snap.folded_hist,
                     snap.hist_oldest);
  endfunction

  class bpu_ref;
    nlp_entry_t      nlp[NLP_ENTRIES];
    ubtb_cand_t      ubtb[logic [19:0]][$];
    ctr2_t [1:0]     bim[BIM_ENTRIES];
    ftb_version_t    versions[vaddr_t][$];
    int unsigned     set_allocs[int unsigned];
    bit              set_relaxed[int unsigned];
    bit              pc_relaxed[vaddr_t];
    int unsigned     known_way[vaddr_t];
    pending_write_t  fifo[2][$];
    longint unsigned bank_writes[2][$];
    logic [HIST_BITS-1:0] ghist;

    int unsigned     ubtb_fills;
    int unsigned     ubtb_maybe_fills;
    int unsigned     far_fills_refused;
    int unsigned     ftb_writes;
    int unsigned     relaxed_sets;

    // uBTB training of the last packet, which lands one cycle after it
    bit              ubtb_due;
    packet_t         ubtb_packet;
    bit              ubtb_has_entry;
    ftb_entry_t      ubtb_entry;
    bit              ubtb_fill_wanted;

    function new();
      reset();
    endfunction

    function void reset();
      for (int i = 0; i < NLP_ENTRIES; i++) nlp[i] = '0;
      ubtb.delete();
      ubtb_due = 1'b0;
      for (int i = 0; i < BIM_ENTRIES; i++) bim[i] = {2'd2, 2'd2};
      versions.delete();
      set_allocs.delete();
      set_relaxed.delete();
      pc_relaxed.delete();
      known_way.delete();
      fifo[0].delete();
      fifo[1].delete();
      bank_writes[0].delete();
      bank_writes[1].delete();
      ghist = '0;
    endfunction

    // -------------------------------------------------------------------------
    // History
    // -------------------------------------------------------------------------

    function logic [9:0] fold_at(int unsigned ptr, int unsigned len, int unsigned width);
      logic [9:0] fold;
      fold = '0;
      for (int unsigned i = 0; i < len; i++) fold[i%width] ^= ghist[(ptr+HIST_BITS-1-i)%HIST_BITS];
      return fold;
    endfunction

    function logic [1:0] oldest_at(int unsigned ptr, int unsigned len);
      return {ghist[(ptr+HIST_BITS-len+1)%HIST_BITS], ghist[(ptr+HIST_BITS-len)%HIST_BITS]};
    endfunction

    // The state before a block whose history pointer is ptr; every fold is
    // computed from the buffer, never stepped
    function bpu_snapshot_t state_at(int unsigned ptr, logic [PATH_HIST_W-1:0] path);
      bpu_snapshot_t snap;
      int unsigned lengths[3];
      tage_fold_t folds[3];
      lengths = '{HIST_LEN_1, HIST_LEN_2, HIST_LEN_3};
      snap = '0;
      snap.ghist_ptr = GHIST_PTR_W'(ptr);
      snap.path_hist = path;
      snap.folded_hist.t0 = HIST_LEN_0'(fold_at(ptr, HIST_LEN_0, HIST_LEN_0));
      for (int t = 0; t < 3; t++) begin
        folds[t].index = FOLD_INDEX_W'(fold_at(ptr, lengths[t], FOLD_INDEX_W));
        folds[t].tag = FOLD_TAG_W'(fold_at(ptr, lengths[t], FOLD_TAG_W));
        folds[t].alt_tag = FOLD_ALT_TAG_W'(fold_at(ptr, lengths[t], FOLD_ALT_TAG_W));
      end
      snap.folded_hist.t1 = folds[0];
      snap.folded_hist.t2 = folds[1];
      snap.folded_hist.t3 = folds[2];
      snap.hist_oldest.t0 = oldest_at(ptr, HIST_LEN_0);
      snap.hist_oldest.t1 = oldest_at(ptr, HIST_LEN_1);
      snap.hist_oldest.t2 = oldest_at(ptr, HIST_LEN_2);
      snap.hist_oldest.t3 = oldest_at(ptr, HIST_LEN_3);
      return snap;
    endfunction

    // Write the bits of a block at its pointer and return the state after it
    function bpu_snapshot_t advance(bpu_snapshot_t prior, hist_shift_t shift, logic taken, vaddr_t start,
                                    offset_t offset);
      int unsigned ptr;
      logic [PATH_HIST_W-1:0] path;
      ptr = prior.ghist_ptr;
      if (shift.count >= 1) ghist[ptr%HIST_BITS] = shift.first;
      if (shift.count >= 2) ghist[(ptr+1)%HIST_BITS] = shift.second;
      ptr = (ptr + shift.count) % HIST_BITS;
      path = prior.path_hist;
      if (taken) path = {prior.path_hist[PATH_HIST_W-2:0], 1'b0} ^ start[16:1] ^ PATH_HIST_W'(offset);
      return state_at(ptr, path);
    endfunction

    // Restart: zeros for valid slots before the offset, then the cfi's own bit
    function bpu_snapshot_t restore(bpu_snapshot_t prior, bpu_restart_t restart);
      bit          bits[$];
      hist_shift_t shift;
      for (int k = 0; k < 2; k++)
        if (restart.pred.slot_valid[k] && restart.pred.slot_offset[k] < restart.cfi_offset) bits.push_back(1'b0);
      if (restart.cfi_valid && restart.cfi_kind == CFI_BRANCH) bits.push_back(restart.cfi_taken);
      shift = '0;
      shift.count = bits.size() > 2 ? 2'd2 : 2'(bits.size());
      if (bits.size() > 0) shift.first = bits[0];
      if (bits.size() > 1) shift.second = bits[1];
      return advance(prior, shift, restart.cfi_valid && restart.cfi_taken, restart.pred.start_pc, restart.cfi_offset);
    endfunction

    // -------------------------------------------------------------------------
    // s1: NLP and uBTB
    // -------------------------------------------------------------------------

    function bit nlp_hit(vaddr_t pc);
      nlp_entry_t entry;
      entry = nlp[hash_nlp_index(pc)];
      return entry.valid && entry.tag == hash_nlp_tag(pc);
    endfunction

    function void nlp_predict(vaddr_t pc, output block_pred_t pred, output hist_shift_t shift);
      nlp_entry_t entry;
      entry = nlp[hash_nlp_index(pc)];
      pred = sequential_pred(pc);
      shift = '0;
      if (entry.region != 2'd3) begin
        pred.taken = 1'b1;
        pred.taken_offset = entry.offset;
        pred.taken_is_rvc = entry.is_rvc;
        pred.next_pc = region_target(pc, 23, vaddr_t'(entry.target_low), entry.region);
        if (entry.br_before) begin
          shift.count = 2'd1;
          shift.first = 1'b0;
          if (entry.taken_is_br) begin
            shift.count = 2'd2;
            shift.second = 1'b1;
          end
        end else if (entry.taken_is_br) begin
          shift.count = 2'd1;
          shift.first = 1'b1;
        end
      end else begin
        pred.fall_through = entry.offset == 0 ? block_end_t'(16) : block_end_t'(entry.offset);
        pred.next_pc = pc + vaddr_t'(2 * pred.fall_through);
        shift.count = entry.taken_is_br ? 2'd2 : 2'd1;
      end
    endfunction

    // Check an s1 prediction; returns "" or what is wrong. Collapses the
    // uBTB candidates to the ones the design shows.
    function string check_s1(vaddr_t pc, cfg_enable_t cfg, block_pred_t seen, output hist_shift_t shift,
                             output s1_source_e source);
      logic [19:0] tag;
      ubtb_cand_t  kept[$];
      block_pred_t pred;
      hist_shift_t bits;
      ftb_entry_t  entry;
      string       text;
      tag = hash_ubtb_tag(pc);
      shift = '0;
      source = S1_MISS;

      if (cfg.ubtb && seen.ftb_hit) begin
        source = S1_UBTB;
        text = "";
        if (ubtb.exists(tag)) begin
          for (int i = 0; i < ubtb[tag].size(); i++) begin
            if (!ubtb[tag][i].present) continue;
            entry = expand_entry(pc, ubtb[tag][i].payload, 1'b1);
            pred = predict_entry(pc, entry, ubtb[tag][i].ctr);
            if (preds_match(pred, seen, 1'b1)) begin
              if (kept.size() == 0) shift = entry_bits(entry, ubtb[tag][i].ctr);
              kept.push_back(ubtb[tag][i]);
            end else begin
              text = {text, " | ", pred_text(pred)};
            end
          end
        end
        if (kept.size() == 0)
          return $sformatf("uBTB hit at %h matches no entry the training allows (tag %h, allowed:%s)", pc, tag,
                           text == "" ? " none" : text);
        ubtb[tag] = kept;
        return "";
      end

      if (cfg.ubtb && ubtb.exists(tag)) begin
        for (int i = 0; i < ubtb[tag].size(); i++) if (!ubtb[tag][i].present) kept.push_back(ubtb[tag][i]);
        if (kept.size() == 0) return $sformatf("uBTB missed at %h, but its entry (tag %h) cannot have left", pc, tag);
        ubtb[tag] = kept;
      end

      if (cfg.nlp && nlp_hit(pc)) begin
        source = S1_NLP;
        nlp_predict(pc, pred, bits);
      end else begin
        pred = sequential_pred(pc);
        bits = '0;
      end
      shift = bits;
      if (!preds_match(pred, seen, source != S1_NLP))
        return $sformatf("s1 at %h: expected %s (%s), seen %s", pc, pred_text(pred),
                         source == S1_NLP ? "NLP" : "miss", pred_text(seen));
      return "";
    endfunction

    // -------------------------------------------------------------------------
    // s2: FTB content as the update packets left it
    // -------------------------------------------------------------------------

    // Allowed lookups: every version written since the newest one that has
    // surely landed before the read, and a miss when that is the empty state
    function string check_ftb(vaddr_t pc, longint unsigned read_cycle, longint unsigned enq_cycle, logic hit,
                              ftb_entry_t seen, output bit exact);
      int          low;
      int          high;
      bit          relaxed;
      string       text;
      relaxed = is_relaxed(pc);
      exact = 1'b0;
      if (!versions.exists(pc)) begin
        exact = !relaxed;
        if (hit && !relaxed) return $sformatf("FTB hit at %h, which was never written", pc);
        if (hit) return $sformatf("FTB hit at %h, which was never written (crowded set)", pc);
        return "";
      end
      low = -1;
      high = -1;
      for (int i = 0; i < versions[pc].size(); i++) begin
        if (versions[pc][i].landed && versions[pc][i].landed_at < read_cycle) low = i;
        if (versions[pc][i].applied < enq_cycle) high = i;
      end
      if (relaxed) low = -1;
      exact = !relaxed && low == high;
      if (!hit) begin
        if (low < 0) return "";
        for (int i = low; i <= high; i++) if (!versions[pc][i].valid) return "";
        return $sformatf("FTB miss at %h, but version %0d (of %0d) had landed before the read in cycle %0d", pc,
                         low, versions[pc].size(), read_cycle);
      end
      text = "";
      for (int i = (low < 0 ? 0 : low); i <= high; i++) begin
        if (versions[pc][i].valid && versions[pc][i].entry == seen) return "";
        text = {text, $sformatf(" v%0d=%h", i, versions[pc][i].entry)};
      end
      return $sformatf("FTB entry at %h is %h, allowed versions:%s", pc, seen, text == "" ? " none" : text);
    endfunction

    // A block filled twice may show either copy; a set filled four times
    // may have lost any of its blocks to the pseudo-LRU victim
    function bit is_relaxed(vaddr_t pc);
      return set_relaxed.exists(hash_ftb_set(pc)) || pc_relaxed.exists(pc);
    endfunction

    function string check_way(vaddr_t pc, logic [1:0] way);
      if (is_relaxed(pc)) return "";
      if (!known_way.exists(pc)) begin
        known_way[pc] = way;
        return "";
      end
      if (known_way[pc] != way)
        return $sformatf("FTB hit at %h in way %0d, earlier hits of this allocation were in way %0d", pc, way,
                         known_way[pc]);
      return "";
    endfunction

    // Upper bound of a write buffer's fill
    function int unsigned fifo_fill(int unsigned bank);
      return fifo[bank].size();
    endfunction

    // A bank that s0 surely does not read writes its oldest entry
    function void fifo_drain(int unsigned bank, longint unsigned cycle);
      pending_write_t write;
      if (fifo[bank].size() == 0) return;
      write = fifo[bank].pop_front();
      versions[write.pc][write.index].landed = 1'b1;
      versions[write.pc][write.index].landed_at = cycle;
    endfunction

    // -------------------------------------------------------------------------
    // Training, applied in the cycle the held packet leaves
    // -------------------------------------------------------------------------

    function void train(packet_t packet, cfg_enable_t cfg, longint unsigned cycle);
      bit          ended_taken;
      bit          has_entry;
      ftb_entry_t  entry;
      bit          want;
      nlp_entry_t  wanted;
      nlp_entry_t  current;
      int unsigned index;
      bit          to_ubtb;
      int unsigned slots_br;
      bit          has_jump;
      int unsigned bim_at;

      ended_taken = packet.cfi_valid && packet.cfi_taken;
      has_entry = packet.ftb_write || packet.old_hit;
      entry = packet.ftb_write ? packet.new_entry : packet.old_entry;

      // Bimodal
      bim_at = hash_bim_index(packet.start_pc);
      for (int k = 0; k < 2; k++) begin
        if (packet.br_valid[k]) begin
          if (packet.br_taken[k] && bim[bim_at][k] != 2'd3) bim[bim_at][k] = bim[bim_at][k] + 2'd1;
          if (!packet.br_taken[k] && bim[bim_at][k] != 2'd0) bim[bim_at][k] = bim[bim_at][k] - 2'd1;
        end
      end

      // NLP: the entry this block wants
      want = 1'b0;
      wanted = '0;
      wanted.valid = 1'b1;
      wanted.useful = 1'b1;
      wanted.tag = hash_nlp_tag(packet.start_pc);
      if (ended_taken) begin
        if (region_of(packet.start_pc, packet.cfi_target, 23) != 2'd3) begin
          want = 1'b1;
          wanted.offset = packet.cfi_offset;
          wanted.br_before = |(packet.br_valid & ~packet.br_taken);
          wanted.taken_is_br = packet.cfi_kind == CFI_BRANCH;
          wanted.target_low = packet.cfi_target[22:1];
          wanted.region = region_of(packet.start_pc, packet.cfi_target, 23);
        end
      end else if (has_entry) begin
        slots_br = 0;
        has_jump = 1'b0;
        for (int k = 0; k < 2; k++) begin
          if (entry.slot[k].valid && entry.slot[k].kind == CFI_BRANCH) slots_br++;
          if (entry.slot[k].valid && entry.slot[k].kind != CFI_BRANCH) has_jump = 1'b1;
        end
        if (slots_br > 0 && !has_jump && entry.fall_through >= 1 && entry.fall_through <= 16) begin
          want = 1'b1;
          wanted.offset = 4'(entry.fall_through);
          wanted.br_before = 1'b1;
          wanted.taken_is_br = slots_br == 2;
          wanted.target_low = '0;
          wanted.region = 2'd3;
        end
      end

      index = hash_nlp_index(packet.start_pc);
      current = nlp[index];
      to_ubtb = 1'b0;
      if (!want) begin
        if (current.valid && current.tag == wanted.tag) nlp[index].valid = 1'b0;
        to_ubtb = ended_taken;
      end else if (nlp_same(current, wanted)) begin
        nlp[index].useful = 1'b1;
      end else if (current.tag == wanted.tag || !current.valid || !current.useful) begin
        nlp[index] = wanted;
      end else begin
        nlp[index].useful = 1'b0;
        to_ubtb = ended_taken;
      end
      if (!cfg.nlp && ended_taken) to_ubtb = 1'b1;
      if (ended_taken && region_of(packet.start_pc, packet.cfi_target, 23) == 2'd3) begin
        if (to_ubtb) far_fills_refused++;
        to_ubtb = 1'b0;
      end

      // The uBTB array takes the write one cycle later (see ubtb_land)
      if (ubtb_due) $fatal(1, "bpu_ref: a uBTB write was still due when the next packet trained");
      ubtb_due = 1'b1;
      ubtb_packet = packet;
      ubtb_has_entry = has_entry;
      ubtb_entry = entry;
      ubtb_fill_wanted = to_ubtb;
      ftb_train(packet, cycle);
    endfunction

    // Apply the uBTB write of the packet that trained in the previous cycle.
    // Call it after the s1 lookup of the cycle, which still sees the old
    // entries, and before the training of the cycle.
    function void ubtb_land();
      if (!ubtb_due) return;
      ubtb_due = 1'b0;
      ubtb_train(ubtb_packet, ubtb_has_entry, ubtb_entry, ubtb_fill_wanted);
    endfunction

    // Every field but useful and is_rvc, whose source the packet does not carry
    function bit nlp_same(nlp_entry_t a, nlp_entry_t b);
      return a.valid == b.valid && a.tag == b.tag && a.offset == b.offset && a.br_before == b.br_before &&
          a.taken_is_br == b.taken_is_br && a.target_low == b.target_low && a.region == b.region;
    endfunction

    function void ubtb_train(packet_t packet, bit has_entry, ftb_entry_t entry, bit fill_wanted);
      logic [19:0] tag;
      ubtb_cand_t  next[$];
      ubtb_cand_t  cand;
      bit          maybe_fill;
      tag = hash_ubtb_tag(packet.start_pc);
      if (!ubtb.exists(tag)) begin
        cand = '0;
        ubtb[tag].push_back(cand);
      end
      maybe_fill = 1'b0;
      for (int i = 0; i < ubtb[tag].size(); i++) begin
        cand = ubtb[tag][i];
        if (cand.present) begin
          for (int k = 0; k < 2; k++) begin
            if (packet.br_valid[k]) begin
              if (packet.br_taken[k] && cand.ctr[k] != 2'd3) cand.ctr[k] = cand.ctr[k] + 2'd1;
              if (!packet.br_taken[k] && cand.ctr[k] != 2'd0) cand.ctr[k] = cand.ctr[k] - 2'd1;
            end
          end
          if (has_entry) begin
            cand.payload = compress_entry(packet.start_pc, entry);
            cand.valid = entry.valid;
          end
          add_cand(next, cand);
          // An entry taking an invalid FTB entry may also be dropped
          if (has_entry && !entry.valid) add_cand(next, '0);
        end else if (fill_wanted && has_entry) begin
          maybe_fill = 1'b1;
          cand = '0;
          cand.present = 1'b1;
          cand.valid = entry.valid;
          cand.payload = compress_entry(packet.start_pc, entry);
          for (int k = 0; k < 2; k++) cand.ctr[k] = (packet.br_valid[k] && !packet.br_taken[k]) ? 2'd1 : 2'd2;
          add_cand(next, cand);
          if (!entry.valid) add_cand(next, '0);
        end else begin
          add_cand(next, cand);
        end
      end
      ubtb[tag] = next;

      // A fill takes a pseudo-LRU victim, which any other entry can be
      if (maybe_fill) begin
        ubtb_maybe_fills++;
        foreach (ubtb[other]) begin
          if (other == tag) continue;
          begin
            bit any_present;
            any_present = 1'b0;
            for (int i = 0; i < ubtb[other].size(); i++) if (ubtb[other][i].present) any_present = 1'b1;
            if (any_present) begin
              ubtb_cand_t more[$];
              more = ubtb[other];
              add_cand(more, '0);
              ubtb[other] = more;
            end
          end
        end
      end
    endfunction

    function void add_cand(ref ubtb_cand_t list[$], input ubtb_cand_t cand);
      foreach (list[i]) if (list[i] == cand) return;
      list.push_back(cand);
    endfunction

    function void ftb_train(packet_t packet, longint unsigned cycle);
      ftb_version_t   version;
      pending_write_t write;
      int unsigned    set;
      vaddr_t         pc;
      int             last;
      if (!packet.ftb_write) return;
      pc = packet.start_pc;
      set = hash_ftb_set(pc);
      ftb_writes++;

      // A fill of a block already held goes to its way or is dropped, and a
      // fill after more writes than the FTB records may be dropped; a fourth
      // fill of one set may take a way that another block still uses
      if (!packet.old_hit) begin
        last = versions.exists(pc) ? versions[pc].size() - 1 : -1;
        if (last >= 0 && versions[pc][last].valid) pc_relaxed[pc] = 1'b1;
        if (writes_since(pc[5], packet.read_cycle) + FTB_WBUF_DEPTH > FTB_RECENT) pc_relaxed[pc] = 1'b1;
        set_allocs[set] = set_allocs.exists(set) ? set_allocs[set] + 1 : 1;
        if (set_allocs[set] > 3) relax(set);
        if (known_way.exists(pc)) known_way.delete(pc);
      end
      version = '0;
      version.valid = packet.new_entry.valid;
      if (packet.new_entry.valid)
        version.entry = expand_entry(pc, compress_entry(pc, packet.new_entry), 1'b1);
      version.applied = cycle;
      versions[pc].push_back(version);
      write.pc = pc;
      write.index = versions[pc].size() - 1;
      fifo[pc[5]].push_back(write);
      bank_writes[pc[5]].push_back(cycle);
      if (bank_writes[pc[5]].size() > 256) void'(bank_writes[pc[5]].pop_front());
    endfunction

    // Writes of a bank from a cycle on; the oldest kept is taken as far back
    function int unsigned writes_since(int unsigned bank, longint unsigned from);
      int unsigned count;
      count = 0;
      for (int i = 0; i < bank_writes[bank].size(); i++) if (bank_writes[bank][i] >= from) count++;
      if (bank_writes[bank].size() == 256 && bank_writes[bank][0] >= from) count = FTB_RECENT + 1;
      return count;
    endfunction

    function void relax(int unsigned set);
      if (!set_relaxed.exists(set)) relaxed_sets++;
      set_relaxed[set] = 1'b1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // One FTQ entry as the testbench keeps it
  // ---------------------------------------------------------------------------

  class ftq_entry;
    int unsigned     id;
    ftq_ptr_t        ptr;
    longint unsigned enq_cycle;
    longint unsigned read_cycle;
    block_pred_t     enq_pred;
    block_pred_t     pred;
    bpu_snapshot_t   snapshot;
    bpu_snapshot_t   expected;
    hist_shift_t     s1_bits;
    s1_source_e      s1_source;
    logic            nlp_hit;
    ctr2_t [1:0]     bim;

    // s2 and s3 results
    logic            s2_seen;
    block_pred_t     s2_pred;
    ftb_entry_t      s2_entry;
    hist_shift_t     s2_bits;
    logic            tage_at_s2;
    logic            s3_seen;
    block_pred_t     s3_pred;
    hist_shift_t     s3_bits;
    logic            s3_overrode;
    logic            ftb_hit;
    ftb_entry_t      ftb_entry;
    bpu_meta_t       meta;
    logic            final_flag;

    // Fetch side
    logic            after_redirect;
    logic            skip;
    logic            checked;
    longint unsigned check_due;
    pd_block_t       pd;
    logic [15:0]     op_valid;
    logic            false_hit;
    logic            spill;

    // Back end
    logic            executed;
    logic            correct_path;
    longint unsigned exec_due;
    longint unsigned commit_due;

    // Resolution of the last redirect
    logic            resolved;
    logic            resolved_taken;
    offset_t         resolved_offset;
    vaddr_t          resolved_target;
    logic [15:0]     mispredict;

    function new();
      s2_seen = 0;
      tage_at_s2 = 0;
      s3_seen = 0;
      s3_overrode = 0;
      ftb_hit = 0;
      ftb_entry = '0;
      meta = '0;
      final_flag = 0;
      after_redirect = 0;
      skip = 0;
      checked = 0;
      pd = '0;
      op_valid = '0;
      false_hit = 0;
      spill = 0;
      executed = 0;
      correct_path = 0;
      resolved = 0;
      resolved_taken = 0;
      resolved_offset = '0;
      resolved_target = '0;
      mispredict = '0;
    endfunction
  endclass

endpackage
