// =============================================================================
// thc_credit_queue_bind.sv : entry count check in every receive queue
// =============================================================================

bind thc_unpack_queue thc_credit_queue_check #(
    .Depth  (Depth),
    .CntW   (CntW),
    .TakeW  (TakeW),
    .BufCntW(BufCntW)
) u_credit_queue_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .free_i     (free_q),
    .taken_i    (taken_q),
    .ram_count_i(ram_cnt_q),
    .inflight_i (inflight_q),
    .buf_count_i(buf_cnt_q)
);
