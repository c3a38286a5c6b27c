// ogv_wb_bind: binds ogv_wb_chk and ogv_wb_scrub_chk into every ogv_wb
// (simulation only).
bind ogv_wb ogv_wb_chk #(
    .CFG    (CFG),
    .NWR    (NWR),
    .WR_FMA0(WR_FMA0),
    .WR_VAR0(WR_ARB0),
    .NVAR   (NARB)
) u_wb_chk (
    .clk       (clk),
    .rst_ni    (rst_ni),
    .wr_req    (wr_req),
    .wr_gnt    (wr_gnt),
    .wr_slot   (wr_slot),
    .wr_bank   (wr_bank),
    .wr_par    (wr_par),
    .wr_tag    (wr_tag),
    .wr_data   (wr_data),
    .wr_lane_we(wr_lane_we),
    .bank_gnt  (bank_gnt),
    .init_busy (init_busy),
    .flush     (flush_i),
    .rst_valid (hb.rst_valid),
    .bank_valid(bank_valid),
    .bank_we   (bank_we),
    .bank_rst  (bank_rst),
    .save_now  (save_now),
    .push_valid(hb.push_valid),
    .push_we   (hb.push_we)
);

bind ogv_wb ogv_wb_scrub_chk #(
    .CFG(CFG),
    .NWR(NWR)
) u_wb_scrub_chk (
    .clk      (clk),
    .rst_ni   (rst_ni),
    .sc_req   (scrub_wr.req),
    .sc_slot  (scrub_wr.slot),
    .sc_gnt   (sc_gnt),
    .bank_gnt (bank_gnt),
    .evt_valid(evt_valid),
    .save_now (save_now),
    .init_busy(init_busy),
    .flush    (flush_i),
    .rst_valid(hb.rst_valid)
);
