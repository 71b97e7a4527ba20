// Cascade window count property bind

bind imf_cpc_ctrl imf_cpc_count_props u_count_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cfg_i        (cfg_i),
    .run_done_i   (run_done_i),
    .run_o        (run_o),
    .meas_o       (meas_o),
    .solve_start_o(solve_start_o),
    .start        (start),
    .state_q      (state_q),
    .win_count_q  (win_count_q),
    .role_q       (role_q),
    .counted_q    (counted_q),
    .dropped_q    (dropped_q),
    .tx_q         (tx_q),
    .solve_wait_q (solve_wait_q),
    .count_step   (count_step),
    .closing_count(closing_count)
);
