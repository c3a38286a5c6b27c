// ogv_issue_syn: synthesis wrapper of the issue unit alone.
// Function : flat ports for every signal of ogv_issue's interfaces (the flow
//            cannot take interface ports at the top), so that the issue
//            unit, its scoreboard, FMA queues and sequencers can be
//            synthesized and timed on their own (syn/run_synth.sh edge
//            ogv_issue_syn). Not part of the design file list.
// Latency  : none of its own (wires only).
// Handshake: those of ogv_issue.
module ogv_issue_syn #(
    parameter  ogv_pkg::cfg_t CFG   = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NS    = ogv_pkg::nslot(CFG),
    localparam int unsigned   NG    = ogv_pkg::NGEN,
    localparam int unsigned   NFMA  = CFG.nfma,
    localparam int unsigned   NBANK = CFG.nbank,
    localparam int unsigned   NL    = CFG.nlanes,
    localparam int unsigned   NRD   = ogv_issue_pkg::NRD,
    localparam int unsigned   NST   = ogv_issue_pkg::FMA_NST,
    localparam int unsigned   DW    = ogv_issue_pkg::DIST_W,
    localparam int unsigned   RW    = $bits(ogv_fma_red_pkg::red_step_t)
) (
    input logic clk,
    input logic rst_ni,
    // decoded uops from the front end
    input logic uop_valid_i,
    input ogv_pkg::uop_t uop_i,
    output logic uop_ready_o,
    // completion-queue allocation
    output logic alloc_valid_o,
    output ogv_pkg::uop_t alloc_uop_o,
    input logic alloc_ready_i,
    input ogv_pkg::tag_t alloc_tag_i,
    // commit broadcast (flush), and its copy for the output gates
    input logic flush_i,
    input logic flush_gate_i,
    // LSU and divide-unit instruction queues
    output logic ld_valid_o,
    output ogv_pkg::uop_t ld_uop_o,
    input logic ld_ready_i,
    output logic st_valid_o,
    output ogv_pkg::uop_t st_uop_o,
    input logic st_ready_i,
    output logic div_valid_o,
    output ogv_pkg::uop_t div_uop_o,
    input logic div_ready_i,
    // misc and convert pipe instruction queue
    output logic misc_valid_o,
    output ogv_pkg::uop_t misc_uop_o,
    input logic misc_ready_i,
    // FMA pipes (one entry per pipe)
    output logic [NFMA-1:0] fma_valid_o,
    output logic [NFMA-1:0] fma_phase_o,
    output logic [NFMA-1:0] fma_pass_a_o,
    output logic [NFMA-1:0] fma_pass_b_o,
    output logic [NFMA-1:0] fma_lc_o,
    output logic [NFMA-1:0][NRD-1:0] fma_rd_en_o,
    output ogv_pkg::slot_t [NFMA-1:0][NRD-1:0] fma_rd_slot_o,
    output logic [NFMA-1:0][NRD-1:0] fma_rd_par_o,
    output logic [NFMA-1:0] fma_src_hold_o,
    output logic [NFMA-1:0] fma_half_o,
    output logic [NFMA-1:0] fma_wr_o,
    output ogv_pkg::slot_t [NFMA-1:0] fma_wr_slot_o,
    output logic [NFMA-1:0] fma_wr_par_o,
    output ogv_pkg::tag_t [NFMA-1:0] fma_tag_o,
    output logic [NFMA-1:0] fma_last_o,
    output logic [NFMA-1:0][ogv_pkg::CMD_FUNCT_W-1:0] fma_funct_o,
    output ogv_pkg::fp_fmt_e [NFMA-1:0] fma_fmt_o,
    output logic [NFMA-1:0] fma_widen_o,
    output logic [NFMA-1:0] fma_vscalar_o,
    output ogv_pkg::rm_e [NFMA-1:0] fma_rm_o,
    output ogv_pkg::flags_t [NFMA-1:0] fma_trap_en_o,
    output logic [NFMA-1:0][ogv_pkg::LANE_W-1:0] fma_scalar_o,
    output logic [NFMA-1:0][4*NL-1:0] fma_act16_o,
    output logic [NFMA-1:0][ogv_pkg::ELEM_IDX_W-1:0] fma_elem_base_o,
    output logic [NFMA-1:0][RW-1:0] fma_red_o,
    output logic [NFMA-1:0] fma_nocnt_o,
    output logic [NFMA-1:0] fma_ldec_o,
    input logic [NFMA-1:0][NST-1:0] fma_flt_valid_i,
    input logic [NFMA-1:0][NST-1:0] fma_flt_wr_i,
    input ogv_pkg::slot_t [NFMA-1:0][NST-1:0] fma_flt_slot_i,
    input logic [NFMA-1:0][NST-1:0] fma_flt_par_i,
    input logic [NFMA-1:0][NST-1:0][DW-1:0] fma_flt_dist_i,
    input logic [NFMA-1:0][NST-1:0] fma_flt_early_i,
    input logic [NFMA-1:0][NST-1:0] fma_flt_half_i,
    // VRF read requests of the FMA pipes (always granted)
    output logic [NFMA-1:0][NRD-1:0] fma_rd_req_o,
    output ogv_pkg::slot_t [NFMA-1:0][NRD-1:0] fma_rd_rslot_o,
    output ogv_pkg::tag_t [NFMA-1:0][NRD-1:0] fma_rd_tag_o,
    output logic [NFMA-1:0][NRD-1:0] fma_rd_orphan_o,
    // scoreboard views and read events of the LSU and the divide unit
    output logic [NS-1:0][NG-1:0] sb_written_o,
    output logic [NS-1:0][NG-1:0] sb_rd_idle_o,
    output logic [NS-1:0][NG-1:0] sb_wr_ok_o,
    input logic sb_ld_evt_valid_i,
    input ogv_pkg::slot_t sb_ld_evt_slot_i,
    input ogv_pkg::gen_t sb_ld_evt_par_i,
    input logic sb_st_evt_valid_i,
    input ogv_pkg::slot_t sb_st_evt_slot_i,
    input ogv_pkg::gen_t sb_st_evt_par_i,
    input logic sb_div_evt_valid_i,
    input ogv_pkg::slot_t sb_div_evt_slot_i,
    input ogv_pkg::gen_t sb_div_evt_par_i,
    input logic sb_misc_evt_valid_i,
    input ogv_pkg::slot_t sb_misc_evt_slot_i,
    input ogv_pkg::gen_t sb_misc_evt_par_i,
    // VRF write events (one entry per bank)
    input logic [NBANK-1:0] wr_evt_valid_i,
    input ogv_pkg::slot_t [NBANK-1:0] wr_evt_slot_i,
    input logic [NBANK-1:0] wr_evt_par_i,
    input ogv_pkg::tag_t [NBANK-1:0] wr_evt_tag_i,
    input logic [NBANK-1:0] wr_evt_hold_i,
    // status and lane-compare diagnostic
    input logic vrf_init_busy_i,
    output logic perf_stall_o,
    input logic misc_pend_i,
    input ogv_pkg::slot_t misc_pend_slot_i,
    input ogv_pkg::gen_t misc_pend_par_i,
    input logic lc_armed_i,
    output logic lc_take_o,
    output logic lc_diag_o,
    output logic [ogv_pkg::NCGR-1:0] cg_wake_o,
    output logic [CFG.nfma-1:0] cg_fma_busy_o,
    output logic idle_o
);

  ogv_uop_if uop ();
  ogv_alloc_if alloc ();
  ogv_ctl_if ctl ();
  ogv_uop_if ld_uop ();
  ogv_uop_if st_uop ();
  ogv_uop_if div_uop ();
  ogv_uop_if misc_uop ();
  ogv_fma_beat_if #(.CFG(CFG)) fma_beat[NFMA] ();
  ogv_vrf_rd_if #(.CFG(CFG)) fma_rd[NRD*NFMA] ();
  ogv_sb_if #(.CFG(CFG)) sb_ld ();
  ogv_sb_if #(.CFG(CFG)) sb_st ();
  ogv_sb_if #(.CFG(CFG)) sb_div ();
  ogv_sb_if #(.CFG(CFG)) sb_misc ();
  ogv_wr_evt_if wr_evt[NBANK] ();

  assign uop.valid         = uop_valid_i;
  assign uop.uop           = uop_i;
  assign uop_ready_o       = uop.ready;
  assign alloc_valid_o     = alloc.valid;
  assign alloc_uop_o       = alloc.uop;
  assign alloc.ready       = alloc_ready_i;
  assign alloc.tag         = alloc_tag_i;
  assign ctl.flush         = flush_i;
  assign ctl.commit_valid  = 1'b0;
  assign ctl.commit_tag    = '0;
  assign ctl.trapped       = 1'b0;
  assign ctl.vcfg_valid    = 1'b0;
  assign ctl.vcfg          = '0;
  assign ctl.cq_busy       = 1'b0;
  assign ctl.lsu_wr_idle   = 1'b0;
  assign ld_valid_o        = ld_uop.valid;
  assign ld_uop_o          = ld_uop.uop;
  assign ld_uop.ready      = ld_ready_i;
  assign st_valid_o        = st_uop.valid;
  assign st_uop_o          = st_uop.uop;
  assign st_uop.ready      = st_ready_i;
  assign div_valid_o       = div_uop.valid;
  assign div_uop_o         = div_uop.uop;
  assign div_uop.ready     = div_ready_i;
  assign misc_valid_o      = misc_uop.valid;
  assign misc_uop_o        = misc_uop.uop;
  assign misc_uop.ready    = misc_ready_i;

  // The four views carry the same scoreboard state; the ld view is brought out.
  assign sb_written_o      = sb_ld.written;
  assign sb_rd_idle_o      = sb_ld.rd_idle;
  assign sb_wr_ok_o        = sb_ld.wr_ok;
  assign sb_ld.evt_valid   = sb_ld_evt_valid_i;
  assign sb_ld.evt_slot    = sb_ld_evt_slot_i;
  assign sb_ld.evt_par     = sb_ld_evt_par_i;
  assign sb_st.evt_valid   = sb_st_evt_valid_i;
  assign sb_st.evt_slot    = sb_st_evt_slot_i;
  assign sb_st.evt_par     = sb_st_evt_par_i;
  assign sb_div.evt_valid  = sb_div_evt_valid_i;
  assign sb_div.evt_slot   = sb_div_evt_slot_i;
  assign sb_div.evt_par    = sb_div_evt_par_i;
  assign sb_misc.evt_valid = sb_misc_evt_valid_i;
  assign sb_misc.evt_slot  = sb_misc_evt_slot_i;
  assign sb_misc.evt_par   = sb_misc_evt_par_i;

  for (genvar b = 0; b < NBANK; b++) begin : g_wr_evt
    assign wr_evt[b].valid = wr_evt_valid_i[b];
    assign wr_evt[b].slot  = wr_evt_slot_i[b];
    assign wr_evt[b].par   = wr_evt_par_i[b];
    assign wr_evt[b].tag   = wr_evt_tag_i[b];
    assign wr_evt[b].hold  = wr_evt_hold_i[b];
  end

  for (genvar p = 0; p < NFMA; p++) begin : g_fma
    assign fma_valid_o[p]        = fma_beat[p].valid;
    assign fma_phase_o[p]        = fma_beat[p].phase;
    assign fma_pass_a_o[p]       = fma_beat[p].pass_a;
    assign fma_pass_b_o[p]       = fma_beat[p].pass_b;
    assign fma_lc_o[p]           = fma_beat[p].lc;
    assign fma_rd_en_o[p]        = fma_beat[p].rd_en;
    assign fma_rd_slot_o[p]      = fma_beat[p].rd_slot;
    assign fma_rd_par_o[p]       = fma_beat[p].rd_par;
    assign fma_src_hold_o[p]     = fma_beat[p].src_hold;
    assign fma_half_o[p]         = fma_beat[p].half;
    assign fma_wr_o[p]           = fma_beat[p].wr;
    assign fma_wr_slot_o[p]      = fma_beat[p].wr_slot;
    assign fma_wr_par_o[p]       = fma_beat[p].wr_par;
    assign fma_tag_o[p]          = fma_beat[p].tag;
    assign fma_last_o[p]         = fma_beat[p].last;
    assign fma_funct_o[p]        = fma_beat[p].funct;
    assign fma_fmt_o[p]          = fma_beat[p].fmt;
    assign fma_widen_o[p]        = fma_beat[p].widen;
    assign fma_vscalar_o[p]      = fma_beat[p].vscalar;
    assign fma_rm_o[p]           = fma_beat[p].rm;
    assign fma_trap_en_o[p]      = fma_beat[p].trap_en;
    assign fma_scalar_o[p]       = fma_beat[p].scalar;
    assign fma_act16_o[p]        = fma_beat[p].act16;
    assign fma_elem_base_o[p]    = fma_beat[p].elem_base;
    assign fma_red_o[p]          = fma_beat[p].red;
    assign fma_nocnt_o[p]        = fma_beat[p].nocnt;
    assign fma_ldec_o[p]         = fma_beat[p].ldec;
    assign fma_beat[p].flt_valid = fma_flt_valid_i[p];
    assign fma_beat[p].flt_wr    = fma_flt_wr_i[p];
    assign fma_beat[p].flt_slot  = fma_flt_slot_i[p];
    assign fma_beat[p].flt_par   = fma_flt_par_i[p];
    assign fma_beat[p].flt_dist  = fma_flt_dist_i[p];
    assign fma_beat[p].flt_early = fma_flt_early_i[p];
    assign fma_beat[p].flt_half  = fma_flt_half_i[p];
    for (genvar k = 0; k < NRD; k++) begin : g_rd
      assign fma_rd_req_o[p][k]    = fma_rd[p*NRD+k].req;
      assign fma_rd_rslot_o[p][k]  = fma_rd[p*NRD+k].slot;
      assign fma_rd_tag_o[p][k]    = fma_rd[p*NRD+k].tag;
      assign fma_rd_orphan_o[p][k] = fma_rd[p*NRD+k].orphan;
      assign fma_rd[p*NRD+k].gnt   = 1'b1;
    end
  end

  ogv_issue #(
      .CFG(CFG)
  ) u_issue (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .uop_i           (uop),
      .alloc           (alloc),
      .ctl             (ctl),
      .flush_gate_i    (flush_gate_i),
      .ld_uop          (ld_uop),
      .st_uop          (st_uop),
      .div_uop         (div_uop),
      .misc_uop        (misc_uop),
      .fma_beat        (fma_beat),
      .fma_rd          (fma_rd),
      .sb_ld           (sb_ld),
      .sb_st           (sb_st),
      .sb_div          (sb_div),
      .sb_misc         (sb_misc),
      .wr_evt          (wr_evt),
      .vrf_init_busy_i (vrf_init_busy_i),
      .perf_stall_o    (perf_stall_o),
      .misc_pend_i     (misc_pend_i),
      .misc_pend_slot_i(misc_pend_slot_i),
      .misc_pend_par_i (misc_pend_par_i),
      .lc_armed_i      (lc_armed_i),
      .lc_take_o       (lc_take_o),
      .lc_diag_o       (lc_diag_o),
      .cg_wake_o       (cg_wake_o),
      .cg_fma_busy_o   (cg_fma_busy_o),
      .idle_o          (idle_o)
  );

endmodule
