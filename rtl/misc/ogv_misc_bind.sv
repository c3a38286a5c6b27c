// ogv_misc_bind: binds ogv_misc_chk into every ogv_misc (simulation only).
bind ogv_misc ogv_misc_chk #(
    .CFG(CFG)
) u_misc_chk (
    .clk        (clk),
    .rst_ni     (rst_ni),
    .flush      (flush),
    .uop_push   (uop_i.valid && !q_full),
    .uop_tag    (uop_i.uop.tag.idx),
    .rd_req     (rd.req),
    .rd_gnt     (rd.gnt),
    .rd_slot    (rd.slot),
    .evt_valid  (sb.evt_valid),
    .wr_req     (wr.req),
    .wr_gnt     (wr.gnt),
    .wr_slot    (wr.slot),
    .wr_par     (wr.par),
    .wr_wdata   (wr.wdata),
    .cpl_valid  (cpl.valid),
    .cpl_tag    (cpl.cpl.tag.idx),
    .rq_push    (rq_push),
    .rq_full    (rq_full),
    .g_short    (g_short),
    .g_cvt      (g_cvt),
    .cvt_ovalid (cvt_ovalid),
    .cvt_res_err(cres_err),
    .cvt_res_rep(cchk_err)
);
