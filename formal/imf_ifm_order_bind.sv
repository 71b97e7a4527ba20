// Interference order property bind

bind imf_ifm_ctrl imf_ifm_order_props #(
    .Slots (DelaySets),
    .Depth (QueueDepth),
    .Period(SetPeriod)
) u_order_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .rx_valid_i   (rx_valid_i),
    .rx_first_i   (rx_first_i),
    .rx_last_i    (rx_last_i),
    .overrun_o    (overrun_o),
    .framing_o    (framing_o),
    .status_o     (status_o),
    .op_o         (op_o),
    .take         (take),
    .open_q       (open_q),
    .refused_q    (refused_q),
    .last_closed_q(last_closed_q),
    .wr_ptr_q     (wr_ptr_q),
    .rd_ptr_q     (rd_ptr_q),
    .take_gap_q   (take_gap_q),
    .tick_gap_q   (tick_gap_q),
    .win_len_q    (win_len_q),
    .head_q       (head_q),
    .tail_q       (tail_q),
    .count_q      (count_q),
    .queue_len_q  (queue_len_q),
    .queue_ticks_q(queue_ticks_q),
    .wr_pend_q    (wr_pend_q),
    .set_slot_q   (set_slot_q),
    .ram_req_o    (ram_req_o),
    .ram_we_o     (ram_we_o),
    .ram_addr_o   (ram_addr_o)
);
