// Top-level cover binding

bind lvf_top lvf_cover_top u_cover_top (
    .clk(clk),
    .rst_n(rst_n),
    .be_redirect(u_ftq.u_control.be_fire),
    .queue_full(u_ftq.u_control.queue_full || u_ftq.u_control.queue_last),
    .dlv_ready(dlv_ready),
    .fills_busy(u_fetch_mem.u_mshr.idle != '1),
    .walks_busy(u_fetch_mem.u_itlb.walk_state_q[0] != lvf_mem_pkg::WALK_IDLE),
    .prefetch_busy(u_fetch_mem.u_itlb.walk_state_q[1] != lvf_mem_pkg::WALK_IDLE ||
                   u_fetch_mem.u_prefetch.p1_valid_q || u_fetch_mem.u_prefetch.p3_valid_q),
    .queue_busy(u_ftq.u_control.commit_ptr_q != u_ftq.u_control.bpu_ptr_q),
    .ibuf_busy(!ifu_ibuf.empty),
    .dlv_valid(dlv_valid),
    .dlv_raw(dlv_raw),
    .dlv_rvc(dlv_rvc),
    .dlv_fusion(dlv_fusion),
    .dlv_rvc2(dlv_rvc2),
    .dlv_exc_valid(dlv_exc_valid)
);
