// ogv_commit_syn: synthesis wrapper of the commit unit alone.
// Function : flat ports for every signal of ogv_commit's interfaces (the flow
//            cannot take interface ports at the top), so that the commit unit
//            with its completion queue and history buffer can be synthesized
//            and timed on its own (syn/run_synth.sh edge ogv_commit_syn).
//            Not part of the design file list.
// Latency  : none of its own (wires only).
// Handshake: those of ogv_commit.
module ogv_commit_syn #(
    parameter  ogv_pkg::cfg_t CFG  = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NCPL = CFG.nfma + 4,
    localparam int unsigned   NB   = CFG.nbank,
    localparam int unsigned   NL   = CFG.nlanes,
    localparam int unsigned   WW   = ogv_pkg::LANE_ECC_W,
    localparam int unsigned   NFL  = ogv_commit_pkg::nflush(CFG.nfma)
) (
    input  logic                                                       clk,
    input  logic                                                       rst_ni,
    input  logic                                                       alloc_valid_i,
    input  ogv_pkg::uop_t                                              alloc_uop_i,
    output logic                                                       alloc_ready_o,
    output ogv_pkg::tag_t                                              alloc_tag_o,
    input  logic                 [           NCPL-1:0]                 cpl_valid_i,
    input  ogv_pkg::cpl_t        [           NCPL-1:0]                 cpl_i,
    input  logic                                                       buserr_valid_i,
    input  ogv_pkg::buserr_t                                           buserr_err_i,
    output logic                                                       buserr_ready_o,
    output logic                                                       commit_valid_o,
    output ogv_pkg::tag_t                                              commit_tag_o,
    output logic                                                       flush_o,
    output logic                 [            NFL-1:0]                 flush_rep_o,
    output logic                                                       ctl_trapped_o,
    output logic                                                       vcfg_valid_o,
    output ogv_pkg::vcfg_t                                             vcfg_o,
    output logic                                                       cq_busy_o,
    output logic                                                       fof_valid_o,
    output logic                 [  ogv_pkg::VL_W-1:0]                 fof_vl_o,
    input  logic                                                       lsu_wr_idle_i,
    output logic                                                       rsp_tvalid_o,
    input  logic                                                       rsp_tready_i,
    output logic                 [              127:0]                 rsp_tdata_o,
    output logic                                                       rsp_tlast_o,
    output logic                 [ogv_pkg::MAX_CQ-1:0]                 hb_save_o,
    output logic                 [             NB-1:0]                 hb_rst_valid_o,
    output ogv_pkg::slot_t       [             NB-1:0]                 hb_rst_slot_o,
    output logic                 [             NB-1:0][NL-1:0][WW-1:0] hb_rst_word_o,
    output logic                 [             NB-1:0][NL-1:0]         hb_rst_mark_we_o,
    output logic                 [             NB-1:0][NL-1:0]         hb_rst_mark_o,
    input  logic                 [             NB-1:0][NL-1:0]         hb_rst_rep_i,
    input  logic                 [             NB-1:0]                 hb_push_valid_i,
    input  ogv_pkg::slot_t       [             NB-1:0]                 hb_push_slot_i,
    input  ogv_pkg::tag_t        [             NB-1:0]                 hb_push_tag_i,
    input  logic                 [             NB-1:0][NL-1:0][WW-1:0] hb_push_word_i,
    input  logic                 [             NB-1:0][NL-1:0]         hb_push_we_i,
    input  logic                 [             NB-1:0][NL-1:0]         hb_push_rep_i,
    output logic                                                       hb_ue_valid_o,
    output ogv_pkg::fault_info_t                                       hb_ue_info_o,
    input  logic                                                       wdog_i,
    output logic                                                       done_evt_o,
    output logic                                                       idle_o,
    output logic                                                       trapped_o,
    output logic                                                       perf_cmd_o,
    output logic                                                       hb_busy_o
);

  ogv_alloc_if alloc ();
  ogv_cpl_if cpl[NCPL] ();
  ogv_buserr_if buserr ();
  ogv_ctl_if ctl ();
  ogv_axis_if #(.DATA_W(128)) m_rsp ();
  ogv_hb_if #(.CFG(CFG)) hb ();
  ogv_fof_if fof ();
  ogv_fault_if hb_ue ();

  assign alloc.valid      = alloc_valid_i;
  assign alloc.uop        = alloc_uop_i;
  assign alloc_ready_o    = alloc.ready;
  assign alloc_tag_o      = alloc.tag;
  assign buserr.valid     = buserr_valid_i;
  assign buserr.err       = buserr_err_i;
  assign buserr_ready_o   = buserr.ready;
  assign commit_valid_o   = ctl.commit_valid;
  assign commit_tag_o     = ctl.commit_tag;
  assign flush_o          = ctl.flush;
  assign ctl_trapped_o    = ctl.trapped;
  assign vcfg_valid_o     = ctl.vcfg_valid;
  assign vcfg_o           = ctl.vcfg;
  assign cq_busy_o        = ctl.cq_busy;
  assign fof_valid_o      = fof.valid;
  assign fof_vl_o         = fof.vl;
  assign ctl.lsu_wr_idle  = lsu_wr_idle_i;
  assign rsp_tvalid_o     = m_rsp.tvalid;
  assign rsp_tdata_o      = m_rsp.tdata;
  assign rsp_tlast_o      = m_rsp.tlast;
  assign m_rsp.tready     = rsp_tready_i;
  assign hb_save_o        = hb.save;
  assign hb_rst_valid_o   = hb.rst_valid;
  assign hb_rst_slot_o    = hb.rst_slot;
  assign hb_rst_word_o    = hb.rst_word;
  assign hb_rst_mark_we_o = hb.rst_mark_we;
  assign hb_rst_mark_o    = hb.rst_mark;
  assign hb.rst_rep       = hb_rst_rep_i;
  assign hb.push_valid    = hb_push_valid_i;
  assign hb.push_slot     = hb_push_slot_i;
  assign hb.push_tag      = hb_push_tag_i;
  assign hb.push_word     = hb_push_word_i;
  assign hb.push_we       = hb_push_we_i;
  assign hb.push_rep      = hb_push_rep_i;
  assign hb_ue_valid_o    = hb_ue.valid;
  assign hb_ue_info_o     = hb_ue.info;

  for (genvar p = 0; p < NCPL; p++) begin : g_cpl
    assign cpl[p].valid = cpl_valid_i[p];
    assign cpl[p].cpl   = cpl_i[p];
  end

  ogv_commit #(
      .CFG(CFG)
  ) u_commit (
      .clk        (clk),
      // the gated clock is clk here: the gate sits outside the unit
      .clk_hb_i   (clk),
      .rst_ni     (rst_ni),
      .alloc      (alloc),
      .cpl        (cpl),
      .buserr     (buserr),
      .ctl        (ctl),
      .flush_rep_o(flush_rep_o),
      .fof        (fof),
      .m_rsp      (m_rsp),
      .hb         (hb),
      .hb_ue      (hb_ue),
      .wdog_i     (wdog_i),
      .done_evt_o (done_evt_o),
      .idle_o     (idle_o),
      .trapped_o  (trapped_o),
      .perf_cmd_o (perf_cmd_o),
      .hb_busy_o  (hb_busy_o)
  );

endmodule
