// Local history checker binding

bind lvf_local_hist lvf_local_checker u_local_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s2_block     (s2_block),
    .s3_override  (s3_override),
    .restart_valid(restart_valid),
    .pending      (pending),
    .restored     (restored_q),
    .valid        (valid_q),
    .tags         (tag_q),
    .s2_match     (s2_match),
    .spec_ptr     (spec_q),
    .commit_ptr   (commit_q),
    .buffer       (buf_q),
    .recent       (recent_q)
);
