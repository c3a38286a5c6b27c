// ogv_vrf_bind: binds ogv_vrf_chk into every ogv_vrf, ogv_vrf_scrub_chk into
// every ogv_vrf_scrub, ogv_vrf_ue_mark_chk into every ogv_vrf_ue_mark and
// ogv_vrf_ue_report_chk into every ogv_vrf_ue_report (simulation only).
bind ogv_vrf ogv_vrf_chk #(
    .CFG(CFG)
) u_vrf_chk (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .fma_req     (fma_req),
    .fma_slot    (fma_slot),
    .fma_bank    (fma_bank),
    .fma_idx     (fma_idx),
    .fma_orphan  (fma_orphan),
    .fma_ue      (fma_ue),
    .sh_req      (sh_req),
    .sh_slot     (sh_slot),
    .sh_bank     (sh_bank),
    .sh_gnt      (sh_gnt),
    .sh_tag      (sh_tag),
    .sh_orphan   (sh_orphan),
    .sh_ue       (sh_ue),
    .alloc_valid (alloc_valid),
    .alloc_ready (alloc_ready),
    .alloc_idx   (alloc_idx),
    .sc_take     (sc_take),
    .sc_rd_slot  (sc_rd_slot),
    .sc_walk     (sc_walk),
    .sc_ue       (sc_ue),
    .hb_ue_valid (hb_ue_valid),
    .hb_ue_lane  (hb_ue_lane),
    .ecc_ue_valid(ue_valid),
    .ecc_ue_info (ue_info),
    .ue_rep      (ue_rep),
    .raddr_q     (raddr_q)
);

bind ogv_vrf_scrub ogv_vrf_scrub_chk #(
    .CFG(CFG)
) u_scrub_chk (
    .clk           (clk),
    .rst_ni        (rst_ni),
    .pause_i       (pause_i),
    .en_i          (cfg_i.en),
    .rd_req_o      (rd_req_o),
    .rd_slot_o     (rd_slot_o),
    .rd_force_o    (rd_force_o),
    .rd_gnt_i      (rd_gnt_i),
    .wait_q        (wait_q),
    .rd_ce_i       (rd_ce_i),
    .rd_ue_i       (rd_ue_i),
    .bank_valid_i  (bank_valid_i),
    .bank_addr_i   (bank_addr_i),
    .bank_lane_we_i(bank_lane_we_i),
    .q_valid_q     (q_valid_q),
    .q_slot_q      (q_slot_q),
    .wr_req_o      (wr_req_o),
    .wr_slot_o     (wr_slot_o),
    .wr_data_o     (wr_data_o),
    .wr_lane_we_o  (wr_lane_we_o),
    .wr_gnt_i      (wr_gnt_i)
);

bind ogv_vrf_ue_mark ogv_vrf_ue_mark_chk #(
    .CFG  (CFG),
    .NREAD(NREAD)
) u_ue_mark_chk (
    .clk          (clk),
    .rst_ni       (rst_ni),
    .we_i         (we_i),
    .waddr_i      (waddr_i),
    .save_i       (save_i),
    .rst_i        (rst_i),
    .rst_mark_we_i(rst_mark_we_i),
    .rst_mark_i   (rst_mark_i),
    .rep_i        (rep_i),
    .rep_addr_i   (rep_addr_i),
    .mark_q       (mark_q),
    .old_rep_o    (old_rep_o)
);

bind ogv_vrf_ue_report ogv_vrf_ue_report_chk #(
    .CFG   (CFG),
    .NPORT (NPORT),
    .PEND_W(PEND_W)
) u_ue_report_chk (
    .clk        (clk),
    .rst_ni     (rst_ni),
    .alloc_i    (alloc_i),
    .alloc_idx_i(alloc_idx_i),
    .live_i     (live_i),
    .idx_i      (idx_i),
    .ue_i       (ue_i),
    .rd_new     (rd_new),
    .new_q      (new_q),
    .valid_q    (valid_q),
    .pend_sum   (pend_sum),
    .pend_q     (pend_q)
);
