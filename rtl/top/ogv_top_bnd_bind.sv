// ogv_top_bnd_bind: binds the unit-boundary checkers into ogv_top
// (simulation with assertions on).
// Function : ogv_top_uop_chk on the front end's uop channel into issue and
//            the allocation handshake; ogv_top_fma_rd_chk on the FMA read
//            ports (never orphaned); one ogv_top_shrd_chk per client of the
//            VRF's shared read port with the scoreboard event interface it
//            reports on: store data and store index reads (sb_st, also from
//            the result buses), load merge and load index reads (sb_ld),
//            divide operands (sb_div), misc and convert operands (sb_misc).
//            With one FMA pipe the second FMA bus inputs repeat pipe 0's.
// Latency  : none.
// Handshake: none (observation only).
bind ogv_top ogv_top_uop_chk u_uop_chk (
    .clk           (clk),
    .rst_ni        (rst_n),
    .flush         (ctl.flush),
    .uop_valid     (uop_dec.valid),
    .uop_ready     (uop_dec.ready),
    .uop_cls       (uop_dec.uop.cls),
    .uop_funct     (uop_dec.uop.funct),
    .uop_pre_status(uop_dec.uop.pre_status),
    .uop_seq       (uop_dec.uop.seq),
    .alloc_valid   (alloc.valid),
    .alloc_ready   (alloc.ready),
    .alloc_seq     (alloc.uop.seq)
);

bind ogv_top ogv_top_fma_rd_chk #(
    .NP(3 * CFG.nfma)
) u_fma_rd_chk (
    .clk   (clk),
    .rst_ni(rst_n),
    .req   (fma_rd_req),
    .orphan(fma_rd_orphan)
);

bind ogv_top ogv_top_shrd_chk #(
    .CFG     (CFG),
    .CLIENT  (ogv_vrf_pkg::SH_STORE),
    .BUS_TAKE(1'b1)
) u_shrd_st_chk (
    .clk(clk),
    .rst_ni(rst_n),
    .flush(ctl.flush),
    .req(sh_rd[ogv_vrf_pkg::SH_STORE].req),
    .gnt(sh_rd[ogv_vrf_pkg::SH_STORE].gnt),
    .slot(sh_rd[ogv_vrf_pkg::SH_STORE].slot),
    .tag(sh_rd[ogv_vrf_pkg::SH_STORE].tag),
    .orphan(sh_rd[ogv_vrf_pkg::SH_STORE].orphan),
    .written(sb_st.written),
    .evt_valid(sb_st.evt_valid),
    .evt_slot(sb_st.evt_slot),
    .evt_par(sb_st.evt_par),
    .fb_valid({
      fwd_final[NFMA-1].valid, fwd_final[0].valid, fwd_early[NFMA-1].valid, fwd_early[0].valid
    }),
    .fb_slot({
      fwd_final[NFMA-1].slot, fwd_final[0].slot, fwd_early[NFMA-1].slot, fwd_early[0].slot
    }),
    .fb_par({fwd_final[NFMA-1].par, fwd_final[0].par, fwd_early[NFMA-1].par, fwd_early[0].par}),
    .mb_valid(misc_fwd.valid),
    .mb_slot(misc_fwd.slot),
    .mb_par(misc_fwd.par)
);

bind ogv_top ogv_top_shrd_chk #(
    .CFG     (CFG),
    .CLIENT  (ogv_vrf_pkg::SH_LOAD),
    .BUS_TAKE(1'b0)
) u_shrd_ld_chk (
    .clk      (clk),
    .rst_ni   (rst_n),
    .flush    (ctl.flush),
    .req      (sh_rd[ogv_vrf_pkg::SH_LOAD].req),
    .gnt      (sh_rd[ogv_vrf_pkg::SH_LOAD].gnt),
    .slot     (sh_rd[ogv_vrf_pkg::SH_LOAD].slot),
    .tag      (sh_rd[ogv_vrf_pkg::SH_LOAD].tag),
    .orphan   (sh_rd[ogv_vrf_pkg::SH_LOAD].orphan),
    .written  (sb_ld.written),
    .evt_valid(sb_ld.evt_valid),
    .evt_slot (sb_ld.evt_slot),
    .evt_par  (sb_ld.evt_par),
    .fb_valid ('0),
    .fb_slot  ('0),
    .fb_par   ('0),
    .mb_valid (1'b0),
    .mb_slot  ('0),
    .mb_par   ('0)
);

bind ogv_top ogv_top_shrd_chk #(
    .CFG     (CFG),
    .CLIENT  (ogv_vrf_pkg::SH_DIV),
    .BUS_TAKE(1'b0)
) u_shrd_div_chk (
    .clk      (clk),
    .rst_ni   (rst_n),
    .flush    (ctl.flush),
    .req      (sh_rd[ogv_vrf_pkg::SH_DIV].req),
    .gnt      (sh_rd[ogv_vrf_pkg::SH_DIV].gnt),
    .slot     (sh_rd[ogv_vrf_pkg::SH_DIV].slot),
    .tag      (sh_rd[ogv_vrf_pkg::SH_DIV].tag),
    .orphan   (sh_rd[ogv_vrf_pkg::SH_DIV].orphan),
    .written  (sb_div.written),
    .evt_valid(sb_div.evt_valid),
    .evt_slot (sb_div.evt_slot),
    .evt_par  (sb_div.evt_par),
    .fb_valid ('0),
    .fb_slot  ('0),
    .fb_par   ('0),
    .mb_valid (1'b0),
    .mb_slot  ('0),
    .mb_par   ('0)
);

bind ogv_top ogv_top_shrd_chk #(
    .CFG     (CFG),
    .CLIENT  (ogv_vrf_pkg::SH_MISC),
    .BUS_TAKE(1'b0)
) u_shrd_misc_chk (
    .clk      (clk),
    .rst_ni   (rst_n),
    .flush    (ctl.flush),
    .req      (sh_rd[ogv_vrf_pkg::SH_MISC].req),
    .gnt      (sh_rd[ogv_vrf_pkg::SH_MISC].gnt),
    .slot     (sh_rd[ogv_vrf_pkg::SH_MISC].slot),
    .tag      (sh_rd[ogv_vrf_pkg::SH_MISC].tag),
    .orphan   (sh_rd[ogv_vrf_pkg::SH_MISC].orphan),
    .written  (sb_misc.written),
    .evt_valid(sb_misc.evt_valid),
    .evt_slot (sb_misc.evt_slot),
    .evt_par  (sb_misc.evt_par),
    .fb_valid ('0),
    .fb_slot  ('0),
    .fb_par   ('0),
    .mb_valid (1'b0),
    .mb_slot  ('0),
    .mb_par   ('0)
);
