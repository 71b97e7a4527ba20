// Table bank property bind

bind imf_pd imf_pd_props u_pd_props (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .pfd_stb_i         (pfd_stb_i),
    .lead_in_frame_i   (lead_in_frame_i),
    .lead_chirp_start_i(lead_chirp_start_i),
    .rec_i             (rec_i),
    .bus_req_i         (bus_req_i),
    .bus_rsp_o         (bus_rsp_o),
    .cal_i             (cal_i),
    .cal_o             (cal_o),
    .pd_use            (pd_use),
    .pd_addr           (pd_addr),
    .ram_req           (ram_req),
    .ram_we            (ram_we),
    .ram_addr          (ram_addr)
);
