// FTQ proof cover binding

bind lvf_ftq lvf_ftq_cover #(
    .ENTRIES(ENTRIES)
) u_ftq_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .bpu_ptr           (bpu_ptr),
    .ifu_ptr           (ifu_ptr),
    .commit_ptr        (commit_ptr),
    .early_send_consume(early_send_consume),
    .wb_accept         (wb_accept),
    .ifu_redirect_fire (ifu_redirect_fire),
    .be_fire           (be_fire),
    .redirect_fire     (redirect_fire),
    .override_fire     (override_fire),
    .override_ptr      (override_ptr),
    .consume           (consume)
);
