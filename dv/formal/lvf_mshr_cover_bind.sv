// MSHR proof cover binding

bind lvf_icache_mshr lvf_mshr_cover u_mshr_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .state   (state_q),
    .drop    (drop_q),
    .beat_hit(beat_hit),
    .alloc   (alloc),
    .done    (done)
);
