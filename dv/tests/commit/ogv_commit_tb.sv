// ogv_commit_tb: test harness of the commit unit with flat ports (the commit
//            and commit_hb suites).
// Function : instantiates ogv_commit on the configuration CONFIG and exposes
//            every interface, the watchdog input and the status outputs as
//            plain ports; uop, cpl_t, buserr_t, vcfg_t and fault_info_t
//            travel as packed ogv_pkg records, the completion ports
//            concatenated (port p at bits p x CPL_W), the history-buffer
//            ports per bank concatenated (bank b at b x width; push_we,
//            push_rep, rst_mark_we, rst_mark and rst_rep one bit per lane
//            word, bank b at b x NLANES).
// Latency  : none (wires).
// Handshake: those of ogv_commit.
module ogv_commit_tb #(
    parameter  int unsigned   CONFIG = ogv_pkg::CONFIG_EDGE,
    localparam ogv_pkg::cfg_t CFG    = ogv_pkg::cfg_select(CONFIG),
    localparam int unsigned   NCPL   = CFG.nfma + 4,
    localparam int unsigned   CPL_W  = $bits(ogv_pkg::cpl_t),
    localparam int unsigned   NB     = CFG.nbank,
    localparam int unsigned   SW     = $bits(ogv_pkg::slot_t),
    localparam int unsigned   TW     = $bits(ogv_pkg::tag_t),
    localparam int unsigned   NL     = CFG.nlanes,
    localparam int unsigned   HW     = NL * ogv_pkg::LANE_ECC_W
) (
    // clock and reset
    input  logic                                    clk,
    input  logic                                    rst_ni,
    // allocation
    input  logic                                    alloc_valid,
    output logic                                    alloc_ready,
    output logic [       $bits(ogv_pkg::tag_t)-1:0] alloc_tag,
    input  logic [       $bits(ogv_pkg::uop_t)-1:0] alloc_uop,
    // completion reports
    input  logic [                        NCPL-1:0] cpl_valid,
    input  logic [                  NCPL*CPL_W-1:0] cpl_data,
    // bus errors
    input  logic                                    buserr_valid,
    output logic                                    buserr_ready,
    input  logic [    $bits(ogv_pkg::buserr_t)-1:0] buserr_err,
    // commit broadcast
    output logic                                    ctl_commit_valid,
    output logic [       $bits(ogv_pkg::tag_t)-1:0] ctl_commit_tag,
    output logic                                    ctl_flush,
    output logic                                    ctl_trapped,
    output logic                                    ctl_vcfg_valid,
    output logic [      $bits(ogv_pkg::vcfg_t)-1:0] ctl_vcfg,
    output logic                                    ctl_cq_busy,
    input  logic                                    lsu_wr_idle,
    // responses
    output logic                                    m_rsp_tvalid,
    input  logic                                    m_rsp_tready,
    output logic [                           127:0] m_rsp_tdata,
    output logic                                    m_rsp_tlast,
    // history buffer (the writeback network's side)
    output logic [             ogv_pkg::MAX_CQ-1:0] hb_save,
    input  logic [                          NB-1:0] hb_push_valid,
    input  logic [                       NB*SW-1:0] hb_push_slot,
    input  logic [                       NB*TW-1:0] hb_push_tag,
    input  logic [                       NB*HW-1:0] hb_push_word,
    input  logic [                       NB*NL-1:0] hb_push_we,
    input  logic [                       NB*NL-1:0] hb_push_rep,
    output logic [                          NB-1:0] hb_rst_valid,
    output logic [                       NB*SW-1:0] hb_rst_slot,
    output logic [                       NB*HW-1:0] hb_rst_word,
    output logic [                       NB*NL-1:0] hb_rst_mark_we,
    output logic [                       NB*NL-1:0] hb_rst_mark,
    input  logic [                       NB*NL-1:0] hb_rst_rep,
    output logic                                    hb_ue_valid,
    output logic [$bits(ogv_pkg::fault_info_t)-1:0] hb_ue_info,
    // watchdog expiry (pulse)
    input  logic                                    wdog,
    // status
    output logic                                    done_evt,
    output logic                                    idle,
    output logic                                    trapped,
    output logic                                    perf_cmd
);

  ogv_alloc_if alloc ();
  ogv_cpl_if cpl_ch[NCPL] ();
  ogv_buserr_if buserr ();
  ogv_ctl_if ctl ();
  ogv_fof_if fof ();
  ogv_axis_if #(.DATA_W(128)) m_rsp ();
  ogv_hb_if #(.CFG(CFG)) hb ();
  ogv_fault_if hb_ue ();
  // per-unit flush copies (ogv_commit_chk checks each against ctl.flush)
  logic [ogv_commit_pkg::nflush(CFG.nfma)-1:0] flush_rep;

  assign alloc.valid      = alloc_valid;
  assign alloc.uop        = alloc_uop;
  assign alloc_ready      = alloc.ready;
  assign alloc_tag        = alloc.tag;
  assign buserr.valid     = buserr_valid;
  assign buserr.err       = buserr_err;
  assign buserr_ready     = buserr.ready;
  assign ctl_commit_valid = ctl.commit_valid;
  assign ctl_commit_tag   = ctl.commit_tag;
  assign ctl_flush        = ctl.flush;
  assign ctl_trapped      = ctl.trapped;
  assign ctl_vcfg_valid   = ctl.vcfg_valid;
  assign ctl_vcfg         = ctl.vcfg;
  assign ctl_cq_busy      = ctl.cq_busy;
  assign ctl.lsu_wr_idle  = lsu_wr_idle;
  assign m_rsp_tvalid     = m_rsp.tvalid;
  assign m_rsp_tdata      = m_rsp.tdata;
  assign m_rsp_tlast      = m_rsp.tlast;
  assign m_rsp.tready     = m_rsp_tready;

  assign hb_save          = hb.save;
  assign hb_ue_valid      = hb_ue.valid;
  assign hb_ue_info       = hb_ue.info;

  for (genvar b = 0; b < NB; b++) begin : g_hb
    assign hb.push_valid[b]         = hb_push_valid[b];
    assign hb.push_slot[b]          = hb_push_slot[b*SW+:SW];
    assign hb.push_tag[b]           = hb_push_tag[b*TW+:TW];
    assign hb.push_word[b]          = hb_push_word[b*HW+:HW];
    assign hb.push_we[b]            = hb_push_we[b*NL+:NL];
    assign hb.push_rep[b]           = hb_push_rep[b*NL+:NL];
    assign hb.rst_rep[b]            = hb_rst_rep[b*NL+:NL];
    assign hb_rst_valid[b]          = hb.rst_valid[b];
    assign hb_rst_slot[b*SW+:SW]    = hb.rst_slot[b];
    assign hb_rst_word[b*HW+:HW]    = hb.rst_word[b];
    assign hb_rst_mark_we[b*NL+:NL] = hb.rst_mark_we[b];
    assign hb_rst_mark[b*NL+:NL]    = hb.rst_mark[b];
  end

  for (genvar p = 0; p < NCPL; p++) begin : g_cpl
    assign cpl_ch[p].valid = cpl_valid[p];
    assign cpl_ch[p].cpl   = cpl_data[p*CPL_W+:CPL_W];
  end

  ogv_commit #(
      .CFG(CFG)
  ) u_dut (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .clk_hb_i   (clk),
      .alloc      (alloc),
      .cpl        (cpl_ch),
      .buserr     (buserr),
      .ctl        (ctl),
      .flush_rep_o(flush_rep),
      .fof        (fof),
      .m_rsp      (m_rsp),
      .hb         (hb),
      .hb_ue      (hb_ue),
      .wdog_i     (wdog),
      .done_evt_o (done_evt),
      .idle_o     (idle),
      .trapped_o  (trapped),
      .perf_cmd_o (perf_cmd),
      .hb_busy_o  ()
  );

endmodule
