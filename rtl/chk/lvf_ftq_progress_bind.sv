// FTQ progress checker binding

bind lvf_ftq lvf_ftq_progress_checker #(
    .ENTRIES(ENTRIES)
) u_ftq_progress_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .bpu_ptr      (bpu_ptr),
    .ifu_ptr      (ifu_ptr),
    .commit_ptr   (commit_ptr),
    .req_ready    (ifu.req_ready),
    .req_fire     (req_fire),
    .redirect_fire(redirect_fire),
    .override_fire(override_fire),
    .be_valid     (be_redirect.valid),
    .be_ptr       (be_redirect.ptr),
    .s2_valid     (bpu.s2_valid),
    .s2_override  (bpu.s2_override),
    .s2_ptr       (bpu.s2_ptr),
    .s3_valid     (bpu.s3_valid),
    .s3_override  (bpu.s3_override),
    .s3_ptr       (bpu.s3_ptr),
    .wb_valid     (ifu.wb_valid),
    .wb_redirect  (ifu.wb_redirect),
    .wb_ptr       (ifu.wb_ptr),
    .restart_valid(bpu.restart.valid),
    .restart_ptr  (bpu.restart.ptr)
);
