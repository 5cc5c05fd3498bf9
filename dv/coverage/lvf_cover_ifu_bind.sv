// IFU and micro-op cache cover binding

bind lvf_ifu lvf_cover_ifu u_cover_ifu (
    .clk     (clk),
    .rst_n   (rst_n),
    .enq_fire(ibuf.enq_valid && ibuf.enq_ready),
    .enq_mask(ibuf.enq_mask),
    .enq_ops (ibuf.enq_ops),
    .from_uop(f5_from_uop)
);

bind lvf_uop_cache lvf_cover_uop u_cover_uop (
    .clk        (clk),
    .rst_n      (rst_n),
    .decide     (u3_valid && u3_decide),
    .tag_parity (u3_block.tag_bad != '0),
    .data_parity(u3_data_bad)
);

bind lvf_ifu_request lvf_cover_request u_cover_request (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid_q (valid_q),
    .redirect(redirect),
    .hold    (hold),
    .ftq_take(ftq_take),
    .passed  (passed)
);
