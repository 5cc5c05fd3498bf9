// BPU cover binding

bind lvf_bpu_core lvf_cover_bpu u_cover_bpu (
    .clk         (clk),
    .s2_override (s2_override),
    .s2_return   (s2_ret_use),
    .s2_taken    (s2_pred.taken),
    .s2_was_taken(s2_prev_pred_q.taken),
    .s3_override (s3_override),
    .s3_return   (u_s3.s3_ret_use),
    .s3_indirect (!u_s3.s3_ret_use && u_s3.s3_ittage_use),
    .s3_taken    (s3_pred.taken),
    .s3_was_taken(u_s3.s3_prev_pred_q.taken)
);
