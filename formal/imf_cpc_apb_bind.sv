// Cascade register file APB property bind

bind imf_cpc_regs imf_cpc_apb_props #(
    .NumRw(NumRw)
) u_apb_props (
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
    .cfg_o    (cfg_o),
    .cmd_o    (cmd_o),
    .tab_req_o(tab_req_o),
    .rw_q     (rw_q),
    .flags_q  (flags_q)
);
