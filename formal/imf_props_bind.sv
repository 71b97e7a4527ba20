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

`include "imf_pd_bind.sv"
`include "imf_mash_bind.sv"
`include "imf_fetch_bind.sv"
`include "imf_swap_bind.sv"
`include "imf_commit_bind.sv"
`include "imf_cal_bind.sv"
