// Bank swap property bind

bind imf_pd imf_swap_props u_swap_props (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .pfd_stb_i         (pfd_stb_i),
    .lead_in_frame_i   (lead_in_frame_i),
    .lead_chirp_start_i(lead_chirp_start_i),
    .bus_req_i         (bus_req_i),
    .bus_rsp_o         (bus_rsp_o),
    .cal_i             (cal_i),
    .cal_o             (cal_o),
    .flag_coll_o       (flag_coll_o),
    .fresh_q           (fresh_q),
    .recent_q          (recent_q),
    .ready_q           (ready_q)
);
