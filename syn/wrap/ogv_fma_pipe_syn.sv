// ogv_fma_pipe_syn: synthesis wrapper of one FMA pipe alone.
// Function : flat ports for every signal of ogv_fma_pipe's interfaces (the
//            flow cannot take interface ports at the top), so that the pipe
//            (operand stage, widening converter, lanes, lane compare, result
//            and completion logic) can be synthesized and timed on its own
//            (syn/run_synth.sh edge ogv_fma_pipe_syn). The pipe's own early
//            and final buses are looped back into its forwarding inputs, as
//            in ogv_top; the other pipe's buses and the misc bus are ports.
//            Needs two FMA pipes (CFG.nfma == 2). Not in the design file list.
// Latency  : none of its own (wires only).
// Handshake: those of ogv_fma_pipe; the VRF write grant tied high (the
//            pipe's write is always granted).
module ogv_fma_pipe_syn #(
    parameter  ogv_pkg::cfg_t CFG  = ogv_pkg::CFG_EDGE,
    parameter  int unsigned   PIPE = 0,
    localparam int unsigned   NFMA = CFG.nfma,
    localparam int unsigned   NL   = CFG.nlanes,
    localparam int unsigned   BW   = ogv_pkg::beat_w(CFG),
    localparam int unsigned   NCHK = NL * ogv_pkg::FMA_NCHK_LANE,
    localparam int unsigned   NRD  = ogv_issue_pkg::NRD,
    localparam int unsigned   NST  = ogv_issue_pkg::FMA_NST,
    localparam int unsigned   DW   = ogv_issue_pkg::DIST_W,
    localparam int unsigned   RW   = $bits(ogv_fma_red_pkg::red_step_t),
    localparam int unsigned   OTH  = 1 - PIPE                             // the other pipe
) (
    input  logic                                                       clk,
    input  logic                                                       rst_ni,
    // step launch from the sequencer, in-flight view back
    input  logic                                                       beat_valid_i,
    input  logic                                                       beat_phase_i,
    input  logic                                                       beat_pass_a_i,
    input  logic                                                       beat_pass_b_i,
    input  logic                                                       beat_lc_i,
    input  logic                    [                 NRD-1:0]         beat_rd_en_i,
    input  ogv_pkg::slot_t          [                 NRD-1:0]         beat_rd_slot_i,
    input  ogv_pkg::gen_t           [                 NRD-1:0]         beat_rd_par_i,
    input  logic                                                       beat_src_hold_i,
    input  logic                                                       beat_half_i,
    input  logic                                                       beat_wr_i,
    input  ogv_pkg::slot_t                                             beat_wr_slot_i,
    input  logic                                                       beat_wr_par_i,
    input  ogv_pkg::tag_t                                              beat_tag_i,
    input  logic                                                       beat_last_i,
    input  logic                    [ogv_pkg::CMD_FUNCT_W-1:0]         beat_funct_i,
    input  ogv_pkg::fp_fmt_e                                           beat_fmt_i,
    input  logic                                                       beat_widen_i,
    input  logic                                                       beat_vscalar_i,
    input  ogv_pkg::rm_e                                               beat_rm_i,
    input  ogv_pkg::flags_t                                            beat_trap_en_i,
    input  logic                    [     ogv_pkg::LANE_W-1:0]         beat_scalar_i,
    input  logic                    [                4*NL-1:0]         beat_act16_i,
    input  logic                    [ ogv_pkg::ELEM_IDX_W-1:0]         beat_elem_base_i,
    input  logic                    [                  RW-1:0]         beat_red_i,
    input  logic                                                       beat_nocnt_i,
    input  logic                                                       beat_ldec_i,
    output logic                    [                 NST-1:0]         flt_valid_o,
    output logic                    [                 NST-1:0]         flt_wr_o,
    output ogv_pkg::slot_t          [                 NST-1:0]         flt_slot_o,
    output logic                    [                 NST-1:0]         flt_par_o,
    output logic                    [                 NST-1:0][DW-1:0] flt_dist_o,
    output logic                    [                 NST-1:0]         flt_early_o,
    output logic                    [                 NST-1:0]         flt_half_o,
    // VRF read data: 0 vs1, 1 vs2, 2 vd (requests: the issue unit)
    input  logic                    [                 NRD-1:0][BW-1:0] rd_rdata_i,
    input  logic                    [                 NRD-1:0][NL-1:0] rd_ue_i,
    // writeback
    output logic                                                       wr_req_o,
    output ogv_pkg::slot_t                                             wr_slot_o,
    output logic                                                       wr_par_o,
    output ogv_pkg::tag_t                                              wr_tag_o,
    output logic                    [                  BW-1:0]         wr_wdata_o,
    output logic                    [                  NL-1:0]         wr_lane_we_o,
    // this pipe's result buses
    output logic                                                       early_valid_o,
    output ogv_pkg::slot_t                                             early_slot_o,
    output logic                                                       early_par_o,
    output logic                    [                  BW-1:0]         early_data_o,
    output logic                    [                  NL-1:0]         early_lane_we_o,
    output logic                                                       final_valid_o,
    output ogv_pkg::slot_t                                             final_slot_o,
    output logic                                                       final_par_o,
    output logic                    [                  BW-1:0]         final_data_o,
    output logic                    [                  NL-1:0]         final_lane_we_o,
    // the other pipe's result buses and the misc pipe's bus
    input  logic                                                       oth_early_valid_i,
    input  ogv_pkg::slot_t                                             oth_early_slot_i,
    input  logic                                                       oth_early_par_i,
    input  logic                    [                  BW-1:0]         oth_early_data_i,
    input  logic                    [                  NL-1:0]         oth_early_lane_we_i,
    input  logic                                                       oth_final_valid_i,
    input  ogv_pkg::slot_t                                             oth_final_slot_i,
    input  logic                                                       oth_final_par_i,
    input  logic                    [                  BW-1:0]         oth_final_data_i,
    input  logic                    [                  NL-1:0]         oth_final_lane_we_i,
    input  logic                                                       misc_valid_i,
    input  ogv_pkg::slot_t                                             misc_slot_i,
    input  ogv_pkg::gen_t                                              misc_par_i,
    input  logic                    [                  BW-1:0]         misc_data_i,
    input  logic                    [                  NL-1:0]         misc_lane_we_i,
    // completion report and flush
    output logic                                                       cpl_valid_o,
    output ogv_pkg::cpl_t                                              cpl_o,
    input  logic                                                       flush_i,
    // residue checkers, injection, lane compare, performance event
    output logic                    [                NCHK-1:0]         res_valid_o,
    output ogv_pkg::fault_info_t    [                NCHK-1:0]         res_info_o,
    input  ogv_safety_pkg::inject_t                                    inject_i,
    output logic                                                       lc_valid_o,
    output ogv_pkg::fault_info_t                                       lc_info_o,
    output logic                                                       lc_end_o,
    output ogv_safety_pkg::lc_res_t                                    lc_res_o,
    output logic                                                       perf_beat_o
);

  if (NFMA != 2 || PIPE > 1) begin : g_chk
    $fatal(1, "ogv_fma_pipe_syn: needs two FMA pipes and PIPE 0 or 1");
  end

  ogv_fma_beat_if #(.CFG(CFG)) beat ();
  ogv_vrf_rd_if #(.CFG(CFG)) rd[NRD] ();
  ogv_vrf_wr_if #(.CFG(CFG)) wr ();
  ogv_fwd_if #(.CFG(CFG)) fwd_early[NFMA] ();
  ogv_fwd_if #(.CFG(CFG)) fwd_final[NFMA] ();
  ogv_fwd_if #(
      .CFG  (CFG),
      .PAR_W(ogv_pkg::GEN_W)
  ) fwd_misc ();
  ogv_cpl_if cpl_rpt ();
  ogv_ctl_if ctl ();
  ogv_fault_if res_fault[NCHK] ();
  ogv_fault_if lc_fault ();

  assign beat.valid     = beat_valid_i;
  assign beat.phase     = beat_phase_i;
  assign beat.pass_a    = beat_pass_a_i;
  assign beat.pass_b    = beat_pass_b_i;
  assign beat.lc        = beat_lc_i;
  assign beat.rd_en     = beat_rd_en_i;
  assign beat.rd_slot   = beat_rd_slot_i;
  assign beat.rd_par    = beat_rd_par_i;
  assign beat.src_hold  = beat_src_hold_i;
  assign beat.half      = beat_half_i;
  assign beat.wr        = beat_wr_i;
  assign beat.wr_slot   = beat_wr_slot_i;
  assign beat.wr_par    = beat_wr_par_i;
  assign beat.tag       = beat_tag_i;
  assign beat.last      = beat_last_i;
  assign beat.funct     = beat_funct_i;
  assign beat.fmt       = beat_fmt_i;
  assign beat.widen     = beat_widen_i;
  assign beat.vscalar   = beat_vscalar_i;
  assign beat.rm        = beat_rm_i;
  assign beat.trap_en   = beat_trap_en_i;
  assign beat.scalar    = beat_scalar_i;
  assign beat.act16     = beat_act16_i;
  assign beat.elem_base = beat_elem_base_i;
  assign beat.red       = beat_red_i;
  assign beat.nocnt     = beat_nocnt_i;
  assign beat.ldec      = beat_ldec_i;
  assign flt_valid_o    = beat.flt_valid;
  assign flt_wr_o       = beat.flt_wr;
  assign flt_slot_o     = beat.flt_slot;
  assign flt_par_o      = beat.flt_par;
  assign flt_dist_o     = beat.flt_dist;
  assign flt_early_o    = beat.flt_early;
  assign flt_half_o     = beat.flt_half;

  for (genvar k = 0; k < NRD; k++) begin : g_rd
    assign rd[k].rdata = rd_rdata_i[k];
    assign rd[k].ce    = '0;
    assign rd[k].ue    = rd_ue_i[k];
  end

  assign wr_req_o               = wr.req;
  assign wr_slot_o              = wr.slot;
  assign wr_par_o               = wr.par;
  assign wr_tag_o               = wr.tag;
  assign wr_wdata_o             = wr.wdata;
  assign wr_lane_we_o           = wr.lane_we;
  assign wr.gnt                 = 1'b1;

  // This pipe's buses drive its own forwarding inputs (entry PIPE) and the
  // outputs; entry OTH comes from the ports.
  assign early_valid_o          = fwd_early[PIPE].valid;
  assign early_slot_o           = fwd_early[PIPE].slot;
  assign early_par_o            = fwd_early[PIPE].par;
  assign early_data_o           = fwd_early[PIPE].data;
  assign early_lane_we_o        = fwd_early[PIPE].lane_we;
  assign final_valid_o          = fwd_final[PIPE].valid;
  assign final_slot_o           = fwd_final[PIPE].slot;
  assign final_par_o            = fwd_final[PIPE].par;
  assign final_data_o           = fwd_final[PIPE].data;
  assign final_lane_we_o        = fwd_final[PIPE].lane_we;
  assign fwd_early[OTH].valid   = oth_early_valid_i;
  assign fwd_early[OTH].slot    = oth_early_slot_i;
  assign fwd_early[OTH].par     = oth_early_par_i;
  assign fwd_early[OTH].data    = oth_early_data_i;
  assign fwd_early[OTH].lane_we = oth_early_lane_we_i;
  assign fwd_final[OTH].valid   = oth_final_valid_i;
  assign fwd_final[OTH].slot    = oth_final_slot_i;
  assign fwd_final[OTH].par     = oth_final_par_i;
  assign fwd_final[OTH].data    = oth_final_data_i;
  assign fwd_final[OTH].lane_we = oth_final_lane_we_i;
  assign fwd_misc.valid         = misc_valid_i;
  assign fwd_misc.slot          = misc_slot_i;
  assign fwd_misc.par           = misc_par_i;
  assign fwd_misc.data          = misc_data_i;
  assign fwd_misc.lane_we       = misc_lane_we_i;

  assign cpl_valid_o            = cpl_rpt.valid;
  assign cpl_o                  = cpl_rpt.cpl;
  assign ctl.flush              = flush_i;
  assign ctl.commit_valid       = 1'b0;
  assign ctl.commit_tag         = '0;
  assign ctl.trapped            = 1'b0;
  assign ctl.vcfg_valid         = 1'b0;
  assign ctl.vcfg               = '0;
  assign ctl.cq_busy            = 1'b0;
  assign ctl.lsu_wr_idle        = 1'b0;

  for (genvar c = 0; c < NCHK; c++) begin : g_res
    assign res_valid_o[c] = res_fault[c].valid;
    assign res_info_o[c]  = res_fault[c].info;
  end

  assign lc_valid_o = lc_fault.valid;
  assign lc_info_o  = lc_fault.info;

  ogv_fma_pipe #(
      .CFG (CFG),
      .PIPE(PIPE)
  ) u_fma_pipe (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .beat        (beat),
      .rd          (rd),
      .wr          (wr),
      .fwd_early   (fwd_early[PIPE]),
      .fwd_final   (fwd_final[PIPE]),
      .fwd_in_early(fwd_early),
      .fwd_in_final(fwd_final),
      .fwd_in_misc (fwd_misc),
      .cpl         (cpl_rpt),
      .ctl         (ctl),
      .res_fault   (res_fault),
      .inject_i    (inject_i),
      .lc_fault    (lc_fault),
      .lc_end_o    (lc_end_o),
      .lc_res_o    (lc_res_o),
      .perf_beat_o (perf_beat_o)
  );

endmodule
