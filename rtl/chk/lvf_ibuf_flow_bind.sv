// Instruction buffer flow checker binding

bind lvf_ibuf lvf_ibuf_flow_checker u_ibuf_flow_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush_valid  (flush.valid),
    .flush_backend(flush.backend),
    .enq_valid    (ifu.enq_valid),
    .enq_ready    (ifu.enq_ready),
    .enq_mask     (ifu.enq_mask),
    .enq_ops      (ifu.enq_ops),
    .empty        (ifu.empty),
    .dlv_valid    (dlv_valid),
    .dlv_ready    (dlv_ready),
`ifdef LVF_FORMAL
    .rd_row       (rd_row),
    .count        (count),
    .dlv_valid_q  (dlv_valid_q),
`endif
    .dlv_op       (dlv_op)
);
