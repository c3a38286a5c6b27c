// ogv_divsqrt_bind: binds ogv_divsqrt_chk into every ogv_divsqrt (simulation only).
bind ogv_divsqrt ogv_divsqrt_chk #(
    .NL(NL),
    .SW($bits(ogv_pkg::slot_t)),
    .WW($bits(ogv_pkg::slot_t) + 1 + $bits(ogv_pkg::tag_t) + BW + NL),
    .RD_BOUND(ogv_vrf_pkg::SH_WAIT_BOUND),
    .WR_BOUND(ogv_pkg::WB_WAIT_BOUND + 1)
) u_divsqrt_chk (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .flush       (ctl.flush),
    .rd_req      (rd.req),
    .rd_gnt      (rd.gnt),
    .rd_slot     (rd.slot),
    .wr_req      (wr.req),
    .wr_gnt      (wr.gnt),
    .wr_payload  ({wr.slot, wr.par, wr.tag, wr.wdata, wr.lane_we}),
    .evt_valid   (sb.evt_valid),
    .cpl_valid   (cpl.valid),
    .waiting     (st_q == S_WAIT),
    .ln_in_valid (ln_in_valid),
    .ln_in_ready (ln_in_ready),
    .ln_out_valid(ln_out_valid),
    .ln_res_err  (ln_res_err)
);
