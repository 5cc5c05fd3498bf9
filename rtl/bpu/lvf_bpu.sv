// Branch prediction unit

module lvf_bpu
  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
  import lvf_ras_pkg::*;
  import lvf_ittage_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  lvf_pkg::vaddr_t      boot_pc,
    input  logic                 start,
    output logic                 init_done,
    input  lvf_pkg::cfg_enable_t cfg,
           lvf_bpu_ftq_if.bpu    ftq,
           lvf_bpu_update_if.bpu update
);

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

  // Training fields of the return stack and ITTAGE, held beside train_q
  typedef struct packed {
    logic                   cfi_is_call;
    logic                   cfi_is_ret;
    vaddr_t                 cfi_return;
    logic                   mispredict;
    logic                   base_right;
    logic [PATH_HIST_W-1:0] path_hist;
    folded_hist_t           folded_hist;
    ittage_meta_t           ittage_meta;
    ras_slot_t              ras_tosw;
  } target_train_t;

  // Boot and array walk
  vaddr_t                        boot_pc_q;
  logic                          init_active_q;
  logic                          init_done_q;
  logic         [INIT_ROW_W-1:0] init_row_q;
  logic                          start_seen_q;
  logic                          booted_q;
  logic                          boot_go;

  // s0
  s0_source_e                    s0_source;
  logic                          s0_fire;
  vaddr_t                        s0_pc;

  // s1
  logic                          s1_valid_q;
  vaddr_t                        s1_pc_q;
  pc_bases_t                     s1_bases;
  logic                          ubtb_hit;
  block_pred_t                   ubtb_pred;
  hist_shift_t                   ubtb_shift;
  logic                          nlp_hit;
  block_pred_t                   nlp_pred;
  hist_shift_t                   nlp_shift;
  logic                          ubtb_use;
  logic                          nlp_use;
  block_pred_t                   s1_pred;
  hist_shift_t                   s1_shift;
  logic                          s1_ftb_hit;
  logic         [ FTB_WAY_W-1:0] s1_ftb_way;
  ftb_entry_t                    s1_ftb_entry;
  ctr2_t        [           1:0] s1_bim_ctr;
  logic                          wbuf_force;
  logic                          ras_full;
  logic                          s1_enq_fire;
  logic         [ FTB_BANKS-1:0] ftb_wbuf_full;

  // s2
  logic                          s2_valid_q;
  vaddr_t                        s2_pc_q;
  ftq_ptr_t                      s2_ptr_q;
  line_next_t                    s2_line_next_q;
  block_pred_t                   s2_prev_pred_q;
  hist_shift_t                   s2_prev_shift_q;
  logic                          s2_ftb_hit_q;
  logic         [ FTB_WAY_W-1:0] s2_ftb_way_q;
  ftb_entry_t                    s2_ftb_entry_q;
  ctr2_t        [           1:0] s2_bim_ctr_q;
  logic                          s2_nlp_hit_q;
  logic                          s2_ubtb_hit_q;
  block_pred_t                   s2_ftb_pred;
  block_pred_t                   s2_pred;
  hist_shift_t                   s2_shift;
  ftb_entry_t                    s2_ftb_entry;
  bpu_meta_t                     s2_meta;
  logic                          s2_valid;
  logic                          s2_override;

  // s3
  logic                          s3_valid_q;
  ftq_ptr_t                      s3_ptr_q;
  block_pred_t                   s3_prev_pred_q;
  hist_shift_t                   s3_prev_shift_q;
  ftb_entry_t                    s3_ftb_entry_q;
  bpu_meta_t                     s3_meta_q;
  line_next_t                    s3_line_next_q;
  bpu_meta_t                     s3_meta;
  block_pred_t                   s3_pred;
  hist_shift_t                   s3_shift;
  logic                          s3_override;

  // History inputs
  path_info_t                    s1_path;
  path_info_t                    s2_path;
  path_info_t                    s3_path;
  hist_state_t                   restart_state;

  // Training
  logic                          train_valid_q;
  train_req_t                    train_q;
  logic                          train_done;
  logic                          ftb_train_push;
  logic                          train_accept;
  ftb_payload_t                  train_payload;
  logic                          train_taken;
  logic                          train_is_rvc;
  logic                          train_taken_is_br;
  logic                          train_br_before;
  logic                          train_fall_valid;
  logic         [           1:0] train_entry_br;
  logic                          train_ubtb_hit;
  logic                          train_ubtb_alloc;
  logic                          train_nlp_alloc;

  // Capture the boot PC while reset is held
  always_ff @(posedge clk) begin
    if (!rst_n) boot_pc_q <= boot_pc;
  end

  // Clear the arrays, then wait for every unit before the first prediction
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_done_q   <= 1'b0;
      init_row_q    <= '0;
      start_seen_q  <= 1'b0;
      booted_q      <= 1'b0;
    end else begin
      if (init_active_q) begin
        init_row_q <= init_row_q + INIT_ROW_W'(1);
        if (init_row_q == INIT_ROW_W'(INIT_ROWS - 1)) begin
          init_active_q <= 1'b0;
          init_done_q   <= 1'b1;
        end
      end
      if (start) start_seen_q <= 1'b1;
      if (s0_fire && s0_source == S0_BOOT) booted_q <= 1'b1;
    end
  end

  assign init_done = init_done_q;
  assign boot_go   = init_done_q && (start || start_seen_q) && !booted_q;

  // History of s0, s3 direction and training inputs of TAGE-SC
  hist_state_t                                           s0_hist;
  logic                     [lvf_tage_pkg::BR_SLOTS-1:0] tage_s3_taken;
  lvf_tage_pkg::tage_meta_t                              tage_s3_meta;
  lvf_tage_pkg::sc_meta_t                                sc_s3_meta;
  hist_state_t                                           tage_train_hist_q;
  lvf_tage_pkg::tage_meta_t                              tage_train_meta_q;
  lvf_tage_pkg::sc_meta_t                                sc_train_meta_q;
  vaddr_t                                                s3_pc_q;
  logic                                                  train_far;

  // Local history outputs and training inputs
  logic                                                  local_full;
  local_ptrs_t                                           local_s1_ptr;
  logic                     [                       1:0] local_s3_taken;
  local_meta_t                                           local_s3_meta;
  local_ptrs_t                                           local_train_ptr_q;
  local_meta_t                                           local_train_meta_q;

  // s0: pick the next block by priority
  always_comb begin
    if (ftq.restart.valid) s0_source = S0_RESTART;
    else if (s3_override) s0_source = S0_S3;
    else if (s2_override) s0_source = S0_S2;
    else if (s1_enq_fire) s0_source = S0_S1;
    else if (boot_go) s0_source = S0_BOOT;
    else s0_source = S0_NONE;
  end

  assign s0_fire = !ftq.kill && s0_source != S0_NONE;

  // Pick the s0 data without the enqueue, which arrives late from the FTQ
  // and the return stack. A block that stays in s1 makes s0 idle, so the
  // addresses it drives in that cycle are not read.
  s0_source_e s0_pick;

  always_comb begin
    if (ftq.restart.valid) s0_pick = S0_RESTART;
    else if (s3_override) s0_pick = S0_S3;
    else if (s2_override) s0_pick = S0_S2;
    else if (s1_valid_q) s0_pick = S0_S1;
    else s0_pick = S0_BOOT;
  end

  always_comb begin
    case (s0_pick)
      S0_RESTART: s0_pc = ftq.restart.target;
      S0_S3:      s0_pc = s3_pred.next_pc;
      S0_S2:      s0_pc = s2_pred.next_pc;
      S0_S1:      s0_pc = s1_pred.next_pc;
      default:    s0_pc = boot_pc_q;
    endcase
  end

  // s1: next-line and uBTB lookup, FTB match, enqueue
  assign s1_bases = pc_bases(s1_pc_q);

  lvf_ubtb u_ubtb (
      .clk              (clk),
      .rst_n            (rst_n),
      .s1_pc            (s1_pc_q),
      .s1_bases         (s1_bases),
      .s1_touch         (s1_enq_fire && ubtb_use),
      .s1_hit           (ubtb_hit),
      .s1_pred          (ubtb_pred),
      .s1_shift         (ubtb_shift),
      .train_valid      (train_done),
      .train_pc         (train_q.start_pc),
      .train_entry_valid(train_q.entry_known),
      .train_payload    (train_payload),
      .train_br_valid   (train_q.br_valid),
      .train_br_taken   (train_q.br_taken),
      .train_alloc      (train_ubtb_alloc),
      .train_hit        (train_ubtb_hit)
  );

  lvf_nlp u_nlp (
      .clk               (clk),
      .rst_n             (rst_n),
      .s1_pc             (s1_pc_q),
      .s1_bases          (s1_bases),
      .s1_hit            (nlp_hit),
      .s1_pred           (nlp_pred),
      .s1_shift          (nlp_shift),
      .train_valid       (train_done),
      .train_pc          (train_q.start_pc),
      .train_taken       (train_taken),
      .train_offset      (train_q.cfi_offset),
      .train_is_rvc      (train_is_rvc),
      .train_taken_is_br (train_taken_is_br),
      .train_br_before   (train_br_before),
      .train_target      (train_q.cfi_target),
      .train_fall_valid  (train_fall_valid),
      .train_fall_through(train_q.entry.fall_through[OFFSET_W-1:0]),
      .train_two_br      (&train_entry_br),
      .train_ubtb_hit    (train_ubtb_hit),
      .train_alloc       (train_nlp_alloc)
  );

  // With its predictions off, the NLP gets every taken block wrong. A target
  // more than one 8 MiB region away cannot be stored, so it is never filled.
  assign train_far = train_taken && jmp_region(train_q.start_pc, train_q.cfi_target) == REGION_FAR;
  assign train_ubtb_alloc = (train_nlp_alloc || (!cfg.nlp && train_taken)) && !train_far;

  assign ubtb_use = cfg.ubtb && ubtb_hit;
  assign nlp_use = cfg.nlp && nlp_hit && !ubtb_use;

  always_comb begin
    if (ubtb_use) begin
      s1_pred  = ubtb_pred;
      s1_shift = ubtb_shift;
    end else if (nlp_use) begin
      s1_pred  = nlp_pred;
      s1_shift = nlp_shift;
    end else begin
      s1_pred  = seq_pred(s1_pc_q, s1_bases.line_next);
      s1_shift = '0;
    end
  end

  // Give the tables one cycle when a write buffer is full
  assign wbuf_force = |ftb_wbuf_full;

  assign ftq.enq_valid = s1_valid_q && !ftq.kill && !s2_override && !s3_override && !wbuf_force &&
      !ras_full && !local_full;
  assign ftq.enq_pred = s1_pred;
  assign s1_enq_fire = ftq.enq_valid && ftq.enq_ready;

  // FTB writes that the s1 lookup saw, carried to training in the meta
  logic [FTB_SEQ_W-1:0] s1_ftb_stamp;
  logic [FTB_SEQ_W-1:0] s2_ftb_stamp_q;
  logic [FTB_SEQ_W-1:0] train_stamp_q;

  lvf_ftb u_ftb (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_valid       (init_active_q),
      .init_row         (init_row_q),
      .rd_valid         (s0_fire),
      .rd_pc            (s0_pc),
      .s1_pc            (s1_pc_q),
      .s1_bases         (s1_bases),
      .s1_hit           (s1_ftb_hit),
      .s1_way           (s1_ftb_way),
      .s1_entry         (s1_ftb_entry),
      .s1_stamp         (s1_ftb_stamp),
      .touch_valid      (s2_valid && s2_ftb_hit_q),
      .touch_pc         (s2_pc_q),
      .touch_way        (s2_ftb_way_q),
      .train_valid      (ftb_train_push),
      .train_pc         (train_q.start_pc),
      .train_hit        (train_q.old_hit),
      .train_way        (train_q.ftb_way),
      .train_entry_valid(train_q.entry.valid),
      .train_payload    (train_payload),
      .train_stamp      (train_stamp_q),
      .wbuf_full        (ftb_wbuf_full)
  );

  lvf_bimodal u_bimodal (
      .clk           (clk),
      .init_valid    (init_active_q),
      .init_row      (init_row_q),
      .s1_pc         (s1_pc_q),
      .s1_ctr        (s1_bim_ctr),
      .train_valid   (train_done),
      .train_pc      (train_q.start_pc),
      .train_br_valid(train_q.br_valid),
      .train_br_taken(train_q.br_taken)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (ftq.kill) begin
      s1_valid_q <= 1'b0;
    end else if (s0_fire) begin
      s1_valid_q <= 1'b1;
    end else if (s1_enq_fire || s2_override || s3_override) begin
      s1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_fire) s1_pc_q <= s0_pc;
  end

  // s2: FTB entry and bimodal direction
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_enq_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_enq_fire) begin
      s2_pc_q         <= s1_pc_q;
      s2_ptr_q        <= ftq.enq_ptr;
      s2_line_next_q  <= s1_bases.line_next;
      s2_prev_pred_q  <= s1_pred;
      s2_prev_shift_q <= s1_shift;
      s2_ftb_hit_q    <= s1_ftb_hit;
      s2_ftb_way_q    <= s1_ftb_way;
      s2_ftb_entry_q  <= s1_ftb_entry;
      s2_ftb_stamp_q  <= s1_ftb_stamp;
      s2_bim_ctr_q    <= s1_bim_ctr;
      s2_nlp_hit_q    <= cfg.nlp && nlp_hit;
      s2_ubtb_hit_q   <= ubtb_use;
    end
  end

  always_comb begin
    logic [1:0] dir_taken;
    dir_taken = {s2_bim_ctr_q[1][1], s2_bim_ctr_q[0][1]};
    if (s2_ftb_hit_q) begin
      s2_ftb_pred = entry_pred(s2_pc_q, s2_line_next_q, s2_ftb_entry_q, dir_taken);
      s2_shift = entry_shift(s2_ftb_entry_q, dir_taken);
      s2_ftb_entry = s2_ftb_entry_q;
    end else begin
      s2_ftb_pred = seq_pred(s2_pc_q, s2_line_next_q);
      s2_shift = '0;
      s2_ftb_entry = '0;
    end
  end

  // s2 return target and the block's push or pop
  ras_action_t s2_ras_action;
  vaddr_t      s2_ras_top;

  always_comb begin
    s2_ras_action = ras_block_action(s2_ftb_pred, s2_ftb_entry, s2_pc_q, s2_line_next_q);
    s2_pred = s2_ftb_pred;
    if (cfg.ras && s2_ras_action.pop) s2_pred.next_pc = s2_ras_top;
  end

  assign s2_valid = s2_valid_q && !s3_override;
  // Compare the return target beside the FTB prediction, so that the override
  // does not wait for the target select
  logic s2_ret_use;
  logic s2_differs_ftb;
  logic s2_differs_ret;

  assign s2_ret_use = cfg.ras && s2_ras_action.pop;
  assign s2_differs_ftb = pred_differs(s2_ftb_pred, s2_shift, s2_prev_pred_q, s2_prev_shift_q);
  assign s2_differs_ret = pred_differs(
      same_next_pc(s2_ftb_pred, s2_prev_pred_q), s2_shift, s2_prev_pred_q, s2_prev_shift_q
  ) || s2_ras_top != s2_prev_pred_q.next_pc;
  assign s2_override = s2_valid && (s2_ret_use ? s2_differs_ret : s2_differs_ftb);

  always_comb begin
    s2_meta = '0;
    s2_meta.nlp_hit = s2_nlp_hit_q;
    s2_meta.ubtb_hit = s2_ubtb_hit_q;
    s2_meta.ftb_hit = s2_ftb_hit_q;
    s2_meta.ftb_way = s2_ftb_way_q;
    s2_meta.ftb_stamp = s2_ftb_stamp_q;
    s2_meta.bim_ctr = s2_bim_ctr_q;
  end

  assign ftq.s2_valid = s2_valid;
  assign ftq.s2_override = s2_override;
  assign ftq.s2_ptr = s2_ptr_q;
  assign ftq.s2_pred = s2_pred;
  assign ftq.s2_ftb_entry = s2_ftb_entry;

  // s3: final prediction and meta
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid && !ftq.kill;
    end
  end

  always_ff @(posedge clk) begin
    s3_ptr_q        <= s2_ptr_q;
    s3_prev_pred_q  <= s2_pred;
    s3_prev_shift_q <= s2_shift;
    s3_ftb_entry_q  <= s2_ftb_entry;
    s3_meta_q       <= s2_meta;
    s3_line_next_q  <= s2_line_next_q;
  end

  // s3 direction: the FTB entry again, with the TAGE-SC directions
  always_ff @(posedge clk) begin
    s3_pc_q <= s2_pc_q;
  end

  block_pred_t s3_dir_pred;

  always_comb begin
    if (s3_ftb_entry_q.valid) begin
      s3_dir_pred = entry_pred(s3_pc_q, s3_line_next_q, s3_ftb_entry_q, local_s3_taken);
      s3_shift    = entry_shift(s3_ftb_entry_q, local_s3_taken);
    end else begin
      s3_dir_pred = s3_prev_pred_q;
      s3_shift    = s3_prev_shift_q;
    end
  end

  // s3 targets: the return stack, then ITTAGE for other indirect jumps
  ras_action_t      s3_ras_action;
  vaddr_t           s3_ras_top;
  ittage_provider_t s3_ittage;
  logic             s3_indirect;
  logic             s3_ittage_use;

  always_comb begin
    s3_ras_action =
        ras_block_action(s3_dir_pred, s3_ftb_entry_q, s3_dir_pred.start_pc, s3_line_next_q);
    s3_indirect = s3_dir_pred.taken && s3_ftb_entry_q.slot[1].valid &&
        s3_ftb_entry_q.slot[1].kind == CFI_JALR && !s3_ftb_entry_q.slot[1].is_ret &&
        s3_dir_pred.taken_offset == s3_ftb_entry_q.slot[1].offset;
    s3_ittage_use = cfg.ittage && s3_indirect && s3_ittage.table_id != '0;
    s3_pred = s3_dir_pred;
    if (cfg.ras && s3_ras_action.pop) begin
      s3_pred.next_pc = s3_ras_top;
    end else if (s3_ittage_use) begin
      s3_pred.next_pc = {s3_ittage.target, 1'b0};
    end
  end

  always_comb begin
    ittage_meta_t ittage_meta;
    ittage_meta.used = s3_ittage_use;
    ittage_meta.target = s3_ittage.target;
    ittage_meta.ctr = s3_ittage.ctr;
    ittage_meta.table_id = s3_ittage.table_id;
    s3_meta = s3_meta_q;
    s3_meta.tage_meta = tage_s3_meta;
    s3_meta.sc_meta = sc_s3_meta;
    s3_meta.ittage_meta = ittage_meta;
    s3_meta.local_meta = local_s3_meta;
  end

  // Compare each target from registers beside the direction, as at s2
  logic s3_ret_use;
  logic s3_differs_dir;
  logic s3_differs_ret;
  logic s3_differs_ittage;
  logic s3_differs_kept;

  assign s3_ret_use = cfg.ras && s3_ras_action.pop;
  assign s3_differs_dir = pred_differs(s3_dir_pred, s3_shift, s3_prev_pred_q, s3_prev_shift_q);
  assign s3_differs_kept = pred_differs(
      same_next_pc(s3_dir_pred, s3_prev_pred_q), s3_shift, s3_prev_pred_q, s3_prev_shift_q
  );
  assign s3_differs_ret = s3_differs_kept || s3_ras_top != s3_prev_pred_q.next_pc;
  assign s3_differs_ittage = s3_differs_kept ||
      s3_ittage.target != s3_prev_pred_q.next_pc[VADDR_W-1:1];

  always_comb begin
    if (s3_ret_use) s3_override = s3_valid_q && s3_differs_ret;
    else if (s3_ittage_use) s3_override = s3_valid_q && s3_differs_ittage;
    else s3_override = s3_valid_q && s3_differs_dir;
  end

  assign ftq.s3_valid = s3_valid_q;
  assign ftq.s3_override = s3_override;
  assign ftq.s3_ptr = s3_ptr_q;
  assign ftq.s3_pred = s3_pred;
  assign ftq.s3_ftb_entry = s3_ftb_entry_q;
  assign ftq.s3_meta = s3_meta;

  // History
  always_comb begin
    s1_path = '{
        taken: s1_pred.taken,
        start_bits: s1_pred.start_pc[PATH_HIST_W:1],
        offset: s1_pred.taken_offset
    };
    s2_path = '{
        taken: s2_pred.taken,
        start_bits: s2_pred.start_pc[PATH_HIST_W:1],
        offset: s2_pred.taken_offset
    };
    s3_path = '{
        taken: s3_pred.taken,
        start_bits: s3_pred.start_pc[PATH_HIST_W:1],
        offset: s3_pred.taken_offset
    };
    restart_state = '{
        ghist_ptr: ftq.restart.snapshot.ghist_ptr,
        path_hist: ftq.restart.snapshot.path_hist,
        folded_hist: ftq.restart.snapshot.folded_hist
    };
  end

  bpu_snapshot_t hist_snapshot;

  lvf_bpu_history u_history (
      .clk                (clk),
      .rst_n              (rst_n),
      .s0_fire            (s0_fire),
      .s0_source          (s0_pick),
      .s1_advance         (s1_enq_fire),
      .s1_path            (s1_path),
      .s1_shift           (s1_shift),
      .s2_path            (s2_path),
      .s2_shift           (s2_shift),
      .s3_path            (s3_path),
      .s3_shift           (s3_shift),
      .restart_state      (restart_state),
      .restart_oldest     (ftq.restart.snapshot.hist_oldest),
      .restart_slot_valid (ftq.restart.pred.slot_valid),
      .restart_slot_offset(ftq.restart.pred.slot_offset),
      .restart_start_bits (ftq.restart.pred.start_pc[PATH_HIST_W:1]),
      .restart_cfi_offset (ftq.restart.cfi_offset),
      .restart_cfi_valid  (ftq.restart.cfi_valid),
      .restart_cfi_taken  (ftq.restart.cfi_taken),
      .restart_cfi_kind   (ftq.restart.cfi_kind),
      .s1_snapshot        (hist_snapshot),
      .s0_hist            (s0_hist)
  );

  // Return stack
  target_train_t target_train_q;
  ras_state_t    ras_s1_state;
  ras_action_t   ras_restart_action;
  ras_action_t   ras_commit_action;
  logic          ras_commit_valid;

  always_comb begin
    ras_restart_action.pop = ftq.restart.cfi_valid && ftq.restart.cfi_taken &&
        ftq.restart.cfi_is_ret;
    ras_restart_action.push = ftq.restart.cfi_valid && ftq.restart.cfi_taken &&
        ftq.restart.cfi_is_call;
    ras_restart_action.addr = ftq.restart.cfi_pc +
        (ftq.restart.cfi_is_rvc ? VADDR_W'(2) : VADDR_W'(4));
  end

  assign ras_commit_valid = train_done;
  assign ras_commit_action = '{
          push: train_q.cfi_valid && train_q.cfi_taken && target_train_q.cfi_is_call,
          pop: train_q.cfi_valid && train_q.cfi_taken && target_train_q.cfi_is_ret,
          addr: target_train_q.cfi_return
      };

  lvf_ras u_ras (
      .clk           (clk),
      .rst_n         (rst_n),
      .s1_valid      (s1_valid_q),
      .s1_state      (ras_s1_state),
      .full          (ras_full),
      .s2_valid      (s2_valid),
      .s2_action     (s2_ras_action),
      .s2_top        (s2_ras_top),
      .s3_override   (s3_override),
      .s3_action     (s3_ras_action),
      .s3_top        (s3_ras_top),
      .restart_valid (ftq.restart.valid),
      .restart_state (ras_from_snapshot(ftq.restart.snapshot)),
      .restart_action(ras_restart_action),
      .commit_valid  (ras_commit_valid),
      .commit_tosw   (target_train_q.ras_tosw),
      .commit_action (ras_commit_action)
  );

  always_comb begin
    ftq.enq_snapshot = ras_to_snapshot(hist_snapshot, ras_s1_state);
    ftq.enq_snapshot.local_ptr = local_s1_ptr;
  end

  // ITTAGE
  logic ittage_train;

  lvf_ittage u_ittage (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_valid      (init_active_q),
      .init_row        (init_row_q),
      .s1_valid        (s1_valid_q),
      .s1_pc           (s1_pc_q),
      .s1_hist         (hist_snapshot.folded_hist),
      .s1_path         (hist_snapshot.path_hist),
      .s3_provider     (s3_ittage),
      .train_valid     (ittage_train),
      .train_pc        (train_q.start_pc),
      .train_hist      (target_train_q.folded_hist),
      .train_path      (target_train_q.path_hist),
      .train_target    (train_q.cfi_target),
      .train_mispredict(target_train_q.mispredict),
      .train_base_right(target_train_q.base_right),
      .train_meta      (target_train_q.ittage_meta)
  );

  assign ittage_train = train_done && train_q.cfi_valid && train_q.cfi_taken &&
      train_q.cfi_kind == CFI_JALR && !target_train_q.cfi_is_ret;

  // Training: one request at a time, applied to every table in one cycle
  assign train_done = train_valid_q && !(train_q.ftb_write && ftb_wbuf_full[ftb_bank(
      train_q.start_pc
  )]);
  assign ftb_train_push = train_done && train_q.ftb_write;
  assign update.ready = rst_n && init_done_q && (!train_valid_q || train_done);
  assign train_accept = update.valid && update.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      train_valid_q <= 1'b0;
    end else if (train_accept) begin
      train_valid_q <= 1'b1;
    end else if (train_done) begin
      train_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (train_accept) begin
      train_q.start_pc    <= update.start_pc;
      train_q.ftb_way     <= update.meta.ftb_way;
      train_q.old_hit     <= update.old_hit;
      train_q.ftb_write   <= update.ftb_write;
      train_q.entry_known <= update.ftb_write || update.old_hit;
      train_q.entry       <= update.ftb_write ? update.new_entry : update.old_entry;
      train_q.br_valid    <= update.br_valid;
      train_q.br_taken    <= update.br_taken;
      train_q.cfi_valid   <= update.cfi_valid;
      train_q.cfi_taken   <= update.cfi_taken;
      train_q.cfi_offset  <= update.cfi_offset;
      train_q.cfi_kind    <= update.cfi_kind;
      train_q.cfi_target  <= update.cfi_target;
      train_stamp_q       <= update.meta.ftb_stamp;
    end
  end

  // TAGE-SC training inputs, held with the packet
  always_ff @(posedge clk) begin
    if (train_accept) begin
      tage_train_hist_q <= '{
          ghist_ptr: update.snapshot.ghist_ptr,
          path_hist: update.snapshot.path_hist,
          folded_hist: update.snapshot.folded_hist
      };
      tage_train_meta_q <= update.meta.tage_meta;
      sc_train_meta_q <= update.meta.sc_meta;
    end
  end

  // TAGE-SC: looked up from s0, directions at s3, trained with every packet
  lvf_tage_sc u_tage_sc (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_valid     (init_active_q),
      .init_row       (init_row_q),
      .cfg_tage       (cfg.tage),
      .cfg_sc         (cfg.sc),
      .s0_valid       (s0_fire),
      .s0_pc          (s0_pc),
      .s0_hist        (s0_hist),
      .s1_advance     (s1_enq_fire),
      .s1_base_taken  ({s1_bim_ctr[1][1], s1_bim_ctr[0][1]}),
      .s3_taken       (tage_s3_taken),
      .s3_tage_meta   (tage_s3_meta),
      .s3_sc_meta     (sc_s3_meta),
      .train_valid    (train_done),
      .train_pc       (train_q.start_pc),
      .train_hist     (tage_train_hist_q),
      .train_br_valid (train_q.br_valid),
      .train_br_taken (train_q.br_taken),
      .train_tage_meta(tage_train_meta_q),
      .train_sc_meta  (sc_train_meta_q)
  );

  // Local history: looked up at s2, directions at s3, trained with every packet
  always_ff @(posedge clk) begin
    if (train_accept) begin
      local_train_ptr_q  <= update.snapshot.local_ptr;
      local_train_meta_q <= update.meta.local_meta;
    end
  end

  lvf_local u_local (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_local          (cfg.tage && cfg.local_hist),
      .s2_block           (s2_valid_q),
      .s2_pc              (s2_pc_q),
      .s2_ftb_hit         (s2_ftb_hit_q),
      .s2_entry           (s2_ftb_entry_q),
      .s2_dir             ({s2_bim_ctr_q[1][1], s2_bim_ctr_q[0][1]}),
      .s1_ptr             (local_s1_ptr),
      .full               (local_full),
      .s3_tsc_taken       (tage_s3_taken),
      .s3_override        (s3_override),
      .s3_taken           (local_s3_taken),
      .s3_meta            (local_s3_meta),
      .restart_valid      (ftq.restart.valid),
      .restart_ptr        (ftq.restart.snapshot.local_ptr),
      .restart_start_pc   (ftq.restart.pred.start_pc),
      .restart_slot_valid (ftq.restart.pred.slot_valid),
      .restart_slot_offset(ftq.restart.pred.slot_offset),
      .restart_cfi_valid  (ftq.restart.cfi_valid),
      .restart_cfi_taken  (ftq.restart.cfi_taken),
      .restart_cfi_kind   (ftq.restart.cfi_kind),
      .restart_cfi_offset (ftq.restart.cfi_offset),
      .restart_cfi_pc     (ftq.restart.cfi_pc),
      .train_valid        (train_done),
      .train_pc           (train_q.start_pc),
      .train_offset       ({train_q.entry.slot[1].offset, train_q.entry.slot[0].offset}),
      .train_br_valid     (train_q.br_valid),
      .train_br_taken     (train_q.br_taken),
      .train_ptr          (local_train_ptr_q),
      .train_meta         (local_train_meta_q)
  );

  // The FTQ keeps the meta at the widths of the predictor package
  localparam int unsigned TAGE_META_BITS = $bits(lvf_tage_pkg::tage_meta_t);
  localparam int unsigned SC_META_BITS = $bits(lvf_tage_pkg::sc_meta_t);

  if (TAGE_META_BITS != TAGE_META_W || SC_META_BITS != SC_META_W) begin : g_meta_check
    $error("lvf_bpu: TAGE or SC meta width does not match lvf_bpu_pkg");
  end

  // Hold what the return stack and ITTAGE train from
  always_ff @(posedge clk) begin
    if (train_accept) begin
      target_train_q.cfi_is_call <= update.cfi_is_call;
      target_train_q.cfi_is_ret <= update.cfi_is_ret;
      target_train_q.cfi_return <= update.start_pc + VADDR_W'({update.cfi_offset, 1'b0}) +
          (update.cfi_is_rvc ? VADDR_W'(2) : VADDR_W'(4));
      target_train_q.mispredict <= update.mispredict;
      target_train_q.base_right <= update.old_hit && update.old_entry.slot[1].valid &&
          update.old_entry.slot[1].offset == update.cfi_offset &&
          update.old_entry.slot[1].target == update.cfi_target;
      target_train_q.path_hist <= update.snapshot.path_hist;
      target_train_q.folded_hist <= update.snapshot.folded_hist;
      target_train_q.ittage_meta <= update.meta.ittage_meta;
      target_train_q.ras_tosw <= {update.snapshot.ras_tosw_wrap, update.snapshot.ras_tosw};
    end
  end

  // Derive what the tables need from the held packet
  always_comb begin
    train_payload = ftb_pack(train_q.start_pc, train_q.entry);
    train_taken = train_q.cfi_valid && train_q.cfi_taken;
    train_taken_is_br = train_q.cfi_kind == CFI_BRANCH;
    train_br_before = train_taken_is_br ? &train_q.br_valid : |train_q.br_valid;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      train_entry_br[slot] = train_q.entry.slot[slot].valid &&
          train_q.entry.slot[slot].kind == CFI_BRANCH;
    end
    train_fall_valid = train_q.entry_known && |train_entry_br &&
        !(train_q.entry.slot[1].valid && train_q.entry.slot[1].kind != CFI_BRANCH) &&
        train_q.entry.fall_through != '0 &&
        train_q.entry.fall_through <= block_end_t'(BLOCK_PARCELS);
    train_is_rvc = 1'b0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (train_q.entry.slot[slot].valid &&
          train_q.entry.slot[slot].offset == train_q.cfi_offset) begin
        train_is_rvc = train_q.entry.slot[slot].is_rvc;
      end
    end
  end

  // Collect the inputs that only TAGE and SC will read
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{
      cfg.uop_cache,
      cfg.prefetch,
      cfg.fusion,
      ftq.restart.backend,
      ftq.restart.ptr,
      ftq.restart.snapshot.ras_sctr,
      update.snapshot.ghist_ptr,
      update.snapshot.hist_oldest,
      update.snapshot.ras_ssp,
      update.snapshot.ras_sctr,
      update.snapshot.ras_tosr,
      update.snapshot.ras_top,
      update.snapshot.ras_tosr_wrap,
      update.snapshot.ras_tosr_valid,
      update.meta.nlp_hit,
      update.meta.ubtb_hit,
      update.meta.ftb_hit,
      update.meta.bim_ctr,
      update.false_hit,
      update.pred
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
