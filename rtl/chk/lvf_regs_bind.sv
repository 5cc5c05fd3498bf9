// Register block checker binding

bind lvf_regs lvf_regs_checker u_regs_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .apb_psel       (apb_psel),
    .apb_penable    (apb_penable),
    .apb_pwrite     (apb_pwrite),
    .apb_paddr      (apb_paddr),
    .apb_pwdata     (apb_pwdata),
    .apb_pstrb      (apb_pstrb),
    .apb_prdata     (apb_prdata),
    .apb_pready     (apb_pready),
    .apb_pslverr    (apb_pslverr),
    .cfg            (cfg),
    .freeze         (freeze_q),
    .parity_errors  (parity_errors_q),
    .parity_events  (parity_events),
    .count          (count),
    .sel            (sel),
    .read_only      (read_only),
    .sel_q          (sel_q),
    .read_only_q    (read_only_q),
    .counter_index_q(counter_index_q),
    .counter_high_q (counter_high_q),
    .write_data_q   (write_data_q),
    .write_strobe_q (write_strobe_q),
    .counter_write_q(counter_write_q)
);

bind lvf_regs_counters lvf_regs_counters_checker u_counters_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .freeze      (freeze),
    .clear       (clear),
    .write       (write),
    .write_index (write_index),
    .write_high  (write_high),
    .write_data  (write_data),
    .write_strobe(write_strobe),
    .top_events  (top_events),
    .mem_events  (mem_events),
    .uop_events  (uop_events),
    .count       (count),
    .middle_ones (middle_ones_q)
);
