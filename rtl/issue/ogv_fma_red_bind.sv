// ogv_fma_red_bind: binds the reduction step program checker (simulation
// with assertions on).
bind ogv_fma_red_seq ogv_fma_red_chk u_red_chk (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .head_valid_i(head_valid_i),
    .launch_i    (launch_i),
    .active      (act_q),
    .waiting     (wait_o),
    .ready       (ready_o),
    .pfree       (pfree_o),
    .rd_en       (rd_en_o),
    .has_dst     (has_dst_o),
    .early_ok    (early_ok),
    .xsrc        (red_o.xsrc),
    .ysrc        (red_o.ysrc),
    .ldec_i      (ldec_i),
    .debt        (debt_o)
);
