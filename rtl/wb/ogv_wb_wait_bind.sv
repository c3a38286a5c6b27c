// ogv_wb_wait_bind: binds ogv_wb_wait_chk into every ogv_wb of the whole unit
// (listed in rtl/ogv_chk.f only; simulation only).
bind ogv_wb ogv_wb_wait_chk #(
    .NWR    (NWR),
    .WR_ARB0(WR_ARB0)
) u_wb_wait_chk (
    .clk      (clk),
    .rst_ni   (rst_ni),
    .arb_req  (wr_req[NWR-1:WR_ARB0]),
    .arb_gnt  (wr_gnt[NWR-1:WR_ARB0]),
    .init_busy(init_busy)
);
