// Table fetch property bind

bind imf_regs_tab imf_fetch_props u_fetch_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .commit_apply_i(commit_apply_i),
    .fetch_req_i   (fetch_req_i),
    .fetch_shadow_i(fetch_shadow_i),
    .fetch_idx_i   (fetch_idx_i),
    .fetch_rsp_o   (fetch_rsp_o),
    .active_q      (active_q),
    .chirp_req     (chirp_req),
    .chirp_we      (chirp_we),
    .chirp_addr    (chirp_addr),
    .chirp_rdata   (chirp_rdata),
    .pcode_req     (pcode_req),
    .pcode_we      (pcode_we),
    .pcode_addr    (pcode_addr),
    .pcode_rdata   (pcode_rdata)
);
