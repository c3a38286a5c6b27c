// ogv_lsu_bind: binds the load-store unit checkers (simulation only).
// Function : attaches ogv_lsu_ld_chk, ogv_lsu_st_chk, ogv_lsu_buf_chk,
//            ogv_lsu_carry_chk, ogv_lsu_fwd_chk, ogv_lsu_port_chk (the shared
//            read ports' registers), ogv_lsu_wr_chk (the load write
//            register), the field distribution checkers ogv_lsu_seg_ld_chk
//            and ogv_lsu_seg_st_chk and the index-error flag checkers
//            ogv_lsu_idx_chk (load slots, store-table entries) to the LSU
//            sub-units.
// Latency  : none.
// Handshake: none.
bind ogv_lsu_ld_ctl ogv_lsu_ld_chk #(
    .CFG(CFG)
) u_ld_chk (
    .clk      (clk),
    .rst_ni   (rst_ni),
    .arvalid_o(arvalid_o),
    .arready_i(arready_i),
    .arid_o   (arid_o),
    .araddr_o (araddr_o),
    .arlen_o  (arlen_o),
    .arsize_o (arsize_o),
    .rvalid_i (rvalid_i),
    .rlast_i  (rlast_i),
    .rid_i    (rid_i),
    .slot_free(slot_free),
    .alloc    (alloc),
    .free_idx (free_idx),
    .ar_load  (ar_load),
    .arq_slot (arq_slot),
    .lres_q   (lres_q),
    .lrd_q    (lrd_q)
);

bind ogv_lsu_ld_carry ogv_lsu_carry_chk #(
    .NCP(NCP),
    .LAW(LAW),
    .SIW(SIW)
) u_carry_chk (
    .clk    (clk),
    .rst_ni (rst_ni),
    .claim_i(claim_i),
    .hit_o  (hit_o),
    .lb_rd_i(lb_rd_i),
    .ovr_o  (ovr_o),
    .pv_q   (pv_q),
    .p_land (p_land),
    .p_read (p_read),
    .pent_q (pent_q),
    .pdst_q (pdst_q)
);

bind ogv_lsu_st_axi ogv_lsu_st_chk #(
    .CFG(CFG)
) u_st_chk (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .awvalid_o   (awvalid_o),
    .awready_i   (awready_i),
    .awid_o      (awid_o),
    .awaddr_o    (awaddr_o),
    .awlen_o     (awlen_o),
    .awsize_o    (awsize_o),
    .wvalid_o    (wvalid_o),
    .wready_i    (wready_i),
    .wdata_o     (wdata_o),
    .wstrb_o     (wstrb_o),
    .wlast_o     (wlast_o),
    .bvalid_i    (bvalid_i),
    .bid_i       (bid_i),
    .berr_valid_o(berr_valid_o),
    .berr_ready_i(berr_ready_i),
    .berr_o      (berr_o)
);

bind ogv_lsu_st_ctl ogv_lsu_buf_chk #(
    .SBW  (SBW),
    .DEPTH(CFG.stb_depth)
) u_buf_chk (
    .clk      (clk),
    .rst_ni   (rst_ni),
    .res_q    (res_q),
    .wptr_q   (wptr_q),
    .sb_rptr_i(sb_rptr_i),
    .xn_busy  (xn_busy)
);

bind ogv_lsu_st_ctl ogv_lsu_seg_st_chk u_seg_st_chk (
    .clk      (clk),
    .rst_ni   (rst_ni),
    .flush_i  (flush_i),
    .direct_we(dv_q && !dv_seg_q),
    .gather_we(xn_we),
    .take     (rd_take),
    .rseg     (rseg),
    .rdat     (rdat),
    .half_ok  (xn_ok),
    .take_half(tkh_q),
    .fill_half(xn_fill_h),
    .in_flight(dv_q && dv_seg_q)
);

bind ogv_lsu_st_seg ogv_lsu_seg_gather_chk u_seg_gather_chk (
    .clk     (clk),
    .rst_ni  (rst_ni),
    .flush_i (flush_i),
    .we      (in_valid_i),
    .wh      (hf_q),
    .full    (full_q),
    .he      (he_q),
    .emit_end(emit_end)
);

