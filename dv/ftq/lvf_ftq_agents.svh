// FTQ testbench agents

  // BPU state
  typedef struct {
    logic        valid;
    ftq_ptr_t    ptr;
    block_pred_t pred;
  } stage_t;

  stage_t          s2_stage;
  stage_t          s3_stage;
  logic            s2_driven;
  logic            s3_driven;
  logic            s3_dropped [SLOTS];
  logic            older_driven;
  logic            older_written;
  logic            s1_held;
  block_pred_t     s1_pred;
  bpu_snapshot_t   s1_snapshot;
  vaddr_t          bpu_next_pc;
  longint unsigned bpu_resume;

  // IFU state
  typedef struct {
    ftq_ptr_t        ptr;
    longint unsigned sent;
    int unsigned     latency;
    logic            fast;
  } fetch_t;

  fetch_t      fetches[$];
  logic        wb_driven;
  logic [15:0] wb_delivered;

  // Back-end state
  typedef struct {
    ftq_ptr_t ptr;
    offset_t  offset;
    logic     redirected;
  } op_t;

  op_t         ops[$];
  int unsigned lanes_driven;
  int          redirect_index;
  logic        last_cycle_redirect;
  longint unsigned reset_release;

  // Inputs of the next cycle in a scripted test
  ftq_in_t     script;

  function automatic void agents_reset();
    s2_stage       = '{pred: block_pred_t'(0), default: '0};
    s3_stage       = '{pred: block_pred_t'(0), default: '0};
    s2_driven      = 1'b0;
    s3_driven      = 1'b0;
    older_driven   = 1'b0;
    older_written  = 1'b0;
    s1_held        = 1'b0;
    foreach (s3_dropped[index]) s3_dropped[index] = 1'b0;
    bpu_next_pc    = random_pc();
    bpu_resume     = 0;
    fetches.delete();
    wb_driven      = 1'b0;
    ops.delete();
    lanes_driven   = 0;
    redirect_index = -1;
  endfunction

  // Drive the inputs of the next cycle
  function automatic void drive_inputs();
    ftq_in_t in;
    in = in_clear();
    in.rst_n = rst_n;

    // Take the test's inputs in a scripted cycle. The IFU and prefetcher are
    // always ready, and the commit unit consumes every head shown.
    if (scripted) begin
      in = script;
      in.rst_n        = rst_n;
      in.req_ready    = 1'b1;
      in.pf_ready     = 1'b1;
      in.head_consume = commit.head_valid === 1'b1;
      if (!rst_n) in = in_clear();
      in_now = in;
      apply_inputs(in);
      return;
    end

    // BPU s1, s2 and s3
    if (!bpu_stop && cycle >= bpu_resume && (s1_held || rng.chance(enq_percent))) begin
      if (!s1_held) begin
        s1_pred     = make_pred(bpu_next_pc);
        s1_snapshot = bpu_snapshot_t'(random_bits());
        s1_held     = 1'b1;
      end
      in.enq_valid    = 1'b1;
      in.enq_pred     = s1_pred;
      in.enq_snapshot = s1_snapshot;
    end
    s2_driven = s2_stage.valid && model.is_live(s2_stage.ptr);
    if (s2_driven) begin
      in.s2_valid    = 1'b1;
      in.s2_ptr      = s2_stage.ptr;
      in.s2_override = rng.chance(s2_override_percent) && !model.written_back(s2_stage.ptr);
      if (in.s2_override) begin
        in.s2_pred = override_pred(s2_stage.pred);
      end else begin
        in.s2_pred = s2_stage.pred;
        in.s2_pred.ftb_hit      = rng.chance(60);
        in.s2_pred.slot_valid   = 2'(rng.below(4));
        in.s2_pred.slot_offset  = {offset_t'(rng.below(16)), offset_t'(rng.below(16))};
        in.s2_pred.taken_is_rvc = rng.chance(30);
      end
      in.s2_ftb_entry = ftb_entry_t'(random_bits());
      s2_stage.pred   = in.s2_pred;
    end
    s3_driven = s3_stage.valid && model.is_live(s3_stage.ptr);

    // Drop an s3 result now and then, so that a block whose s2 result met the
    // older block's s3 result is never written. The IFU writes such a block
    // back without waiting for its final flag.
    if (s3_driven && s3_drop_percent != 0 && rng.chance(s3_drop_percent)) begin
      s3_driven = 1'b0;
      s3_dropped[model.slot(s3_stage.ptr)] = 1'b1;
    end
    if (s3_driven) begin
      in.s3_valid    = 1'b1;
      in.s3_ptr      = s3_stage.ptr;
      in.s3_override = rng.chance(s3_override_percent) && !model.written_back(s3_stage.ptr);
      if (in.s3_override) begin
        in.s3_pred = override_pred(s3_stage.pred);
      end else begin
        in.s3_pred = s3_stage.pred;
        in.s3_pred.ftb_hit = rng.chance(60);
      end
      in.s3_ftb_entry = ftb_entry_t'(random_bits());
      in.s3_meta      = bpu_meta_t'(random_bits());
    end

    // Override an older block that the IFU request and the prefetcher have
    // passed, in a cycle when neither moves. A real BPU overrides only the
    // block of its own stage, so this is the only way to reach the pull-back
    // of a pointer that holds, which the FTQ section allows for any live entry.
    // An s2 override drops the s3 result of its cycle, and s3 then writes the
    // block in the next cycle as after any s2 override. One block in three is
    // written back already, and then no writeback or back-end redirect is
    // driven in that cycle, commit stops before the younger blocks, and their
    // ops leave the back end with the override. The head is never chosen,
    // because it may be consumed in the same cycle.
    older_driven  = 1'b0;
    older_written = 1'b0;
    if (older_override_percent != 0 && !in.s2_override && !in.s3_override && rng.chance(older_override_percent)) begin
      ftq_ptr_t older;
      older_written = rng.chance(33) && model.distance(model.wb_ptr, model.commit_ptr) >= 3;
      older = model.from_seq(model.seq(older_written ? model.wb_ptr : model.ifu_ptr) - 2);
      if (model.distance(model.ifu_ptr, model.commit_ptr) >= 2 && model.is_live(older)
          && model.written_back(older) == older_written) begin
        older_driven = 1'b1;
        if (rng.chance(50)) begin
          in.s3_valid     = 1'b1;
          in.s3_ptr       = older;
          in.s3_override  = 1'b1;
          in.s3_pred      = override_pred(model.pred[model.slot(older)]);
          in.s3_ftb_entry = ftb_entry_t'(random_bits());
          in.s3_meta      = bpu_meta_t'(random_bits());
        end else begin
          in.s3_valid     = 1'b0;
          in.s2_valid     = 1'b1;
          in.s2_ptr       = older;
          in.s2_override  = 1'b1;
          in.s2_pred      = override_pred(model.pred[model.slot(older)]);
          in.s2_ftb_entry = ftb_entry_t'(random_bits());
        end
      end
    end

    // IFU request, check read and writeback
    in.req_ready = rng.chance(req_ready_percent) && !older_driven;
    in.chk_ptr   = fetches.size() > 0 ? fetches[0].ptr : model.from_seq(model.seq(model.commit_ptr) + rng.below(2 * ENTRIES));
    wb_driven    = 1'b0;
    if (fetches.size() > 0) begin
      fetch_t head;
      int index;
      head  = fetches[0];
      index = model.slot(head.ptr);
      if (model.chk_written(head.ptr) && cycle >= head.sent + head.latency
          && (head.fast || model.final_flag[index] || s3_dropped[index]) && rng.chance(wb_percent)
          && !older_written) begin
        block_pred_t pred;
        int unsigned last;
        pred = model.pred[index];
        wb_driven   = 1'b1;
        in.wb_valid = 1'b1;
        in.wb_ptr   = head.ptr;
        in.wb_pd    = make_pd();
        last = pred.taken ? pred.taken_offset : ((pred.fall_through > 16 ? 16 : pred.fall_through) - 1);
        if (pred.fall_through == 0 && !pred.taken) last = 0;
        if (rng.chance(5)) last = rng.below(16);
        for (int k = 0; k < BLOCK_PARCELS; k++) begin
          in.wb_op_valid[k] = in.wb_pd.op_start[k] && k <= last && !(k >= 2 && in.wb_pd.fused_jump[k-2]);
        end
        in.wb_false_hit = rng.chance(false_hit_percent);
        in.wb_target    = random_pc();
        in.wb_taken     = rng.chance(60);
        in.wb_reason    = 3'(rng.below(6));
        if (force_ifu_redirect || rng.chance(ifu_redirect_percent)) begin
          int choices[$];
          for (int k = 0; k < BLOCK_PARCELS; k++) begin
            if (in.wb_op_valid[k] && !in.wb_pd.fused_jump[k]) choices.push_back(k);
          end
          if (choices.size() > 0) begin
            in.wb_redirect = 1'b1;
            in.wb_offset   = offset_t'(force_ifu_redirect ? choices[choices.size()-1]
                                                          : choices[rng.below(choices.size())]);
          end
        end
        wb_delivered = in.wb_op_valid;
        if (in.wb_redirect) begin
          for (int k = 0; k < BLOCK_PARCELS; k++) if (k > in.wb_offset) wb_delivered[k] = 1'b0;
        end
      end
    end

    // Back-end redirect and commit lanes
    redirect_index = -1;
    if (!older_written && ops.size() > 0 && (force_be_youngest || rng.chance(be_redirect_percent))) begin
      op_t op;
      pd_block_t pd;
      logic may_mispredict;
      if (force_be_youngest) redirect_index = ops.size() - 1;
      else if (rng.chance(flush_first_percent)) begin
        int firsts[$];
        for (int index = 0; index < ops.size(); index++) begin
          if (index == 0 || ops[index-1].ptr != ops[index].ptr) firsts.push_back(index);
        end
        redirect_index = firsts[rng.below(firsts.size())];
      end else redirect_index = rng.below(ops.size());
      op = ops[redirect_index];
      pd = model.pd[model.slot(op.ptr)];
      may_mispredict = !op.redirected && (pd.cfi_kind[op.offset] != CFI_NONE || pd.fused_jump[op.offset]);
      in.be.valid  = 1'b1;
      in.be.kind   = (may_mispredict && !rng.chance(flush_percent)) ? REDIRECT_MISPREDICT : REDIRECT_FLUSH;
      in.be.ptr    = op.ptr;
      in.be.offset = op.offset;
      in.be.taken  = rng.chance(50);
      in.be.ctx    = random_ctx();
      in.be.target = random_target(in.be.ctx);
      in.be.fence_i = in.be.kind == REDIRECT_FLUSH && rng.chance(10);
    end
    lanes_driven = 0;
    if (ops.size() > 0 && rng.chance(commit_percent)) begin
      int unsigned limit;
      limit = ops.size();
      if (redirect_index >= 0) limit = redirect_index + (in.be.kind == REDIRECT_MISPREDICT ? 1 : 0);
      if (older_written) begin
        limit = 0;
        while (limit < ops.size() && !model_younger_than(ops[limit].ptr, in.s2_override ? in.s2_ptr : in.s3_ptr))
          limit++;
      end
      lanes_driven = rng.range(1, 8);
      if (lanes_driven > limit) lanes_driven = limit;
    end
    for (int lane = 0; lane < COMMIT_LANES; lane++) begin
      in.cm_valid[lane]  = lane < lanes_driven;
      in.cm_ptr[lane]    = lane < lanes_driven ? ops[lane].ptr : ftq_ptr_t'(rng.next());
      in.cm_offset[lane] = lane < lanes_driven ? ops[lane].offset : offset_t'(rng.next());
    end

    // Commit unit
    in.head_consume = commit.head_valid === 1'b1 && rng.chance(consume_percent)
                      && cycle >= model.enq_cycle[model.slot(model.commit_ptr)] + 3;

    // PC reads and prefetch
    for (int port = 0; port < 4; port++) begin
      if (in.be.valid && rng.chance(pcr_redirect_percent)) in.pcr_idx[port] = in.be.ptr.idx;
      else if (model.live_count() > 0 && rng.chance(80))
        in.pcr_idx[port] = 6'(model.slot(model.from_seq(model.seq(model.commit_ptr) + rng.below(model.live_count()))));
      else in.pcr_idx[port] = 6'(rng.below(ENTRIES));
    end
    in.pf_ready = rng.chance(pf_ready_percent) && !older_driven;

    if (!rst_n) in = in_clear();
    in_now = in;
    apply_inputs(in);
  endfunction

  function automatic void apply_inputs(ftq_in_t in);
    bpu.enq_valid     = in.enq_valid;
    bpu.enq_pred      = in.enq_pred;
    bpu.enq_snapshot  = in.enq_snapshot;
    bpu.s2_valid      = in.s2_valid;
    bpu.s2_override   = in.s2_override;
    bpu.s2_ptr        = in.s2_ptr;
    bpu.s2_pred       = in.s2_pred;
    bpu.s2_ftb_entry  = in.s2_ftb_entry;
    bpu.s3_valid      = in.s3_valid;
    bpu.s3_override   = in.s3_override;
    bpu.s3_ptr        = in.s3_ptr;
    bpu.s3_pred       = in.s3_pred;
    bpu.s3_ftb_entry  = in.s3_ftb_entry;
    bpu.s3_meta       = in.s3_meta;
    ifu.req_ready     = in.req_ready;
    ifu.chk_ptr       = in.chk_ptr;
    ifu.wb_valid      = in.wb_valid;
    ifu.wb_ptr        = in.wb_ptr;
    ifu.wb_pd         = in.wb_pd;
    ifu.wb_op_valid   = in.wb_op_valid;
    ifu.wb_redirect   = in.wb_redirect;
    ifu.wb_reason     = ifu_redirect_e'(in.wb_reason);
    ifu.wb_offset     = in.wb_offset;
    ifu.wb_taken      = in.wb_taken;
    ifu.wb_target     = in.wb_target;
    ifu.wb_false_hit  = in.wb_false_hit;
    commit.head_consume = in.head_consume;
    be_redirect       = in.be;
    cm_valid          = in.cm_valid;
    for (int lane = 0; lane < COMMIT_LANES; lane++) begin
      cm_ptr[lane]    = in.cm_ptr[lane];
      cm_offset[lane] = in.cm_offset[lane];
    end
    for (int port = 0; port < 4; port++) pcr_idx[port] = in.pcr_idx[port];
    pf_req_ready      = in.pf_ready;
  endfunction

  // Update the agents with what the cycle did
  function automatic void agents_update(events_t ev, ftq_ptr_t old_bpu, ftq_ptr_t old_ifu);
    stage_t next_s2;
    stage_t next_s3;

    // Leave the agents idle while a test scripts the inputs
    if (scripted) return;

    // Count the older overrides that took effect
    if (older_driven && ev.s3_override) cover_older_s3_override++;
    if (older_driven && ev.s2_override) cover_older_s2_override++;
    if (older_written && ev.override) cover_older_written_override++;

    // BPU pipeline
    next_s2 = '{pred: block_pred_t'(0), default: '0};
    next_s3 = '{pred: block_pred_t'(0), default: '0};
    if (ev.redirect) begin
      s1_held     = 1'b0;
      bpu_next_pc = ev.target;
      bpu_resume  = cycle + 2;
    end else if (ev.override) begin
      s1_held     = 1'b0;
      bpu_next_pc = ev.override_pred.next_pc;
      if (ev.s2_override) next_s3 = '{valid: 1'b1, ptr: ev.override_ptr, pred: ev.override_pred};
    end else begin
      if (s2_driven) next_s3 = s2_stage;
      if (ev.enq) begin
        s3_dropped[model.slot(old_bpu)] = 1'b0;
        next_s2     = '{valid: 1'b1, ptr: old_bpu, pred: in_now.enq_pred};
        bpu_next_pc = in_now.enq_pred.next_pc;
        s1_held     = 1'b0;
      end
    end
    s2_stage = next_s2;
    s3_stage = next_s3;

    // IFU fetch queue and delivery
    if (wb_driven) begin
      if (ev.wb_accept) begin
        for (int k = 0; k < BLOCK_PARCELS; k++) begin
          if (wb_delivered[k]) ops.push_back('{ptr: in_now.wb_ptr, offset: offset_t'(k), redirected: 1'b0});
        end
        void'(fetches.pop_front());
      end else if (!ev.be) begin
        fail($sformatf("bench writeback of %s was not accepted", ptr_text(in_now.wb_ptr)));
      end
    end
    if (ev.redirect || ev.override) begin
      ftq_ptr_t limit;
      limit = ev.redirect ? ev.redirect_ptr : ev.override_ptr;
      for (int index = fetches.size() - 1; index >= 0; index--) begin
        if (model_younger_than(fetches[index].ptr, limit)) fetches.delete(index);
      end
    end
    if (ev.req_fire && !((ev.redirect && model_younger_than(old_ifu, ev.redirect_ptr))
                         || (ev.override && model_younger_than(old_ifu, ev.override_ptr)))) begin
      foreach (fetches[index]) begin
        if (fetches[index].ptr == old_ifu) fail($sformatf("entry %s sent to fetch twice", ptr_text(old_ifu)));
      end
      fetches.push_back('{ptr: old_ifu, sent: cycle, latency: rng.range(1, 10), fast: rng.chance(fast_wb_percent)});
    end
    if (ev.redirect) begin
      fetches.push_back('{ptr: model.bpu_ptr, sent: cycle, latency: rng.range(1, 10), fast: rng.chance(fast_wb_percent)});
    end

    // Back end
    if (lanes_driven > 0) begin
      repeat (lanes_driven) void'(ops.pop_front());
      if (redirect_index >= 0) redirect_index -= lanes_driven;
    end
    if (ev.override) begin
      for (int index = ops.size() - 1; index >= 0; index--) begin
        if (model_younger_than(ops[index].ptr, ev.override_ptr)) ops.delete(index);
      end
    end
    if (ev.be) begin
      int keep;
      keep = in_now.be.kind == REDIRECT_MISPREDICT ? redirect_index + 1 : redirect_index;
      if (keep < 0) keep = 0;
      while (ops.size() > keep) void'(ops.pop_back());
      if (in_now.be.kind == REDIRECT_MISPREDICT && redirect_index >= 0 && redirect_index < ops.size())
        ops[redirect_index].redirected = 1'b1;
    end
  endfunction

  // Compare ages from the current commit pointer
  function automatic logic model_younger_than(ftq_ptr_t a, ftq_ptr_t b);
    return model.distance(a, model.commit_ptr) > model.distance(b, model.commit_ptr);
  endfunction
