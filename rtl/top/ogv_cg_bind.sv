// ogv_cg_bind: binds the clock-gating and quiesce checkers (simulation with
// assertions on).
// Function : ogv_cg_chk into every ogv_cg_region (the rules of its enable and
//            hold counter), ogv_cg_top_chk into ogv_top (no valid input to a
//            gated region) and ogv_quiesce_chk into ogv_top (the quiesce
//            sequencer's states and the quiesced top-level ports).
// Latency  : none.
// Handshake: none (observation only).
bind ogv_cg_region ogv_cg_chk #(
    .HOLD(HOLD)
) u_cg_chk (
    .clk     (clk_i),
    .rst_ni  (rst_ni),
    .en      (en_o),
    .gated   (gated_o),
    .busy    (busy_i),
    .wake    (wake_i),
    .force_on(force_i),
    .hold    (hold_q)
);

bind ogv_top ogv_cg_top_chk #(
    .CFG(CFG)
) u_cg_chk (
    .clk(clk),
    .rst_ni(rst_n),
    .en(cg_en),
    .busy(u_cg.busy),
    .wake(u_cg.wake),
    .force_on(u_cg.force_on),
    .fma_step(cg_fma_step),
    .inj(inject.valid),
    .div_push(div_uop.valid && div_uop.ready),
    .misc_push(misc_uop.valid && misc_uop.ready),
    .ld_in({u_lsu.lb_we, u_lsu.wrq_valid, u_lsu.aux_valid}),
    .st_in({u_lsu.u_st_ctl.u_sbuf.we_i, u_lsu.u_st_ctl.u_sbuf.re_i, u_lsu.u_st_ctl.u_eabuf.we_i}),
    .hb_in({
      u_commit.u_hb.g_bank[1].u_bank.push_i,
      u_commit.u_hb.g_bank[1].u_bank.rd_en,
      u_commit.u_hb.g_bank[0].u_bank.push_i,
      u_commit.u_hb.g_bank[0].u_bank.rd_en
    })
);

bind ogv_top ogv_quiesce_chk u_quiesce_chk (
    .clk        (clk),
    .rst_ni     (rst_n),
    .req        (quiesce_req_i),
    .ack        (quiesce_ack_o),
    .req_applied(q_stop),
    .scrub_pause(scrub_pause),
    .cmd_tready (s_cmd_tready),
    .arvalid    (m_axi_arvalid),
    .awvalid    (m_axi_awvalid),
    .wvalid     (m_axi_wvalid),
    .fe_idle    (fe_idle),
    .iss_idle   (iss_idle),
    .commit_idle(commit_idle),
    .rsp_valid  (m_rsp_tvalid),
    .buserr_idle(!buserr.valid),
    .init_done  (!vrf_init_busy),
    .scrub_idle (scrub_idle),
    .all_gated  (u_cg.all_gated)
);
