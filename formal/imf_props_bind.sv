// Property binds for simulation

bind imf_regs imf_apb_props u_apb_props (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .psel_i   (psel_i),
    .penable_i(penable_i),
    .pwrite_i (pwrite_i),
    .paddr_i  (paddr_i),
    .pwdata_i (pwdata_i),
    .pstrb_i  (pstrb_i),
    .prdata_o (prdata_o),
    .pready_o (pready_o),
    .pslverr_o(pslverr_o),
    .pd_req_o (pd_req_o),
    .pd_rsp_i (pd_rsp_i)
);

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

bind imf_mash imf_mash_props u_mash_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .pfd_stb_i   (pfd_stb_i),
    .fcw_i       (fcw_i),
    .div_mod_o   (div_mod_o),
    .flag_range_o(flag_range_o),
    .fill_cnt_q  (fill_cnt_q),
    .in_q        (in_q),
    .acc1_q      (acc1_q),
    .acc2_q      (acc2_q),
    .acc3_q      (acc3_q),
    .carry1_q    (carry1_q),
    .carry2_q    (carry2_q),
    .carry3_q    (carry3_q),
    .int_part_q  (int_part_q),
    .dither      (dither_q[DitherDepth-1]),
    .noise       (noise)
);
