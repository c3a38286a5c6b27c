// ogv_issue_bind: binds the issue, scoreboard, FMA pipe and FMA lane checkers
// (simulation with assertions on).
bind ogv_issue ogv_issue_chk #(
    .CFG(CFG)
) u_issue_chk (
    .clk        (clk),
    .rst_ni     (rst_ni),
    .flush      (ctl.flush),
    .init_busy  (vrf_init_busy_i),
    .uop_valid  (uop_i.valid),
    .uop_ready  (uop_i.ready),
    .uop_unit   (uop_i.uop.unit),
    .uop_clrtrap(u_dec.in_clrtrap),
    .issue      (issue),
    .alloc_valid(alloc.valid),
    .alloc_ready(alloc.ready),
    .fma_iss    (issue && is_fma),
    .push_pend  (push_pend),
    .reg_valid  (dec_valid),
    .reg_clrtrap(dec_clrtrap),
    .q_push     (q_push),
    .q_full     (q_full),
    .x_iss      (x_iss),
    .x_valid    (xv_q),
    .ld_push    (ld_uop.valid && ld_uop.ready),
    .st_push    (st_uop.valid && st_uop.ready),
    .div_push   (div_uop.valid && div_uop.ready),
    .misc_push  (misc_uop.valid && misc_uop.ready),
    .full_n     (u_dec.full_n_q),
    .fma_rd_req (fma_rd_req),
    .fma_rd_gnt (fma_rd_gnt)
);

bind ogv_issue_sb ogv_issue_sb_chk #(
    .CFG(CFG)
) u_sb_chk (
    .clk        (clk),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .iss_valid_i(iss_valid_i),
    .iss_inc_i  (iss_inc_i),
    .iss_wr_i   (iss_wr_i),
    .rd_en_i    (rd_en_i),
    .rd_go_i    (rd_go_i),
    .rd_slot_i  (rd_slot_i),
    .rd_par_i   (rd_par_i),
    .wr_valid_i (wr_valid_i),
    .wr_slot_i  (wr_slot_i),
    .wr_par_i   (wr_par_i),
    .gen_o      (gen_o),
    .wpend_o    (wpend_o),
    .written_o  (written_q),
    .wr_now_o   (wr_now_o),
    .rdcnt_o    (rdcnt_o)
);

bind ogv_fma_pipe ogv_fma_pipe_chk #(
    .CFG (CFG),
    .PIPE(PIPE)
) u_pipe_chk (
    .clk           (clk),
    .rst_ni        (rst_ni),
    .flush         (ctl.flush),
    .valid         (beat.valid),
    .phase         (beat.phase),
    .pass_a        (beat.pass_a),
    .pass_b        (beat.pass_b),
    .wr            (beat.wr),
    .wr_bank       (beat.wr_slot[0]),
    .rd_en         (beat.rd_en),
    .rd_slot       (beat.rd_slot),
    .wr_req        (wr.req),
    .wr_gnt        (wr.gnt),
    .c1_pass_b     (c1_valid_q && c1_q.pass_b),
    .c1_half_rd    (c1.half_rd),
    .c1_whole      (opnd_whole),
    .c1_valid      (c1_valid_q),
    .view_valid    (beat.flt_valid[0]),
    .view_wr       (beat.flt_wr[0]),
    .view_slot     (beat.flt_slot[0]),
    .view_par      (beat.flt_par[0]),
    .view_dist     (beat.flt_dist[0]),
    .view_early    (beat.flt_early[0]),
    .view_half     (beat.flt_half[0]),
    .rec_wr        (rec_c1.wr),
    .rec_slot      (rec_c1.wr_slot),
    .rec_par       (rec_c1.wr_par),
    .rec_prem      (rec_c1.prem),
    .rec_early     (rec_c1.fmt != ogv_pkg::FMT_FP64),
    .rec_half      (rec_c1.pass_a && !rec_c1.lc),
    .perf_beat     (perf_beat_o),
    .c1_beat       (!c1_q.pass_b && c1_q.wr),
    .c7_valid      (st_valid_q[7] && st_q[7].wr && (st_q[7].prem == '0)),
    .c7_early      (st_q[7].fmt != ogv_pkg::FMT_FP64),
    .c8_valid      (st_valid_q[8]),
    .ln_early_valid(ln_early_valid),
    .ln_out_valid  (ln_out_valid),
    .c8_lc_a       (st_valid_q[8] && st_q[8].lc && st_q[8].pass_a),
    .c8_lc_b       (st_valid_q[8] && st_q[8].lc && st_q[8].pass_b),
    .wr_lc         (st_q[8].lc),
    .lc_rep        (lc_fault.valid)
);

bind ogv_fma_lane ogv_fma_lane_chk u_lane_chk (
    .clk    (clk),
    .rst_ni (rst_ni),
    .req_i  (inj_i.valid),
    .offer_i(chk_inj),
    .taken_i(chk_taken),
    .err_i  (chk_err_o)
);

bind ogv_fma_lane ogv_fma_dot_chk u_dot_chk (
    .clk       (clk),
    .rst_ni    (rst_ni),
    .in_valid_i(in_valid_i),
    .op_i      (op_i),
    .dot_i     (dot_i),
    .sh_w_i    (dsh_w),
    .sh_n_i    (dsh_n),
    .far_w_i   (dfar_w),
    .far_n_i   (dfar_n),
    .s5_valid_i(vld[4]),
    .dot_s5_i  (dot_s5),
    .pass_w_i  (dpass_w_s5),
    .pass_n_i  (dpass_n_s5)
);
