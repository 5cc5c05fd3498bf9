// TAGE-SC checker binding

bind lvf_tage_sc lvf_tage_sc_checker u_tage_sc_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .init_valid      (init_valid),
    .s0_valid        (s0_valid),
    .s1_advance      (s1_advance),
    .train_valid     (train_valid),
    .s3_taken        (s3_taken),
    .s2_tage_meta    (s2_tage_meta),
    .tage_write_valid(u_tage.write_valid),
    .sc_write_valid  (u_sc.write_valid),
    .recent_match    (u_tage.recent_match),
    .tc              (u_sc.tc_q)
);
