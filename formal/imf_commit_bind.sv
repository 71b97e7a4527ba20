// Commit property bind

bind imf_regs imf_commit_props u_commit_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .psel_i          (psel_i),
    .penable_i       (penable_i),
    .pwrite_i        (pwrite_i),
    .paddr_i         (paddr_i),
    .pwdata_i        (pwdata_i),
    .pstrb_i         (pstrb_i),
    .pready_o        (pready_o),
    .commit_apply_i  (commit_apply_i),
    .commit_pending_o(commit_pending_o),
    .prof_shadow_q   (prof_shadow_q),
    .prof_active_q   (prof_active_q),
    .frame_cfg_shadow(frame_cfg_shadow),
    .frame_cfg_o     (frame_cfg_o),
    .tab_req_q       (tab_req_q),
    .tab_open        (apb_state_q == ApbTab),
    .done_open       (apb_state_q == ApbDone),
    .table_role      (u_tab.active_q),
    .chirp_we        (u_tab.chirp_we),
    .pcode_we        (u_tab.pcode_we)
);
