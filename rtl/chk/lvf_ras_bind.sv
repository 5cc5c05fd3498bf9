// Return stack and ITTAGE checker binding

bind lvf_bpu_core lvf_ras_checker u_ras_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .state          (u_ras.state_q),
    .bos            (u_ras.bos_q),
    .slot_write     (u_ras.slot_write),
    .slot_write_slot(u_ras.slot_write_slot),
    .full           (u_ras.full),
    .enq_fire       (ftq.enq_valid && ftq.enq_ready),
    .s2_block       (s2_valid_q),
    .s1_state       (u_ras.s1_state),
    .commit_valid   (u_ras.commit_valid),
    .commit_push    (u_ras.commit_push),
    .commit_pop     (u_ras.commit_pop),
    .commit_count   (u_ras.commit_count_q),
    .commit_top     (u_ras.commit_stack_q[u_ras.commit_ptr_q])
);

bind lvf_bpu lvf_ittage_checker u_ittage_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .init_valid  (init_valid),
    .train_valid (ittage_train_valid),
    .train_update(u_ittage.train_update),
    .train_alloc (u_ittage.train_alloc),
    .train_above (u_ittage.train_above),
    .s3_valid    (ftq.s3_valid),
    .s3_provider (u_ittage.s3_provider_q)
);
