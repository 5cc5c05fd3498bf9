// Request queue kill checker binding

bind lvf_fetch_rq lvf_rq_kill_checker u_rq_kill_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .push        (push),
    .push_ptr    (push_ptr),
    .push_idx    (push_idx),
    .space       (space),
    .head        (head_q),
    .replay_valid(replay_valid),
    .replay_idx  (replay_idx),
    .replay_take (replay_take),
    .f2_idx      (f2_idx),
    .f2_answer   (f2_answer),
    .f2_wait     (f2_wait),
    .kill_valid  (kill_valid),
    .kill_all    (kill_all),
    .kill_ptr    (kill_ptr),
    .valid       (valid_q),
    .dead        (dead_q),
    .count       (count_q),
    .ptr         (ptr_q)
);
