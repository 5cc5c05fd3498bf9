// FTQ checker binding

bind lvf_ftq lvf_ftq_checker #(
    .ENTRIES(ENTRIES)
) u_ftq_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .bpu_ptr           (bpu_ptr),
    .pf_ptr            (pf_ptr),
    .ifu_ptr           (ifu_ptr),
    .ifu_wb_ptr        (ifu_wb_ptr),
    .commit_ptr        (commit_ptr),
    .early_sent        (early_sent),
    .enq_write         (enq_write),
    .enq_fire          (enq_fire),
    .early_send_consume(early_send_consume),
    .req_fire          (req_fire),
    .wb_accept         (wb_accept),
    .wb_ptr            (ifu.wb_ptr),
    .be_fire           (be_fire),
    .ifu_redirect_fire (ifu_redirect_fire),
    .s3_override_fire  (s3_override_fire),
    .s2_override_fire  (s2_override_fire),
    .redirect_fire     (redirect_fire),
    .redirect_ptr      (redirect_ptr),
    .override_fire     (override_fire),
    .override_ptr      (override_ptr),
    .consume           (consume),
    .enq_valid         (bpu.enq_valid),
    .enq_ready         (bpu.enq_ready),
    .s2_valid          (bpu.s2_valid),
    .s2_ptr            (bpu.s2_ptr),
    .s3_valid          (bpu.s3_valid),
    .s3_ptr            (bpu.s3_ptr),
    .kill              (bpu.kill),
    .restart_valid     (bpu.restart.valid),
    .restart_ptr       (bpu.restart.ptr),
    .req_valid         (ifu.req_valid),
    .req_ready         (ifu.req_ready),
    .req_ptr           (ifu.req_ptr),
    .flush_valid       (ifu.flush.valid),
    .flush_backend     (ifu.flush.backend),
    .flush_ptr         (ifu.flush.ptr),
    .be_valid          (be_redirect.valid),
    .be_ptr            (be_redirect.ptr),
    .head_valid        (commit.head_valid),
    .head_consume      (commit.head_consume),
    .head_ptr          (commit.head_ptr),
    .pf_req_valid      (pf_req_valid),
    .fetch_pending     (fetch_pending),
    .prefetch_pending  (prefetch_pending),
    .sent_at_ifu       (sent_at_ifu),
    .req_start_pc      (ifu.req_start_pc),
    .req_start_pc_read (req_start_pc_read),
    .pf_req_start_pc   (pf_req_start_pc),
    .pf_start_pc_read  (pf_start_pc_read)
);

bind lvf_ftq_control lvf_ftq_control_checker #(
    .ENTRIES(ENTRIES)
) u_ftq_control_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .commit_ptr(commit_ptr_q),
    .bpu_ptr   (bpu_ptr_q),
    .slot_live (slot_live_q)
);
