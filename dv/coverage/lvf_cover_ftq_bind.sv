// FTQ cover binding

bind lvf_ftq_control lvf_cover_ftq u_cover_ftq (
    .clk              (clk),
    .rst_n            (rst_n),
    .be_fire          (be_fire),
    .ifu_redirect_want(wb_valid && wb_redirect && wb_sent),
    .ifu_redirect_fire(ifu_redirect_fire),
    .s3_override_want (s3_wins),
    .s3_override_fire (s3_override_fire),
    .s2_override_want (s2_valid && s2_override && s2_live),
    .s2_override_fire (s2_override_fire)
);
