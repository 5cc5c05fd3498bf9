// FIFO checker binding

bind lvf_fifo lvf_fifo_checker #(
    .DEPTH(DEPTH)
) u_lvf_fifo_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .full (full),
    .pop  (pop),
    .empty(empty),
    .count(count)
);
