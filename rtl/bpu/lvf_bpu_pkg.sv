// Lavenham-FE predictor definitions

package lvf_bpu_pkg;

  import lvf_pkg::*;

  // Global and path history
  localparam int unsigned GHIST_W = 512;
  localparam int unsigned GHIST_PTR_W = 9;
  localparam int unsigned PATH_HIST_W = 16;

  // History lengths of the four tagged tables
  localparam int unsigned HIST_LEN_0 = 8;
  localparam int unsigned HIST_LEN_1 = 21;
  localparam int unsigned HIST_LEN_2 = 55;
  localparam int unsigned HIST_LEN_3 = 144;

  // Folded history widths
  localparam int unsigned FOLD_INDEX_W = 10;
  localparam int unsigned FOLD_TAG_W = 9;
  localparam int unsigned FOLD_ALT_TAG_W = 8;
  localparam int unsigned FOLD_MAX_W = 10;

  // Return stack pointers kept in the snapshot
  localparam int unsigned RAS_PTR_W = 5;

  // Compressed targets
  localparam int unsigned BR_REGION_LSB = 13;
  localparam int unsigned JMP_REGION_LSB = 23;
  localparam int unsigned BR_LOW_W = BR_REGION_LSB - 1;
  localparam int unsigned JMP_LOW_W = JMP_REGION_LSB - 1;
  localparam int unsigned FT_CARRY_LSB = 6;

  // Next-line predictor
  localparam int unsigned NLP_ENTRIES = 128;
  localparam int unsigned NLP_INDEX_W = 7;
  localparam int unsigned NLP_TAG_W = 15;

  // Micro-BTB
  localparam int unsigned UBTB_ENTRIES = 32;
  localparam int unsigned UBTB_WAY_W = 5;
  localparam int unsigned UBTB_TAG_W = 20;

  // FTB
  localparam int unsigned FTB_WAYS = 4;
  localparam int unsigned FTB_WAY_W = 2;
  localparam int unsigned FTB_BANKS = 2;
  localparam int unsigned FTB_BANK_SETS = 256;
  localparam int unsigned FTB_INDEX_W = 8;
  localparam int unsigned FTB_SET_W = FTB_INDEX_W + 1;
  localparam int unsigned FTB_TAG_W = 40;
  localparam int unsigned FTB_WBUF_DEPTH = 4;
  localparam int unsigned FTB_RECENT = 16;
  localparam int unsigned FTB_RECENT_W = 4;
  localparam int unsigned FTB_SEQ_W = 8;

  // Bimodal table
  localparam int unsigned BIM_ENTRIES = 1024;
  localparam int unsigned BIM_INDEX_W = 10;
  localparam int unsigned BIM_ROW_ENTRIES = BIM_ENTRIES / FTB_BANK_SETS;

  // Array clear walk, one row per cycle
  localparam int unsigned INIT_ROWS = FTB_BANK_SETS;
  localparam int unsigned INIT_ROW_W = FTB_INDEX_W;

  // Local history table and pattern tables
  localparam int unsigned LOCAL_ENTRIES = 32;
  localparam int unsigned LOCAL_ENTRY_W = 5;
  localparam int unsigned LOCAL_TAG_W = 14;
  localparam int unsigned LOCAL_BUF_W = 64;
  localparam int unsigned LOCAL_PTR_W = 6;
  localparam int unsigned LOCAL_LEN = 16;
  localparam int unsigned LOCAL_STALL = 45;
  localparam int unsigned LOCAL_ROWS = 1024;
  localparam int unsigned LOCAL_INDEX_W = 10;
  localparam int unsigned LOCAL_CTR_W = 3;
  localparam int unsigned LOCAL_CHOICE_W = 4;
  localparam int unsigned LOCAL_SUM_W = 5;
  localparam int unsigned LOCAL_CONFIDENT = 2;
  localparam int unsigned LOCAL_TRAIN = 4;

  typedef logic [LOCAL_ENTRIES-1:0][LOCAL_PTR_W-1:0] local_ptrs_t;

  // Local lookup of one slot, kept for training
  typedef struct packed {
    logic                     branch;
    offset_t                  offset;
    logic                     hit;
    logic [LOCAL_ENTRY_W-1:0] entry;
    logic [LOCAL_INDEX_W-1:0] index0;
    logic [LOCAL_INDEX_W-1:0] index1;
    logic                     local_taken;
    logic                     confident;
    logic                     tsc_taken;
  } local_slot_meta_t;

  typedef local_slot_meta_t [1:0] local_meta_t;

  // Meta of the predictors of s3, TAGE and SC as lvf_tage_pkg packs them
  localparam int unsigned TAGE_META_W = 32;
  localparam int unsigned SC_META_W = 48;
  localparam int unsigned ITTAGE_META_W = 54;

  typedef logic [1:0] ctr2_t;

  // Source of the next s0 block, highest priority first
  typedef enum logic [2:0] {
    S0_NONE    = 3'd0,
    S0_RESTART = 3'd1,
    S0_S3      = 3'd2,
    S0_S2      = 3'd3,
    S0_S1      = 3'd4,
    S0_BOOT    = 3'd5
  } s0_source_e;

  // Upper target bits relative to the block's region
  typedef enum logic [1:0] {
    REGION_SAME = 2'd0,
    REGION_NEXT = 2'd1,
    REGION_PREV = 2'd2,
    REGION_FAR  = 2'd3
  } region_e;

  // Stored FTB slot 0, always a conditional branch
  typedef struct packed {
    logic                valid;
    offset_t             offset;
    logic                is_rvc;
    logic                always_taken;
    logic [BR_LOW_W-1:0] target_low;
    region_e             region;
  } ftb_br_slot_t;

  // Stored FTB slot 1, a branch or a jump
  typedef struct packed {
    logic                 valid;
    offset_t              offset;
    logic                 is_rvc;
    cfi_kind_e            kind;
    logic                 is_call;
    logic                 is_ret;
    logic                 always_taken;
    logic [JMP_LOW_W-1:0] target_low;
    region_e              region;
  } ftb_tail_slot_t;

  // Compressed FTB entry, shared by the FTB and the uBTB
  typedef struct packed {
    block_end_t     fall_through;
    ftb_br_slot_t   br;
    ftb_tail_slot_t tail;
  } ftb_payload_t;

  // One FTB way as stored in SRAM
  typedef struct packed {
    logic                 valid;
    logic [FTB_TAG_W-1:0] tag;
    ftb_payload_t         payload;
  } ftb_stored_t;

  localparam int unsigned FTB_STORED_W = $bits(ftb_stored_t);

  typedef logic [VADDR_W-1:FT_CARRY_LSB] line_next_t;

  // Region bases of a block start, computed once per stage
  typedef struct packed {
    logic [VADDR_W-1:BR_REGION_LSB]  br_next;
    logic [VADDR_W-1:BR_REGION_LSB]  br_prev;
    logic [VADDR_W-1:JMP_REGION_LSB] jmp_next;
    logic [VADDR_W-1:JMP_REGION_LSB] jmp_prev;
    line_next_t                      line_next;
  } pc_bases_t;

  // History bits a block shifts in, oldest first
  typedef struct packed {
    logic [1:0] count;
    logic       first;
    logic       second;
  } hist_shift_t;

  // Folds of one tagged table
  typedef struct packed {
    logic [FOLD_INDEX_W-1:0]   index;
    logic [FOLD_TAG_W-1:0]     tag;
    logic [FOLD_ALT_TAG_W-1:0] alt_tag;
  } tage_fold_t;

  // Table 0 is no longer than any fold width, so it keeps its raw bits
  typedef struct packed {
    tage_fold_t            t3;
    tage_fold_t            t2;
    tage_fold_t            t1;
    logic [HIST_LEN_0-1:0] t0;
  } folded_hist_t;

  // Path history input of one block
  typedef struct packed {
    logic                   taken;
    logic [PATH_HIST_W-1:0] start_bits;
    offset_t                offset;
  } path_info_t;

  // Bits that leave each history window on the next two shifts
  typedef struct packed {
    logic [1:0] t3;
    logic [1:0] t2;
    logic [1:0] t1;
    logic [1:0] t0;
  } hist_oldest_t;

  // Speculative history carried down the pipeline
  typedef struct packed {
    logic [GHIST_PTR_W-1:0] ghist_ptr;
    logic [PATH_HIST_W-1:0] path_hist;
    folded_hist_t           folded_hist;
  } hist_state_t;

  // State before a block, stored with its FTQ entry
  typedef struct packed {
    logic [GHIST_PTR_W-1:0] ghist_ptr;
    logic [PATH_HIST_W-1:0] path_hist;
    folded_hist_t           folded_hist;
    hist_oldest_t           hist_oldest;
    logic [RAS_PTR_W-1:0]   ras_ssp;
    logic [RAS_PTR_W-1:0]   ras_sctr;
    logic [RAS_PTR_W-1:0]   ras_tosr;
    logic [RAS_PTR_W-1:0]   ras_tosw;
    vaddr_t                 ras_top;
    logic                   ras_tosr_wrap;
    logic                   ras_tosw_wrap;
    logic                   ras_tosr_valid;
    local_ptrs_t            local_ptr;
  } bpu_snapshot_t;

  // Per-block predictor state kept for training
  typedef struct packed {
    logic                     nlp_hit;
    logic                     ubtb_hit;
    logic                     ftb_hit;
    logic [FTB_WAY_W-1:0]     ftb_way;
    logic [FTB_SEQ_W-1:0]     ftb_stamp;
    ctr2_t [1:0]              bim_ctr;
    logic [TAGE_META_W-1:0]   tage_meta;
    logic [SC_META_W-1:0]     sc_meta;
    logic [ITTAGE_META_W-1:0] ittage_meta;
    local_meta_t              local_meta;
  } bpu_meta_t;

  // Restart sent by the FTQ in the cycle after a back-end or IFU redirect
  typedef struct packed {
    logic          valid;
    logic          backend;
    ftq_ptr_t      ptr;
    vaddr_t        target;
    bpu_snapshot_t snapshot;
    block_pred_t   pred;
    offset_t       cfi_offset;
    logic          cfi_valid;
    logic          cfi_taken;
    cfi_kind_e     cfi_kind;
    logic          cfi_is_call;
    logic          cfi_is_ret;
    logic          cfi_is_rvc;
    vaddr_t        cfi_pc;
  } bpu_restart_t;

  // Training request held between the commit unit and the tables
  typedef struct packed {
    vaddr_t               start_pc;
    logic [FTB_WAY_W-1:0] ftb_way;
    logic                 old_hit;
    logic                 ftb_write;
    logic                 entry_known;
    ftb_entry_t           entry;
    logic [1:0]           br_valid;
    logic [1:0]           br_taken;
    logic                 cfi_valid;
    logic                 cfi_taken;
    offset_t              cfi_offset;
    cfi_kind_e            cfi_kind;
    vaddr_t               cfi_target;
  } train_req_t;

  // The hashes and helpers below read only some bits of their arguments.
  // verilator lint_off UNUSEDSIGNAL

  // Table hashes

  function automatic logic ftb_bank(vaddr_t pc);
    return pc[5];
  endfunction

  // The low start bits spread the blocks of one line over several sets
  function automatic logic [FTB_INDEX_W-1:0] ftb_index(vaddr_t pc);
    return pc[13:6] ^ pc[21:14] ^ {4'b0, pc[4:1]};
  endfunction

  function automatic logic [FTB_SET_W-1:0] ftb_set(vaddr_t pc);
    return {ftb_bank(pc), ftb_index(pc)};
  endfunction

  function automatic logic [FTB_TAG_W-1:0] ftb_tag(vaddr_t pc);
    return {pc[VADDR_W-1:14], pc[4:1]};
  endfunction

  function automatic logic [BIM_INDEX_W-1:0] bim_index(vaddr_t pc);
    return pc[10:1] ^ pc[20:11];
  endfunction

  function automatic logic [NLP_INDEX_W-1:0] nlp_index(vaddr_t pc);
    return pc[11:5] ^ pc[18:12];
  endfunction

  // The index and tag together pin down pc[22:1], so two blocks of one
  // 8 MiB target region never share an entry
  function automatic logic [NLP_TAG_W-1:0] nlp_tag(vaddr_t pc);
    return {pc[4:1], pc[22:12]};
  endfunction

  function automatic logic [UBTB_TAG_W-1:0] ubtb_tag(vaddr_t pc);
    return pc[20:1] ^ {1'b0, pc[39:21]} ^ {10'b0, pc[VADDR_W-1:40]};
  endfunction

  // Region bases and targets

  function automatic pc_bases_t pc_bases(vaddr_t pc);
    pc_bases_t bases;
    bases.br_next   = pc[VADDR_W-1:BR_REGION_LSB] + 1'b1;
    bases.br_prev   = pc[VADDR_W-1:BR_REGION_LSB] - 1'b1;
    bases.jmp_next  = pc[VADDR_W-1:JMP_REGION_LSB] + 1'b1;
    bases.jmp_prev  = pc[VADDR_W-1:JMP_REGION_LSB] - 1'b1;
    bases.line_next = pc[VADDR_W-1:FT_CARRY_LSB] + 1'b1;
    return bases;
  endfunction

  function automatic vaddr_t br_target(vaddr_t pc, pc_bases_t bases, logic [BR_LOW_W-1:0] low,
                                       region_e region);
    logic [VADDR_W-1:BR_REGION_LSB] upper;
    case (region)
      REGION_NEXT: upper = bases.br_next;
      REGION_PREV: upper = bases.br_prev;
      default:     upper = pc[VADDR_W-1:BR_REGION_LSB];
    endcase
    return {upper, low, 1'b0};
  endfunction

  function automatic vaddr_t jmp_target(vaddr_t pc, pc_bases_t bases, logic [JMP_LOW_W-1:0] low,
                                        region_e region);
    logic [VADDR_W-1:JMP_REGION_LSB] upper;
    case (region)
      REGION_NEXT: upper = bases.jmp_next;
      REGION_PREV: upper = bases.jmp_prev;
      default:     upper = pc[VADDR_W-1:JMP_REGION_LSB];
    endcase
    return {upper, low, 1'b0};
  endfunction

  // Return 1 when a equals b + 1, modulo the width whose top bit last marks.
  // The two differ in a run of low bits, the run's top bit is set in a alone
  // unless the run fills the width, and the rest are equal. The test is one
  // AND over the bits, with no carry chain.
  function automatic logic region_follows(vaddr_t a, vaddr_t b, vaddr_t last);
    vaddr_t d;
    logic   follows;
    d = a ^ b;
    follows = d[0];
    for (int unsigned i = 0; i + 1 < VADDR_W; i++) begin
      if (d[i+1] && !d[i]) follows = 1'b0;
      if (d[i] && d[i+1] && a[i]) follows = 1'b0;
      if (d[i] && !d[i+1] && !a[i] && !last[i]) follows = 1'b0;
    end
    return follows;
  endfunction

  // Classify the upper bits of a target against those of the block start
  function automatic region_e region_class(vaddr_t pc_upper, vaddr_t target_upper, vaddr_t last);
    if (target_upper == pc_upper) return REGION_SAME;
    if (region_follows(target_upper, pc_upper, last)) return REGION_NEXT;
    if (region_follows(pc_upper, target_upper, last)) return REGION_PREV;
    return REGION_FAR;
  endfunction

  // Classify a target against the block start, used on the training side only
  function automatic region_e br_region(vaddr_t pc, vaddr_t target);
    return region_class(pc >> BR_REGION_LSB, target >> BR_REGION_LSB,
                        vaddr_t'(1) << (VADDR_W - BR_REGION_LSB - 1));
  endfunction

  function automatic region_e jmp_region(vaddr_t pc, vaddr_t target);
    return region_class(
        pc >> JMP_REGION_LSB,
        target >> JMP_REGION_LSB,
        vaddr_t'(1) << (VADDR_W - JMP_REGION_LSB - 1)
    );
  endfunction

  // Start plus twice the fall-through, with the carry taken from the bases
  function automatic vaddr_t fall_through_pc(vaddr_t pc, line_next_t line_next,
                                             block_end_t fall_through);
    logic [FT_CARRY_LSB-1:0] sum;
    sum = {1'b0, pc[FT_CARRY_LSB-1:1]} + FT_CARRY_LSB'(fall_through);
    return {
      sum[FT_CARRY_LSB-1] ? line_next : pc[VADDR_W-1:FT_CARRY_LSB], sum[FT_CARRY_LSB-2:0], 1'b0
    };
  endfunction

  // Entry compression

  function automatic ftb_payload_t ftb_pack(vaddr_t pc, ftb_entry_t entry);
    ftb_payload_t payload;
    payload.fall_through      = entry.fall_through;
    payload.br.valid          = entry.slot[0].valid;
    payload.br.offset         = entry.slot[0].offset;
    payload.br.is_rvc         = entry.slot[0].is_rvc;
    payload.br.always_taken   = entry.slot[0].always_taken;
    payload.br.target_low     = entry.slot[0].target[BR_REGION_LSB-1:1];
    payload.br.region         = br_region(pc, entry.slot[0].target);
    payload.tail.valid        = entry.slot[1].valid;
    payload.tail.offset       = entry.slot[1].offset;
    payload.tail.is_rvc       = entry.slot[1].is_rvc;
    payload.tail.kind         = entry.slot[1].kind;
    payload.tail.is_call      = entry.slot[1].is_call;
    payload.tail.is_ret       = entry.slot[1].is_ret;
    payload.tail.always_taken = entry.slot[1].always_taken;
    payload.tail.target_low   = entry.slot[1].target[JMP_REGION_LSB-1:1];
    payload.tail.region       = jmp_region(pc, entry.slot[1].target);
    return payload;
  endfunction

  // Read a fall-through of zero as a full block, so that no prediction can
  // end a block at its own start
  function automatic block_end_t nonempty_fall_through(block_end_t fall_through);
    return (fall_through == '0) ? block_end_t'(BLOCK_PARCELS) : fall_through;
  endfunction

  // Invalid slots decode to zero, so entries compare equal across stages
  function automatic ftb_entry_t ftb_unpack(vaddr_t pc, pc_bases_t bases, logic valid,
                                            ftb_payload_t payload);
    ftb_entry_t entry;
    entry = '0;
    entry.valid = valid;
    entry.fall_through = nonempty_fall_through(payload.fall_through);
    if (payload.br.valid) begin
      entry.slot[0].valid        = 1'b1;
      entry.slot[0].offset       = payload.br.offset;
      entry.slot[0].is_rvc       = payload.br.is_rvc;
      entry.slot[0].kind         = CFI_BRANCH;
      entry.slot[0].always_taken = payload.br.always_taken;
      entry.slot[0].target       = br_target(pc, bases, payload.br.target_low, payload.br.region);
    end
    if (payload.tail.valid) begin
      entry.slot[1].valid = 1'b1;
      entry.slot[1].offset = payload.tail.offset;
      entry.slot[1].is_rvc = payload.tail.is_rvc;
      entry.slot[1].kind = payload.tail.kind;
      entry.slot[1].is_call = payload.tail.is_call;
      entry.slot[1].is_ret = payload.tail.is_ret;
      entry.slot[1].always_taken = payload.tail.always_taken;
      entry.slot[1].target = jmp_target(pc, bases, payload.tail.target_low, payload.tail.region);
    end
    return entry;
  endfunction

  // Predictions

  function automatic logic [1:0] slot_taken(ftb_entry_t entry, logic [1:0] dir_taken);
    logic [1:0] taken;
    for (int unsigned i = 0; i < 2; i++) begin
      taken[i] = entry.slot[i].valid &&
          (entry.slot[i].kind != CFI_BRANCH || entry.slot[i].always_taken || dir_taken[i]);
    end
    return taken;
  endfunction

  function automatic block_pred_t seq_pred(vaddr_t pc, line_next_t line_next);
    block_pred_t pred;
    pred = '0;
    pred.start_pc = pc;
    pred.fall_through = block_end_t'(BLOCK_PARCELS);
    pred.next_pc = fall_through_pc(pc, line_next, block_end_t'(BLOCK_PARCELS));
    return pred;
  endfunction

  function automatic block_pred_t entry_pred(vaddr_t pc, line_next_t line_next, ftb_entry_t entry,
                                             logic [1:0] dir_taken);
    block_pred_t pred;
    logic [1:0] taken;
    taken = slot_taken(entry, dir_taken);
    pred = '0;
    pred.start_pc = pc;
    pred.fall_through = entry.fall_through;
    pred.ftb_hit = 1'b1;
    pred.slot_valid = {entry.slot[1].valid, entry.slot[0].valid};
    pred.slot_offset = {entry.slot[1].offset, entry.slot[0].offset};
    if (taken[0]) begin
      pred.taken = 1'b1;
      pred.taken_offset = entry.slot[0].offset;
      pred.taken_is_rvc = entry.slot[0].is_rvc;
      pred.next_pc = entry.slot[0].target;
    end else if (taken[1]) begin
      pred.taken = 1'b1;
      pred.taken_offset = entry.slot[1].offset;
      pred.taken_is_rvc = entry.slot[1].is_rvc;
      pred.next_pc = entry.slot[1].target;
    end else begin
      pred.next_pc = fall_through_pc(pc, line_next, entry.fall_through);
    end
    return pred;
  endfunction

  // One history bit per branch slot up to and including the taken one
  function automatic hist_shift_t entry_shift(ftb_entry_t entry, logic [1:0] dir_taken);
    hist_shift_t shift;
    logic [1:0] taken;
    logic br0;
    logic br1;
    taken = slot_taken(entry, dir_taken);
    br0   = entry.slot[0].valid && entry.slot[0].kind == CFI_BRANCH;
    br1   = entry.slot[1].valid && entry.slot[1].kind == CFI_BRANCH && !taken[0];
    shift = '0;
    if (br0 && br1) begin
      shift.count  = 2'd2;
      shift.first  = 1'b0;
      shift.second = taken[1];
    end else if (br0) begin
      shift.count = 2'd1;
      shift.first = taken[0];
    end else if (br1) begin
      shift.count = 2'd1;
      shift.first = taken[1];
    end
    return shift;
  endfunction

  function automatic logic pred_differs(block_pred_t a, hist_shift_t a_shift, block_pred_t b,
                                        hist_shift_t b_shift);
    return a.taken != b.taken || (a.taken && a.taken_offset != b.taken_offset) ||
        a.next_pc != b.next_pc || a_shift != b_shift;
  endfunction

  function automatic ctr2_t ctr_step(ctr2_t ctr, logic taken);
    if (taken) return (ctr == 2'b11) ? ctr : ctr + 2'b01;
    return (ctr == 2'b00) ? ctr : ctr - 2'b01;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // History folding

  // Shift one bit into a fold of the last len bits kept in width bits
  function automatic logic [FOLD_MAX_W-1:0] fold_push(logic [FOLD_MAX_W-1:0] fold, int unsigned len,
                                                      int unsigned width, logic oldest,
                                                      logic newest);
    logic [FOLD_MAX_W-1:0] mixed;
    logic [FOLD_MAX_W-1:0] rotated;
    mixed = fold;
    mixed[(len-1)%width] = mixed[(len-1)%width] ^ oldest;
    rotated = '0;
    for (int unsigned i = 0; i < width; i++) begin
      rotated[(i+1)%width] = mixed[i];
    end
    rotated[0] = rotated[0] ^ newest;
    return rotated;
  endfunction

  function automatic tage_fold_t table_push(tage_fold_t fold, int unsigned len, logic oldest,
                                            logic newest);
    tage_fold_t next;
    next.index =
        FOLD_INDEX_W'(fold_push(FOLD_MAX_W'(fold.index), len, FOLD_INDEX_W, oldest, newest));
    next.tag = FOLD_TAG_W'(fold_push(FOLD_MAX_W'(fold.tag), len, FOLD_TAG_W, oldest, newest));
    next.alt_tag =
        FOLD_ALT_TAG_W'(fold_push(FOLD_MAX_W'(fold.alt_tag), len, FOLD_ALT_TAG_W, oldest, newest));
    return next;
  endfunction

  // Shift one bit into every fold, dropping the first or the second oldest bit
  function automatic folded_hist_t folds_push(folded_hist_t folds, hist_oldest_t oldest,
                                              logic which, logic newest);
    folded_hist_t next;
    next.t0 = HIST_LEN_0
        '(fold_push(FOLD_MAX_W'(folds.t0), HIST_LEN_0, HIST_LEN_0, oldest.t0[which], newest));
    next.t1 = table_push(folds.t1, HIST_LEN_1, oldest.t1[which], newest);
    next.t2 = table_push(folds.t2, HIST_LEN_2, oldest.t2[which], newest);
    next.t3 = table_push(folds.t3, HIST_LEN_3, oldest.t3[which], newest);
    return next;
  endfunction

  // Advance a history state past one block. The shift and path fields arrive
  // late, so every outcome is formed first and one is selected last.
  function automatic hist_state_t hist_advance(hist_state_t state, hist_oldest_t oldest,
                                               hist_shift_t shift, path_info_t path);
    hist_state_t next;
    folded_hist_t one_0;
    folded_hist_t one_1;
    folded_hist_t two_00;
    folded_hist_t two_01;
    logic [PATH_HIST_W-1:0] path_taken;

    one_0 = folds_push(state.folded_hist, oldest, 1'b0, 1'b0);
    one_1 = folds_push(state.folded_hist, oldest, 1'b0, 1'b1);
    two_00 = folds_push(one_0, oldest, 1'b1, 1'b0);
    two_01 = folds_push(one_0, oldest, 1'b1, 1'b1);
    path_taken = {state.path_hist[PATH_HIST_W-2:0], 1'b0} ^ path.start_bits ^
        PATH_HIST_W'(path.offset);

    next = state;
    case (shift.count)
      2'd1: begin
        next.folded_hist = shift.first ? one_1 : one_0;
        next.ghist_ptr   = state.ghist_ptr + GHIST_PTR_W'(1);
      end
      2'd2: begin
        next.folded_hist = shift.second ? two_01 : two_00;
        next.ghist_ptr   = state.ghist_ptr + GHIST_PTR_W'(2);
      end
      default: ;
    endcase
    if (path.taken) next.path_hist = path_taken;
    return next;
  endfunction

endpackage
