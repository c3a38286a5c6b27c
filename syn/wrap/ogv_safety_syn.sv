// ogv_safety_syn: synthesis wrapper of the safety manager alone.
// Function : flat ports for every signal of ogv_safety's interfaces (the
//            flow cannot take interface ports at the top), with the residue
//            port count of ogv_top (every FMA lane checker, the divide unit,
//            every converter checker), so that the fault collection,
//            syndrome, counters, first error, fault level and lane-compare
//            state can be synthesized and timed on their own
//            (syn/run_synth.sh edge ogv_safety_syn). Not part of the design
//            file list.
// Latency  : none of its own (wires only).
// Handshake: those of ogv_safety.
module ogv_safety_syn #(
    parameter ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NRES = CFG.nfma * CFG.nlanes * ogv_pkg::FMA_NCHK_LANE + 1
                                     + CFG.nlanes * ogv_misc_pkg::CVT_NCHK,
    localparam int unsigned NS = ogv_pkg::NFSRC,
    localparam int unsigned CW = ogv_safety_pkg::CNT_W
) (
    input  logic                                                                 clk,
    input  logic                                                                 rst_ni,
    // fault reports
    input  logic                       [                       NRES-1:0]         res_valid_i,
    input  ogv_pkg::fault_info_t       [                       NRES-1:0]         res_info_i,
    input  logic                                                                 ecc_ce_valid_i,
    input  ogv_pkg::fault_info_t                                                 ecc_ce_info_i,
    input  logic                                                                 ecc_ue_valid_i,
    input  ogv_pkg::fault_info_t                                                 ecc_ue_info_i,
    input  logic                                                                 wdog_valid_i,
    input  ogv_pkg::fault_info_t                                                 wdog_info_i,
    input  logic                                                                 axi_tmo_valid_i,
    input  ogv_pkg::fault_info_t                                                 axi_tmo_info_i,
    input  logic                                                                 lane_cmp_valid_i,
    input  ogv_pkg::fault_info_t                                                 lane_cmp_info_i,
    // register block
    input  logic                                                                 synd_clr_i,
    input  logic                       [                         NS-1:0]         synd_clr_mask_i,
    input  logic                                                                 cnt_clr_i,
    input  logic                       [                            2:0]         cnt_clr_idx_i,
    input  logic                                                                 rcnt_clr_i,
    input  logic                       [                            3:0]         rcnt_clr_idx_i,
    input  logic                                                                 inj_wr_i,
    input  ogv_safety_pkg::inject_t                                              inj_i,
    input  logic                                                                 lc_arm_i,
    input  logic                                                                 lc_cnt_clr_i,
    output logic                       [                         NS-1:0]         synd_o,
    output ogv_safety_pkg::first_err_t                                           first_o,
    output ogv_pkg::fault_level_e                                                level_o,
    output logic                       [                         NS-1:0][CW-1:0] cnt_o,
    output logic                       [             ogv_pkg::NRBLK-1:0][CW-1:0] rcnt_o,
    output logic                                                                 irq_req_o,
    output logic                       [ogv_safety_pkg::LC_STATUS_W-1:0]         lc_status_o,
    output logic                       [  ogv_safety_pkg::LC_PCNT_W-1:0]         lc_passcnt_o,
    output ogv_safety_pkg::lc_last_t                                             lc_last_o,
    // lane-compare diagnostic
    output logic                                                                 lc_armed_o,
    input  logic                                                                 lc_take_i,
    input  logic                                                                 lc_diag_i,
    input  logic                                                                 lc_end_i,
    input  ogv_safety_pkg::lc_res_t                                              lc_res_i,
    input  logic                                                                 lc_flush_i,
    // injection and fault level
    output ogv_safety_pkg::inject_t                                              inject_o,
    output ogv_pkg::fault_level_e                                                fault_level_o
);

  ogv_fault_if residue[NRES] ();
  ogv_fault_if ecc_ce ();
  ogv_fault_if ecc_ue ();
  ogv_fault_if wdog ();
  ogv_fault_if axi_tmo ();
  ogv_fault_if lane_cmp ();
  ogv_safety_regs_if regs ();

  for (genvar r = 0; r < NRES; r++) begin : g_res
    assign residue[r].valid = res_valid_i[r];
    assign residue[r].info  = res_info_i[r];
  end

  assign ecc_ce.valid       = ecc_ce_valid_i;
  assign ecc_ce.info        = ecc_ce_info_i;
  assign ecc_ue.valid       = ecc_ue_valid_i;
  assign ecc_ue.info        = ecc_ue_info_i;
  assign wdog.valid         = wdog_valid_i;
  assign wdog.info          = wdog_info_i;
  assign axi_tmo.valid      = axi_tmo_valid_i;
  assign axi_tmo.info       = axi_tmo_info_i;
  assign lane_cmp.valid     = lane_cmp_valid_i;
  assign lane_cmp.info      = lane_cmp_info_i;

  assign regs.synd_clr      = synd_clr_i;
  assign regs.synd_clr_mask = synd_clr_mask_i;
  assign regs.cnt_clr       = cnt_clr_i;
  assign regs.cnt_clr_idx   = cnt_clr_idx_i;
  assign regs.rcnt_clr      = rcnt_clr_i;
  assign regs.rcnt_clr_idx  = rcnt_clr_idx_i;
  assign regs.inj_wr        = inj_wr_i;
  assign regs.inj           = inj_i;
  assign regs.lc_arm        = lc_arm_i;
  assign regs.lc_cnt_clr    = lc_cnt_clr_i;
  assign synd_o             = regs.synd;
  assign first_o            = regs.first;
  assign level_o            = regs.level;
  assign cnt_o              = regs.cnt;
  assign rcnt_o             = regs.rcnt;
  assign irq_req_o          = regs.irq_req;
  assign lc_status_o        = regs.lc_status;
  assign lc_passcnt_o       = regs.lc_passcnt;
  assign lc_last_o          = regs.lc_last;

  ogv_safety #(
      .CFG (CFG),
      .NRES(NRES)
  ) u_safety (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .residue      (residue),
      .ecc_ce       (ecc_ce),
      .ecc_ue       (ecc_ue),
      .wdog         (wdog),
      .axi_tmo      (axi_tmo),
      .lane_cmp     (lane_cmp),
      .regs         (regs),
      .lc_armed_o   (lc_armed_o),
      .lc_take_i    (lc_take_i),
      .lc_diag_i    (lc_diag_i),
      .lc_end_i     (lc_end_i),
      .lc_res_i     (lc_res_i),
      .lc_flush_i   (lc_flush_i),
      .inject_o     (inject_o),
      .fault_level_o(fault_level_o)
  );

endmodule
