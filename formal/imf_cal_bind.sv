// Calibration progress property bind

bind imf_cal imf_cal_props u_cal_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_collect  (state_q == StCollect),
    .in_wait_end (state_q == StWaitEnd),
    .in_drain    (state_q == StDrain),
    .in_divide   (state_q == StDivide),
    .in_root     (state_q == StRoot),
    .in_decide   (state_q == StDecide),
    .in_update   (state_q == StUpdate),
    .event_line  (events_q),
    .square_busy (u_square_div.busy_q),
    .square_steps(u_square_div.steps_q),
    .mean_busy   (u_mean_div.busy_q),
    .mean_steps  (u_mean_div.steps_q),
    .root_busy   (u_sqrt.busy_q),
    .root_done   (u_sqrt.done_q),
    .root_steps  (u_sqrt.steps_q),
    .flag_pass_o (flag_pass_o)
);
