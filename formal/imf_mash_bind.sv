// Modulator property bind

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