bind ogv_lsu_ld_seg ogv_lsu_seg_ld_chk #(
    .SIW(SIW)
) u_seg_ld_chk (
    .clk       (clk),
    .rst_ni    (rst_ni),
    .flush_i   (flush_i),
    .in_valid_i(in_valid_i),
    .in_pop_o  (in_pop_o),
    .in_j_i    (in_j_i),
    .in_last_i (in_last_i),
    .in_fault_i(in_fault_i),
    .start     (start),
    .rbeats    (in_desc_i.rbeats),
    .fill_full (full_q[hf_q]),
    .out_valid (out_valid_o),
    .out_pop_i (out_pop_i),
    .out_slot  (out_slot_o),
    .out_j     (out_j_o),
    .out_last  (out_last_o),
    .emit      (emit),
    .done      (done)
);

bind ogv_lsu_st_ctl ogv_lsu_fwd_chk #(
    .CFG(CFG)
) u_fwd_chk (
    .clk        (clk),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .fwd_valid_i(fwd_valid_i),
    .fwd_slot_i (fwd_slot_i),
    .fwd_gen_i  (fwd_gen_i),
    .fwd_data_i (fwd_data_i),
    .dt_slot    (dt_slot),
    .rd_par     (rd_par),
    .rd_wr      (rd_wr),
    .space      (space),
    .rd_want    (rd_want),
    .fw_take    (fw_take),
    .vrf_take   (vrf_take),
    .ix_evt     (ix_evt),
    .dv_q       (dv_q),
    .dv_fwd_q   (dv_fwd_q),
    .sb_wdata   (sb_wdata),
    .evt_valid_o(evt_valid_o),
    .evt_slot_o (evt_slot_o),
    .evt_par_o  (evt_par_o)
);

// The shared read ports' requests are registers of ogv_lsu_rd_share: held
// with their slot and tag until granted, also across a flush (flush input
// tied low).
bind ogv_lsu_rd_share ogv_lsu_port_chk #(
    .PW($bits(ogv_pkg::slot_t) + $bits(ogv_pkg::tag_t))
) u_rd_port_chk (
    .clk    (clk),
    .rst_ni (rst_ni),
    .flush_i(1'b0),
    .req    (rd_req_o),
    .gnt    (rd_gnt_i),
    .payload({rd_slot_o, rd_tag_o})
);

// The load write request is the write register of ogv_lsu_ld_data: held
// with its payload until granted, emptied by a flush, and its beat's
// scoreboard check holds in every cycle of the request.
bind ogv_lsu_ld_data ogv_lsu_wr_chk #(
    .PW($bits(ogv_pkg::slot_t) + 1 + $bits(ogv_pkg::tag_t) + BW + NL),
    .NS(NS)
) u_ld_wr_chk (
    .clk    (clk),
    .rst_ni (rst_ni),
    .flush_i(flush_i),
    .req    (wr_req_o),
    .gnt    (wr_gnt_i),
    .payload({wr_slot_o, wr_par_o, wr_tag_o, wr_wdata_o, wr_lane_we_o}),
    .slot   (wslot_q),
    .gen    (wgen_q),
    .written(sb_written_i),
    .rd_idle(sb_rd_idle_i),
    .wr_ok  (sb_wr_ok_i)
);

// The index readers' error flags against the descriptors of the load slots
// and of the store-table entries.
bind ogv_lsu ogv_lsu_idx_chk #(
    .NENT(NLS)
) u_ld_idx_chk (
    .clk    (clk),
    .rst_ni (rst_ni),
    .flush_i(ctl.flush),
    .ue     (ix_ue),
    .desc   (slot_desc)
);

bind ogv_lsu_st_ctl ogv_lsu_idx_chk #(
    .NENT(NST)
) u_st_idx_chk (
    .clk    (clk),
    .rst_ni (rst_ni),
    .flush_i(flush_i),
    .ue     (ix_ue),
    .desc   (desc_q)
);
