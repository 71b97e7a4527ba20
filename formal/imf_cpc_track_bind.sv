// Cascade correction timing property bind

bind imf_cpc_track imf_cpc_track_props u_track_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .frame_i      (frame_i),
    .tx_offset_o  (tx_offset_o),
    .rx_phase_o   (rx_phase_o),
    .corr_update_o(corr_update_o)
);
