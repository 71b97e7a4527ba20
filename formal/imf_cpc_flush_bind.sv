// Cascade matrix flush property bind

bind imf_cpc_corr imf_cpc_flush_props #(
    .StepW(StepW)
) u_flush_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .meas_i       (meas_i),
    .mat_req_i    (mat_req_i),
    .beat_q       (beat_q),
    .mul_ctl_q    (mul_ctl_q),
    .prod_ctl_q   (prod_ctl_q),
    .low_ctl_q    (low_ctl_q),
    .bank_done_q  (bank_done_q),
    .win_closing_q(win_closing_q),
    .flush_busy_q (flush_busy_q),
    .step_q       (step_q),
    .rd_valid_q   (rd_valid_q),
    .add_valid_q  (add_valid_q),
    .wr_valid_q   (wr_valid_q),
    .ram_req      (ram_req),
    .ram_we       (ram_we),
    .ram_addr     (ram_addr)
);
