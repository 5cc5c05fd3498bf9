// FTQ output checks

  function automatic void check_pred(string what, block_pred_t seen, block_pred_t expected);
    if (seen !== expected) begin
      fail($sformatf("%s: start %h next %h taken %b@%0d ft %0d hit %b, expected start %h next %h taken %b@%0d ft %0d hit %b",
                     what, seen.start_pc, seen.next_pc, seen.taken, seen.taken_offset, seen.fall_through,
                     seen.ftb_hit, expected.start_pc, expected.next_pc, expected.taken, expected.taken_offset,
                     expected.fall_through, expected.ftb_hit));
    end
  endfunction

  function automatic void check_reset_outputs();
    if (bpu.enq_ready !== 1'b0) fail("enq_ready not low in reset");
    if (ifu.req_valid !== 1'b0) fail("req_valid not low in reset");
    if (pf_req_valid !== 1'b0) fail("pf_req_valid not low in reset");
    if (commit.head_valid !== 1'b0) fail("head_valid not low in reset");
    if (ifu.chk_written !== 1'b0) fail("chk_written not low in reset");
    if (bpu.kill !== 1'b0) fail("kill not low in reset");
    if (ifu.flush.valid !== 1'b0) fail("flush not low in reset");
  endfunction

  function automatic void check_head();
    int index;
    index = model.slot(model.commit_ptr);
    if (commit.head_ptr !== model.commit_ptr)
      fail($sformatf("head_ptr %s, expected %s", ptr_text(commit.head_ptr), ptr_text(model.commit_ptr)));
    if (commit.head_has_ops !== model.head_has_ops())
      fail($sformatf("head %s has_ops %b, expected %b", ptr_text(model.commit_ptr), commit.head_has_ops,
                     model.head_has_ops()));
    check_pred($sformatf("head %s pred", ptr_text(model.commit_ptr)), commit.head_pred, model.pred[index]);
    if (model.hit_known[index]) begin
      logic ftb_hit;
      ftb_hit = model.ftb_written[index] && model.hit[index] != HIT_MISS;
      if (commit.head_ftb_hit !== ftb_hit)
        fail($sformatf("head %s ftb_hit %b, expected %b", ptr_text(model.commit_ptr), commit.head_ftb_hit, ftb_hit));
      if (commit.head_false_hit !== (model.hit[index] == HIT_FALSE))
        fail($sformatf("head %s false_hit %b, expected %b", ptr_text(model.commit_ptr), commit.head_false_hit,
                       model.hit[index] == HIT_FALSE));
    end
    if (model.ftb_written[index] && commit.head_ftb_entry !== model.ftb_entry[index])
      fail($sformatf("head %s ftb_entry differs from the last s2 or s3 entry", ptr_text(model.commit_ptr)));
    else if (!model.ftb_written[index] && commit.head_ftb_entry !== ftb_entry_t'('0))
      fail($sformatf("head %s ftb_entry not 0 for an entry that no s2 or s3 result wrote",
                     ptr_text(model.commit_ptr)));
    if (commit.head_meta !== (model.meta_written[index] ? model.meta[index] : bpu_meta_t'('0)))
      fail($sformatf("head %s meta differs (s3 wrote %b)", ptr_text(model.commit_ptr), model.meta_written[index]));
    if (commit.head_snapshot !== model.snapshot[index])
      fail($sformatf("head %s snapshot differs", ptr_text(model.commit_ptr)));
    if (commit.head_pd !== model.pd[index])
      fail($sformatf("head %s predecode results differ", ptr_text(model.commit_ptr)));
    if (commit.head_mispredict !== model.mispredict[index])
      fail($sformatf("head %s mispredict %h, expected %h", ptr_text(model.commit_ptr), commit.head_mispredict,
                     model.mispredict[index]));
    if (commit.head_resolved !== model.resolved[index])
      fail($sformatf("head %s resolved %b, expected %b", ptr_text(model.commit_ptr), commit.head_resolved,
                     model.resolved[index]));
    else if (model.resolved[index]
             && (commit.head_resolved_taken !== model.resolved_taken[index]
                 || commit.head_resolved_offset !== model.resolved_offset[index]
                 || commit.head_resolved_target !== model.resolved_target[index]))
      fail($sformatf("head %s resolution taken %b offset %0d target %h, expected %b %0d %h",
                     ptr_text(model.commit_ptr), commit.head_resolved_taken, commit.head_resolved_offset,
                     commit.head_resolved_target, model.resolved_taken[index], model.resolved_offset[index],
                     model.resolved_target[index]));
  endfunction

  function automatic void check_restart();
    bpu_restart_t seen;
    bpu_restart_t expected;
    seen     = bpu.restart;
    expected = model.restart_q;
    if (seen.valid !== expected.valid) begin
      fail($sformatf("restart valid %b, expected %b", seen.valid, expected.valid));
      return;
    end
    if (!expected.valid) return;
    if (seen.backend !== expected.backend || seen.ptr !== expected.ptr || seen.target !== expected.target)
      fail($sformatf("restart backend %b ptr %s target %h, expected %b %s %h", seen.backend, ptr_text(seen.ptr),
                     seen.target, expected.backend, ptr_text(expected.ptr), expected.target));
    if (seen.snapshot !== expected.snapshot) fail($sformatf("restart %s snapshot differs", ptr_text(expected.ptr)));
    check_pred($sformatf("restart %s pred", ptr_text(expected.ptr)), seen.pred, expected.pred);
    if (seen.cfi_offset !== expected.cfi_offset || seen.cfi_valid !== expected.cfi_valid
        || seen.cfi_taken !== expected.cfi_taken)
      fail($sformatf("restart %s cfi offset %0d valid %b taken %b, expected %0d %b %b", ptr_text(expected.ptr),
                     seen.cfi_offset, seen.cfi_valid, seen.cfi_taken, expected.cfi_offset, expected.cfi_valid,
                     expected.cfi_taken));
    if (seen.cfi_kind !== expected.cfi_kind || seen.cfi_is_call !== expected.cfi_is_call
        || seen.cfi_is_ret !== expected.cfi_is_ret || seen.cfi_is_rvc !== expected.cfi_is_rvc
        || seen.cfi_pc !== expected.cfi_pc)
      fail($sformatf("restart %s (backend %b mispredict %b offset %0d) cfi kind %0d call %b ret %b rvc %b pc %h, expected %0d %b %b %b %h",
                     ptr_text(expected.ptr), expected.backend, model.restart_mispredict_like, expected.cfi_offset, seen.cfi_kind, seen.cfi_is_call, seen.cfi_is_ret, seen.cfi_is_rvc,
                     seen.cfi_pc, expected.cfi_kind, expected.cfi_is_call, expected.cfi_is_ret,
                     expected.cfi_is_rvc, expected.cfi_pc));
  endfunction

  function automatic void check_outputs(expect_t ex);
    if (bpu.enq_ready !== ex.enq_ready)
      fail($sformatf("enq_ready %b, expected %b (%0d live, early_sent %b)", bpu.enq_ready, ex.enq_ready,
                     model.live_count(), model.early_sent));
    if (bpu.enq_ptr !== ex.enq_ptr)
      fail($sformatf("enq_ptr %s, expected %s", ptr_text(bpu.enq_ptr), ptr_text(ex.enq_ptr)));
    if (bpu.kill !== ex.kill) fail($sformatf("kill %b, expected %b", bpu.kill, ex.kill));
    check_restart();

    if (ifu.req_valid !== ex.req_valid)
      fail($sformatf("req_valid %b, expected %b (ifu_ptr %s bpu_ptr %s)", ifu.req_valid, ex.req_valid,
                     ptr_text(model.ifu_ptr), ptr_text(model.bpu_ptr)));
    else if (ex.req_valid && (ifu.req_ptr !== ex.req_ptr || ifu.req_start_pc !== ex.req_start_pc))
      fail($sformatf("request %s pc %h, expected %s pc %h", ptr_text(ifu.req_ptr), ifu.req_start_pc,
                     ptr_text(ex.req_ptr), ex.req_start_pc));

    if (ifu.flush.valid !== ex.flush_valid) begin
      fail($sformatf("flush valid %b, expected %b", ifu.flush.valid, ex.flush_valid));
    end else if (ex.flush_valid) begin
      if (ifu.flush.backend !== ex.flush.backend || ifu.flush.ptr !== ex.flush.ptr
          || ifu.flush.refetch !== ex.flush.refetch
          || (ex.flush.backend && ifu.flush.target !== ex.flush.target))
        fail($sformatf("flush backend %b ptr %s refetch %b target %h, expected %b %s %b %h", ifu.flush.backend,
                       ptr_text(ifu.flush.ptr), ifu.flush.refetch, ifu.flush.target, ex.flush.backend,
                       ptr_text(ex.flush.ptr), ex.flush.refetch, ex.flush.target));
      if (ex.flush_check_fault && (ifu.flush.target_fault !== ex.flush.target_fault
                                   || (ex.flush.target_fault && ifu.flush.target_cause !== ex.flush.target_cause)))
        fail($sformatf("flush target %h priv %0d mode %0d: fault %b cause %0d, expected %b %0d", in_now.be.target,
                       in_now.be.ctx.priv, in_now.be.ctx.satp_mode, ifu.flush.target_fault,
                       ifu.flush.target_cause, ex.flush.target_fault, ex.flush.target_cause));
    end

    if (ifu.chk_written !== ex.chk_written) begin
      fail($sformatf("chk_written %b for %s, expected %b", ifu.chk_written, ptr_text(in_now.chk_ptr), ex.chk_written));
    end else if (ex.chk_written) begin
      if (ex.chk_final_known && ifu.chk_final !== ex.chk_final)
        fail($sformatf("chk_final %b for %s, expected %b", ifu.chk_final, ptr_text(in_now.chk_ptr), ex.chk_final));
      check_pred($sformatf("chk_pred %s", ptr_text(in_now.chk_ptr)), ifu.chk_pred, ex.chk_pred);
    end

    if (commit.head_valid !== ex.head_shown) begin
      fail($sformatf("head_valid %b for %s, expected %b (complete %b, predictor entry written last cycle %b)",
                     commit.head_valid, ptr_text(model.commit_ptr), ex.head_shown, ex.head_complete,
                     model.array_written[model.slot(model.commit_ptr)]));
    end
    if (commit.head_valid === 1'b1 && ex.head_complete) check_head();

    for (int port = 0; port < 4; port++) begin
      if (ex.pcr_check[port]
          && (pcr_start_pc[port] !== ex.pcr_pred[port].start_pc || pcr_taken_valid[port] !== ex.pcr_pred[port].taken
              || pcr_taken_offset[port] !== ex.pcr_pred[port].taken_offset
              || pcr_next_pc[port] !== ex.pcr_pred[port].next_pc))
        fail($sformatf("PC read port %0d slot %0d: start %h taken %b@%0d next %h, expected %h %b@%0d %h", port,
                       model.pcr_q[port] % ENTRIES, pcr_start_pc[port], pcr_taken_valid[port], pcr_taken_offset[port],
                       pcr_next_pc[port], ex.pcr_pred[port].start_pc, ex.pcr_pred[port].taken,
                       ex.pcr_pred[port].taken_offset, ex.pcr_pred[port].next_pc));
    end

    if (pf_req_valid !== ex.pf_valid)
      fail($sformatf("pf_req_valid %b, expected %b", pf_req_valid, ex.pf_valid));
    else if (ex.pf_valid && (pf_req_ptr !== ex.pf_ptr || pf_req_start_pc !== ex.pf_start_pc))
      fail($sformatf("prefetch %s pc %h, expected %s pc %h", ptr_text(pf_req_ptr), pf_req_start_pc,
                     ptr_text(ex.pf_ptr), ex.pf_start_pc));
  endfunction

  function automatic void count_covers(events_t ev, expect_t ex);
    int unsigned live;
    live = model.live_count();
    if (ev.redirect && live >= ENTRIES - 1) cover_redirect_full63++;
    if (ev.redirect && live == ENTRIES) cover_redirect_full64++;
    if (ev.ifu_redirect && live >= ENTRIES - 1) cover_ifu_redirect_full63++;
    if (ev.ifu_redirect && live == ENTRIES) cover_ifu_redirect_full64++;
    if (ev.enq && model.early_sent && live == ENTRIES - 1) cover_reserve_taken++;
    if (in_now.enq_valid && !ex.enq_ready && model.early_sent && live == ENTRIES) cover_enq_blocked_full64++;
    if (ev.be && in_now.wb_valid && in_now.wb_redirect
        && ((in_now.s2_valid && in_now.s2_override) || (in_now.s3_valid && in_now.s3_override)))
      cover_be_ifu_override++;
    if (ev.be && in_now.wb_valid && !ev.wb_accept) cover_be_drops_wb++;
    if (ev.redirect && ev.fused_mapped) cover_fused_mapped++;
    if (ev.be) begin
      for (int port = 0; port < 4; port++) if (in_now.pcr_idx[port] == in_now.be.ptr.idx) cover_pcr_redirect_cycle++;
    end
    if (ev.consume && !model.head_has_ops()) cover_empty_commit++;
    if (ev.consume && !model.ftb_written[model.slot(model.commit_ptr)]) cover_unwritten_consumed++;
    if (ev.be && ex.flush.target_fault) cover_target_fault++;
    if (ev.enq && model.early_sent) cover_early_write++;
    if (ev.s3_override && ev.s2_live) cover_s3_over_s2++;
    if (ev.override) cover_override++;
    if (ev.ifu_redirect) cover_ifu_redirect++;
    if (ev.be) cover_be_redirect++;
    if (ev.enq && cycle == reset_release) cover_first_cycle_enq++;
    if (ev.redirect && last_cycle_redirect) cover_redirect_back_to_back++;
    last_cycle_redirect = ev.redirect;
  endfunction

  // Sample, check and step the model on every rising edge
  always @(posedge clk) begin
    if (model != null) begin
      events_t  ev;
      expect_t  ex;
      ftq_ptr_t old_bpu;
      ftq_ptr_t old_ifu;
      string    order;
      in_now.rst_n           = rst_n;
      in_now.head_valid_seen = commit.head_valid === 1'b1;
      if (!rst_n) begin
        check_reset_outputs();
        model.update(in_now, ev);
        agents_reset();
        reset_release = cycle + 1;
      end else begin
        ev = model.decode(in_now);
        ex = model.outputs(in_now, ev);
        check_outputs(ex);
        count_covers(ev, ex);
        if (ev.consume) begin
          int unsigned id;
          id = model.alloc[model.slot(model.commit_ptr)];
          if (!model.alloc_state.exists(id) || model.alloc_state[id] != 0)
            fail($sformatf("allocation %0d at %s handed to the commit unit twice or after it was killed", id,
                           ptr_text(model.commit_ptr)));
        end
        old_bpu = model.bpu_ptr;
        old_ifu = model.ifu_ptr;
        model.update(in_now, ev);
        order = model.order_error();
        if (order != "") fail($sformatf("reference model pointer order: %s", order));
        agents_update(ev, old_bpu, old_ifu);
      end
      cycle++;
    end
  end

  // Drive the next cycle's inputs on the falling edge
  always @(negedge clk) begin
    if (model != null) drive_inputs();
  end
