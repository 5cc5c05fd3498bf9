// MSHR ownership checker binding

bind lvf_icache_mshr lvf_mshr_checker u_mshr_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .dm_valid  (dm_valid),
    .dm_pending(dm_pending),
    .dm_key    (dm_key),
    .alloc     (alloc),
    .state     (state_q),
    .key       (key_q),
    .drop      (drop_q),
    .ar_done   (ar_done),
    .ar_done_id(ar_done_id),
    .beat_valid(beat_valid),
    .beat_id   (beat_id),
    .done      (done)
);
