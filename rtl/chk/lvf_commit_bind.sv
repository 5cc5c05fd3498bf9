// Commit unit checker binding

bind lvf_commit lvf_commit_checker u_commit_checker (
    .clk(clk),
    .rst_n(rst_n),
    .head_valid(ftq.head_valid),
    .head_ptr(ftq.head_ptr),
    .head_has_ops(ftq.head_has_ops),
    .head_start_pc(ftq.head_pred.start_pc),
    .head_consume(ftq.head_consume),
    .bpu_valid(bpu.valid),
    .bpu_ready(bpu.ready),
    .packet({
      bpu.start_pc,
      bpu.snapshot,
      bpu.meta,
      bpu.old_hit,
      bpu.old_entry,
      bpu.ftb_write,
      bpu.new_entry,
      bpu.br_valid,
      bpu.br_taken,
      bpu.cfi_valid,
      bpu.cfi_taken,
      bpu.cfi_offset,
      bpu.cfi_kind,
      bpu.cfi_is_call,
      bpu.cfi_is_ret,
      bpu.cfi_is_rvc,
      bpu.cfi_target,
      bpu.mispredict,
      bpu.false_hit,
      bpu.pred
    })
);
