// ogv_misc_syn: synthesis wrapper of the misc and convert pipe alone.
// Function : flat ports for every signal of ogv_misc's interfaces (the flow
//            cannot take interface ports at the top), so that the pipe can be
//            synthesized and timed on its own (syn/run_synth.sh edge
//            ogv_misc_syn). Not part of the design file list.
// Latency  : none of its own (wires only).
// Handshake: those of ogv_misc.
module ogv_misc_syn #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NS  = ogv_pkg::nslot(CFG),
    localparam int unsigned   BW  = ogv_pkg::beat_w(CFG),
    localparam int unsigned   NL  = CFG.nlanes,
    localparam int unsigned   NC  = NL * ogv_misc_pkg::CVT_NCHK
) (
    input  logic                                  clk,
    input  logic                                  rst_ni,
    input  logic                                  uop_valid_i,
    input  ogv_pkg::uop_t                         uop_i,
    output logic                                  uop_ready_o,
    input  logic                    [NS-1:0][3:0] sb_written_i,
    input  logic                    [NS-1:0][3:0] sb_rd_idle_i,
    input  logic                    [NS-1:0][3:0] sb_wr_ok_i,
    output logic                                  sb_evt_valid_o,
    output ogv_pkg::slot_t                        sb_evt_slot_o,
    output ogv_pkg::gen_t                         sb_evt_par_o,
    output logic                                  rd_req_o,
    output ogv_pkg::slot_t                        rd_slot_o,
    output ogv_pkg::tag_t                         rd_tag_o,
    output logic                                  rd_orphan_o,
    input  logic                                  rd_gnt_i,
    input  logic                    [BW-1:0]      rd_rdata_i,
    input  logic                    [NL-1:0]      rd_ce_i,
    input  logic                    [NL-1:0]      rd_ue_i,
    output logic                                  wr_req_o,
    output ogv_pkg::slot_t                        wr_slot_o,
    output logic                                  wr_par_o,
    output ogv_pkg::tag_t                         wr_tag_o,
    output logic                    [BW-1:0]      wr_wdata_o,
    output logic                    [NL-1:0]      wr_lane_we_o,
    input  logic                                  wr_gnt_i,
    output logic                                  cpl_valid_o,
    output ogv_pkg::cpl_t                         cpl_o,
    input  logic                                  flush_i,
    output logic                                  fwd_pend_o,
    output ogv_pkg::slot_t                        fwd_pend_slot_o,
    output ogv_pkg::gen_t                         fwd_pend_par_o,
    output logic                                  fwd_valid_o,
    output ogv_pkg::slot_t                        fwd_slot_o,
    output ogv_pkg::gen_t                         fwd_par_o,
    output logic                    [BW-1:0]      fwd_data_o,
    output logic                    [NC-1:0]      res_valid_o,
    output ogv_pkg::fault_info_t    [NC-1:0]      res_info_o,
    input  ogv_safety_pkg::inject_t               inject_i,
    output logic                                  idle_o
);

  ogv_uop_if uop ();
  ogv_sb_if #(.CFG(CFG)) sb ();
  ogv_vrf_rd_if #(.CFG(CFG)) rd ();
  ogv_vrf_wr_if #(.CFG(CFG)) wr ();
  ogv_cpl_if cpl ();
  ogv_ctl_if ctl ();
  ogv_fwd_if #(
      .CFG  (CFG),
      .PAR_W(ogv_pkg::GEN_W)
  ) fwd ();
  ogv_fault_if res_fault[NC] ();

  for (genvar c = 0; c < NC; c++) begin : g_res
    assign res_valid_o[c] = res_fault[c].valid;
    assign res_info_o[c]  = res_fault[c].info;
  end

  assign fwd_valid_o      = fwd.valid;
  assign fwd_slot_o       = fwd.slot;
  assign fwd_par_o        = fwd.par;
  assign fwd_data_o       = fwd.data;

  assign uop.valid        = uop_valid_i;
  assign uop.uop          = uop_i;
  assign uop_ready_o      = uop.ready;
  assign sb.written       = sb_written_i;
  assign sb.rd_idle       = sb_rd_idle_i;
  assign sb.wr_ok         = sb_wr_ok_i;
  assign sb_evt_valid_o   = sb.evt_valid;
  assign sb_evt_slot_o    = sb.evt_slot;
  assign sb_evt_par_o     = sb.evt_par;
  assign rd_req_o         = rd.req;
  assign rd_slot_o        = rd.slot;
  assign rd_tag_o         = rd.tag;
  assign rd_orphan_o      = rd.orphan;
  assign rd.gnt           = rd_gnt_i;
  assign rd.rdata         = rd_rdata_i;
  assign rd.ce            = rd_ce_i;
  assign rd.ue            = rd_ue_i;
  assign wr_req_o         = wr.req;
  assign wr_slot_o        = wr.slot;
  assign wr_par_o         = wr.par;
  assign wr_tag_o         = wr.tag;
  assign wr_wdata_o       = wr.wdata;
  assign wr_lane_we_o     = wr.lane_we;
  assign wr.gnt           = wr_gnt_i;
  assign cpl_valid_o      = cpl.valid;
  assign cpl_o            = cpl.cpl;
  assign ctl.flush        = flush_i;
  assign ctl.commit_valid = 1'b0;
  assign ctl.commit_tag   = '0;
  assign ctl.trapped      = 1'b0;
  assign ctl.vcfg_valid   = 1'b0;
  assign ctl.vcfg         = '0;
  assign ctl.cq_busy      = 1'b0;
  assign ctl.lsu_wr_idle  = 1'b0;

  ogv_misc #(
      .CFG(CFG)
  ) u_misc (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .uop_i          (uop),
      .sb             (sb),
      .rd             (rd),
      .wr             (wr),
      .fwd_pend_o     (fwd_pend_o),
      .fwd_pend_slot_o(fwd_pend_slot_o),
      .fwd_pend_par_o (fwd_pend_par_o),
      .fwd            (fwd),
      .cpl            (cpl),
      .ctl            (ctl),
      .res_fault      (res_fault),
      .inject_i       (inject_i),
      .idle_o         (idle_o)
  );

endmodule
