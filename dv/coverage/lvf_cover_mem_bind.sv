// Memory-side cover binding

bind lvf_fetch_mem lvf_cover_mem u_cover_mem (
    .clk          (clk),
    .rst_n        (rst_n),
    .tag_parity   (u_icache.tag_bad != '0),
    .data_parity  (u_icache.line_data_bad != '0),
    .all_busy     (u_mshr.idle == '0),
    .any_busy     (u_mshr.idle != '1),
    .fence        (fence_i),
    .sfence       (sfence),
    .sfence_asid  (be_redirect.sfence.asid_valid),
    .prefetch_walk(u_itlb.walk_state_q[1] != lvf_mem_pkg::WALK_IDLE)
);
