// BPU control, fast predictors and history

module lvf_bpu_core
  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
  import lvf_ras_pkg::*;
  import lvf_ittage_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  lvf_pkg::vaddr_t                            boot_pc,
    input  logic                                       start,
    output logic                                       init_done,
    input  lvf_pkg::cfg_enable_t                       cfg,
           lvf_bpu_ftq_if.bpu                          ftq,
           lvf_bpu_update_if.bpu                       update,
    output logic                                       init_valid,
    output logic                     [ INIT_ROW_W-1:0] init_row,
    output logic                                       s0_valid,
    output vaddr_t                                     s0_pc,
    output hist_state_t                                s0_hist,
    output logic                                       s1_valid,
    output vaddr_t                                     s1_pc,
    output pc_bases_t                                  s1_bases,
    output logic                                       s1_advance,
    output logic                     [            1:0] s1_base_taken,
    output folded_hist_t                               s1_folded_hist,
    output logic                     [PATH_HIST_W-1:0] s1_path_hist,
    input  logic                                       ftb_s1_hit,
    input  logic                     [  FTB_WAY_W-1:0] ftb_s1_way,
    input  ftb_entry_t                                 ftb_s1_entry,
    input  logic                     [  FTB_SEQ_W-1:0] ftb_s1_stamp,
    input  logic                     [  FTB_BANKS-1:0] ftb_wbuf_full,
    output logic                                       ftb_touch_valid,
    output vaddr_t                                     ftb_touch_pc,
    output logic                     [  FTB_WAY_W-1:0] ftb_touch_way,
    output logic                                       ftb_train_valid,
    output logic                                       ftb_train_hit,
    output logic                     [  FTB_WAY_W-1:0] ftb_train_way,
    output logic                                       ftb_train_entry_valid,
    output ftb_payload_t                               ftb_train_payload,
    output logic                     [  FTB_SEQ_W-1:0] ftb_train_stamp,
    output logic                                       train_valid,
    output vaddr_t                                     train_pc,
    input  logic                     [            1:0] tage_s3_taken,
    input  lvf_tage_pkg::tage_meta_t                   tage_s3_meta,
    input  lvf_tage_pkg::sc_meta_t                     sc_s3_meta,
    output hist_state_t                                tage_train_hist,
    output logic                     [            1:0] tage_train_br_valid,
    output logic                     [            1:0] tage_train_br_taken,
    output lvf_tage_pkg::tage_meta_t                   tage_train_meta,
    output lvf_tage_pkg::sc_meta_t                     sc_train_meta,
    input  ittage_provider_t                           ittage_s3_provider,
    output logic                                       ittage_train_valid,
    output folded_hist_t                               ittage_train_hist,
    output logic                     [PATH_HIST_W-1:0] ittage_train_path,
    output vaddr_t                                     ittage_train_target,
    output logic                                       ittage_train_mispredict,
    output logic                                       ittage_train_base_right,
    output ittage_meta_t                               ittage_train_meta
);

  // Boot and array walk
  vaddr_t                         boot_pc_q;
  logic                           init_active_q;
  logic                           init_done_q;
  logic          [INIT_ROW_W-1:0] init_row_q;
  logic                           start_seen_q;
  logic                           booted_q;
  logic                           boot_go;

  // s0
  s0_source_e                     s0_source;
  logic                           s0_fire;

  // s1
  logic                           s1_valid_q;
  vaddr_t                         s1_pc_q;
  logic                           ubtb_hit;
  block_pred_t                    ubtb_pred;
  hist_shift_t                    ubtb_shift;
  logic                           nlp_hit;
  block_pred_t                    nlp_pred;
  hist_shift_t                    nlp_shift;
  logic                           ubtb_use;
  logic                           nlp_use;
  block_pred_t                    s1_pred;
  hist_shift_t                    s1_shift;
  ctr2_t         [           1:0] s1_bim_ctr;
  logic                           wbuf_force;
  logic                           ras_full;
  logic                           local_full;
  logic                           s1_enq_fire;

  // s2
  logic                           s2_valid_q;
  vaddr_t                         s2_pc_q;
  ftq_ptr_t                       s2_ptr_q;
  line_next_t                     s2_line_next_q;
  block_pred_t                    s2_prev_pred_q;
  hist_shift_t                    s2_prev_shift_q;
  logic                           s2_ftb_hit_q;
  logic          [ FTB_WAY_W-1:0] s2_ftb_way_q;
  ftb_entry_t                     s2_ftb_entry_q;
  logic          [ FTB_SEQ_W-1:0] s2_ftb_stamp_q;
  ctr2_t         [           1:0] s2_bim_ctr_q;
  logic                           s2_nlp_hit_q;
  logic                           s2_ubtb_hit_q;
  block_pred_t                    s2_ftb_pred;
  block_pred_t                    s2_pred;
  hist_shift_t                    s2_shift;
  ftb_entry_t                     s2_ftb_entry;
  bpu_meta_t                      s2_meta;
  logic                           s2_valid;
  logic                           s2_override;

  // s3
  logic                           s3_valid;
  logic                           s3_override;
  block_pred_t                    s3_pred;
  hist_shift_t                    s3_shift;
  ras_action_t                    s3_ras_action;
  logic          [           1:0] local_s3_taken;
  local_meta_t                    local_s3_meta;

  // History inputs
  path_info_t                     s1_path;
  path_info_t                     s2_path;
  path_info_t                     s3_path;
  hist_state_t                    restart_state;
  bpu_snapshot_t                  hist_snapshot;

  // Training
  logic                           train_held;
  logic                           train_done;
  logic                           ftb_train_push;
  train_req_t                     train_req;
  ftb_payload_t                   train_payload;
  logic                           train_taken;
  logic                           train_is_rvc;
  logic                           train_taken_is_br;
  logic                           train_br_before;
  logic                           train_fall_valid;
  logic                           train_two_br;
  logic                           train_far;
  region_e                        train_region;
  logic                           train_ubtb_hit;
  logic                           train_ubtb_alloc;
  logic                           train_nlp_alloc;
  local_ptrs_t                    local_train_ptr;
  local_meta_t                    local_train_meta;
  ras_action_t                    ras_commit_action;
  ras_slot_t                      ras_commit_tosw;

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

  assign init_done  = init_done_q;
  assign init_valid = init_active_q;
  assign init_row   = init_row_q;
  assign boot_go    = init_done_q && (start || start_seen_q) && !booted_q;

  // s0: pick the next block by priority
  always_comb begin
    if (ftq.restart.valid) s0_source = S0_RESTART;
    else if (s3_override) s0_source = S0_S3;
    else if (s2_override) s0_source = S0_S2;
    else if (s1_enq_fire) s0_source = S0_S1;
    else if (boot_go) s0_source = S0_BOOT;
    else s0_source = S0_NONE;
  end

  assign s0_fire  = !ftq.kill && s0_source != S0_NONE;
  assign s0_valid = s0_fire;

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

  // s1: next-line and uBTB lookup, enqueue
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
      .train_pc         (train_req.start_pc),
      .train_entry_valid(train_req.entry_known),
      .train_payload    (train_payload),
      .train_br_valid   (train_req.br_valid),
      .train_br_taken   (train_req.br_taken),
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
      .train_pc          (train_req.start_pc),
      .train_taken       (train_taken),
      .train_offset      (train_req.cfi_offset),
      .train_is_rvc      (train_is_rvc),
      .train_taken_is_br (train_taken_is_br),
      .train_br_before   (train_br_before),
      .train_target_low  (train_req.cfi_target[JMP_REGION_LSB-1:1]),
      .train_region      (train_region),
      .train_fall_valid  (train_fall_valid),
      .train_fall_through(train_req.entry.fall_through[OFFSET_W-1:0]),
      .train_two_br      (train_two_br),
      .train_ubtb_hit    (train_ubtb_hit),
      .train_alloc       (train_nlp_alloc)
  );

  // With its predictions off, the NLP gets every taken block wrong. A target
  // more than one 8 MiB region away cannot be stored, so it is never filled.
  assign train_far = train_taken && train_region == REGION_FAR;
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

  lvf_bimodal u_bimodal (
      .clk           (clk),
      .init_valid    (init_active_q),
      .init_row      (init_row_q),
      .s1_pc         (s1_pc_q),
      .s1_ctr        (s1_bim_ctr),
      .train_valid   (train_done),
      .train_pc      (train_req.start_pc),
      .train_br_valid(train_req.br_valid),
      .train_br_taken(train_req.br_taken)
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

  assign s1_valid = s1_valid_q;
  assign s1_pc = s1_pc_q;
  assign s1_advance = s1_enq_fire;
  assign s1_base_taken = {s1_bim_ctr[1][1], s1_bim_ctr[0][1]};
  assign s1_folded_hist = hist_snapshot.folded_hist;
  assign s1_path_hist = hist_snapshot.path_hist;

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
      s2_ftb_hit_q    <= ftb_s1_hit;
      s2_ftb_way_q    <= ftb_s1_way;
      s2_ftb_entry_q  <= ftb_s1_entry;
      s2_ftb_stamp_q  <= ftb_s1_stamp;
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

  // Compare each outcome of the two bimodal directions with the s1
  // prediction, and the return target beside them, all from registers. The
  // directions pick one result at the end, so that the override waits for
  // neither the entry decode nor the target select.
  logic [3:0] s2_choice_differs;
  logic [3:0] s2_choice_kept;
  logic [3:0] s2_choice_pop;
  logic [1:0] s2_dir;
  logic       s2_ret_use;
  logic       s2_differs_ftb;
  logic       s2_differs_ret;

  always_comb begin
    for (int unsigned choice = 0; choice < 4; choice++) begin
      block_pred_t pred;
      hist_shift_t shift;
      // Only the pop of each outcome is read here
      // verilator lint_off UNUSEDSIGNAL
      ras_action_t action;
      // verilator lint_on UNUSEDSIGNAL
      if (s2_ftb_hit_q) begin
        pred  = entry_pred(s2_pc_q, s2_line_next_q, s2_ftb_entry_q, 2'(choice));
        shift = entry_shift(s2_ftb_entry_q, 2'(choice));
      end else begin
        pred  = seq_pred(s2_pc_q, s2_line_next_q);
        shift = '0;
      end
      action = ras_block_action(pred, s2_ftb_entry, s2_pc_q, s2_line_next_q);
      s2_choice_pop[choice] = action.pop;
      s2_choice_differs[choice] = pred_differs(pred, shift, s2_prev_pred_q, s2_prev_shift_q);
      s2_choice_kept[choice] =
          pred_differs(same_next_pc(pred, s2_prev_pred_q), shift, s2_prev_pred_q, s2_prev_shift_q);
    end
  end

  assign s2_dir = {s2_bim_ctr_q[1][1], s2_bim_ctr_q[0][1]};
  assign s2_ret_use = cfg.ras && s2_choice_pop[s2_dir];
  assign s2_differs_ftb = s2_choice_differs[s2_dir];
  assign s2_differs_ret = s2_choice_kept[s2_dir] || s2_ras_top != s2_prev_pred_q.next_pc;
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

  assign ftb_touch_valid = s2_valid && s2_ftb_hit_q;
  assign ftb_touch_pc = s2_pc_q;
  assign ftb_touch_way = s2_ftb_way_q;

  // s3: final prediction and meta
  vaddr_t s3_ras_top;

  lvf_bpu_s3 u_s3 (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_ras      (cfg.ras),
      .cfg_ittage   (cfg.ittage),
      .kill         (ftq.kill),
      .s2_valid     (s2_valid),
      .s2_pc        (s2_pc_q),
      .s2_ptr       (s2_ptr_q),
      .s2_line_next (s2_line_next_q),
      .s2_pred      (s2_pred),
      .s2_shift     (s2_shift),
      .s2_ftb_entry (s2_ftb_entry),
      .s2_meta      (s2_meta),
      .s3_taken     (local_s3_taken),
      .s3_tage_meta (tage_s3_meta),
      .s3_sc_meta   (sc_s3_meta),
      .s3_local_meta(local_s3_meta),
      .s3_ras_top   (s3_ras_top),
      .s3_ittage    (ittage_s3_provider),
      .s3_valid     (s3_valid),
      .s3_override  (s3_override),
      .s3_ptr       (ftq.s3_ptr),
      .s3_pred      (s3_pred),
      .s3_shift     (s3_shift),
      .s3_ftb_entry (ftq.s3_ftb_entry),
      .s3_meta      (ftq.s3_meta),
      .s3_ras_action(s3_ras_action)
  );

  assign ftq.s3_valid = s3_valid;
  assign ftq.s3_override = s3_override;
  assign ftq.s3_pred = s3_pred;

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
  ras_state_t  ras_s1_state;
  ras_action_t ras_restart_action;

  always_comb begin
    ras_restart_action.pop = ftq.restart.cfi_valid && ftq.restart.cfi_taken &&
        ftq.restart.cfi_is_ret;
    ras_restart_action.push = ftq.restart.cfi_valid && ftq.restart.cfi_taken &&
        ftq.restart.cfi_is_call;
    ras_restart_action.addr = ftq.restart.cfi_pc +
        (ftq.restart.cfi_is_rvc ? VADDR_W'(2) : VADDR_W'(4));
  end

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
      .commit_valid  (train_done),
      .commit_tosw   (ras_commit_tosw),
      .commit_action (ras_commit_action)
  );

  local_ptrs_t local_s1_ptr;

  always_comb begin
    ftq.enq_snapshot = ras_to_snapshot(hist_snapshot, ras_s1_state);
    ftq.enq_snapshot.local_ptr = local_s1_ptr;
  end

  // Local history: looked up at s2, directions at s3, trained with every packet
  lvf_local u_local (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_local          (cfg.tage && cfg.local_hist),
      .cfg_hist           (cfg.local_hist),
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
      .train_pc           (train_req.start_pc),
      .train_offset       ({train_req.entry.slot[1].offset, train_req.entry.slot[0].offset}),
      .train_br_valid     (train_req.br_valid),
      .train_br_taken     (train_req.br_taken),
      .train_ptr          (local_train_ptr),
      .train_meta         (local_train_meta)
  );

  // Training: one packet at a time, applied to every table in one cycle
  lvf_bpu_train u_train (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done_q),
      .ftb_wbuf_full    (ftb_wbuf_full),
      .update           (update),
      .held             (train_held),
      .done             (train_done),
      .train            (train_req),
      .ftb_stamp        (ftb_train_stamp),
      .ftb_push         (ftb_train_push),
      .payload          (train_payload),
      .region           (train_region),
      .taken            (train_taken),
      .taken_is_br      (train_taken_is_br),
      .br_before        (train_br_before),
      .is_rvc           (train_is_rvc),
      .fall_valid       (train_fall_valid),
      .two_br           (train_two_br),
      .tage_hist        (tage_train_hist),
      .tage_meta        (tage_train_meta),
      .sc_meta          (sc_train_meta),
      .local_ptr        (local_train_ptr),
      .local_meta       (local_train_meta),
      .ras_action       (ras_commit_action),
      .ras_tosw         (ras_commit_tosw),
      .ittage_valid     (ittage_train_valid),
      .ittage_hist      (ittage_train_hist),
      .ittage_path      (ittage_train_path),
      .ittage_mispredict(ittage_train_mispredict),
      .ittage_base_right(ittage_train_base_right),
      .ittage_meta      (ittage_train_meta)
  );

  assign train_valid = train_done;
  assign train_pc = train_req.start_pc;
  assign ftb_train_valid = ftb_train_push;
  assign ftb_train_hit = train_req.old_hit;
  assign ftb_train_way = train_req.ftb_way;
  assign ftb_train_entry_valid = train_req.entry.valid;
  assign ftb_train_payload = train_payload;
  assign tage_train_br_valid = train_req.br_valid;
  assign tage_train_br_taken = train_req.br_taken;
  assign ittage_train_target = train_req.cfi_target;

  // Collect the inputs and held fields that the core does not read
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{
      cfg.sc,
      cfg.uop_cache,
      cfg.prefetch,
      cfg.fusion,
      ftq.restart.backend,
      ftq.restart.ptr,
      ftq.restart.snapshot.ras_sctr,
      train_held,
      train_req
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
