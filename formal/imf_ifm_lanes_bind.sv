// Interference lane schedule property bind

bind imf_ifm_ctrl imf_ifm_lanes_props #(
    .Slots (DelaySets),
    .Period(SetPeriod)
) u_lanes_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .rx_first_i (rx_first_i),
    .rx_data_i  (rx_data_i),
    .beat_o     (beat_o),
    .take       (take),
    .take_q     (take_q),
    .data_q     (data_q),
    .set_first_q(set_first_q),
    .set_slot_q (set_slot_q),
    .wr_ptr_q   (wr_ptr_q),
    .take_gap_q (take_gap_q)
);
