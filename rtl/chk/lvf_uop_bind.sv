// Micro-op cache checker binding

bind lvf_uop_cache lvf_uop_checker u_uop_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .enable           (enable),
    .redirect_valid   (be_redirect.valid),
    .fence_i          (be_redirect.fence_i),
    .sfence_valid     (be_redirect.sfence.valid),
    .sfence_asid_valid(be_redirect.sfence.asid_valid),
    .sfence_asid      (be_redirect.sfence.asid),
    .u1_valid         (u1_valid),
    .u1_written       (u1_written),
    .match            (match),
    .u1_found         (u1_block.found),
    .u1_two_lines     (two_lines),
    .u1_way0          (way0),
    .u1_way1          (way1),
    .valid_lines      (valid_lines),
    .global_lines     (u_state.global_q),
    .asid_lines       (u_state.asid_q),
    .key_lines        (u_state.key_q),
    .u3_valid         (u3_valid),
    .u3_found         (u3_block.found),
    .u3_decide        (u3_decide),
    .u3_hit           (u3_hit),
    .events           (events)
);
