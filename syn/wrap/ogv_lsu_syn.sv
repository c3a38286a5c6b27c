// ogv_lsu_syn: synthesis wrapper of the load-store unit alone.
// Function : flat ports for every signal of ogv_lsu's interfaces (the flow
//            cannot take interface ports at the top), so that the whole
//            load-store unit (load control and data path with the landing
//            buffer, index readers, store control with the store-data
//            forwarding, store AXI side, MPU checks) can be synthesized and
//            timed on its own (syn/run_synth.sh edge ogv_lsu_syn). Not part
//            of the design file list.
// Latency  : none of its own (wires only).
// Handshake: those of ogv_lsu.
module ogv_lsu_syn #(
    parameter  ogv_pkg::cfg_t CFG  = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NS   = ogv_pkg::nslot(CFG),
    localparam int unsigned   NG   = ogv_pkg::NGEN,
    localparam int unsigned   NFMA = CFG.nfma,
    localparam int unsigned   NL   = CFG.nlanes,
    localparam int unsigned   NMPU = CFG.nmpu,
    localparam int unsigned   BW   = ogv_pkg::beat_w(CFG),
    localparam int unsigned   DW   = ogv_pkg::axi_data_w(CFG),
    localparam int unsigned   SW   = ogv_pkg::axi_strb_w(CFG),
    localparam int unsigned   AW   = ogv_pkg::AXI_ADDR_W,
    localparam int unsigned   IW   = ogv_pkg::AXI_ID_W
) (
    input  logic                                    clk,
    input  logic                                    rst_ni,
    // instruction queues (issue)
    input  logic                                    ld_uop_valid_i,
    input  ogv_pkg::uop_t                           ld_uop_i,
    output logic                                    ld_uop_ready_o,
    input  logic                                    st_uop_valid_i,
    input  ogv_pkg::uop_t                           st_uop_i,
    output logic                                    st_uop_ready_o,
    // scoreboard views and read events
    input  logic                 [  NS-1:0][NG-1:0] sb_ld_written_i,
    input  logic                 [  NS-1:0][NG-1:0] sb_ld_rd_idle_i,
    input  logic                 [  NS-1:0][NG-1:0] sb_ld_wr_ok_i,
    output logic                                    sb_ld_evt_valid_o,
    output ogv_pkg::slot_t                          sb_ld_evt_slot_o,
    output ogv_pkg::gen_t                           sb_ld_evt_par_o,
    input  logic                 [  NS-1:0][NG-1:0] sb_st_written_i,
    input  logic                 [  NS-1:0][NG-1:0] sb_st_rd_idle_i,
    input  logic                 [  NS-1:0][NG-1:0] sb_st_wr_ok_i,
    output logic                                    sb_st_evt_valid_o,
    output ogv_pkg::slot_t                          sb_st_evt_slot_o,
    output ogv_pkg::gen_t                           sb_st_evt_par_o,
    // VRF shared read ports: store data, load old value and index
    output logic                                    st_rd_req_o,
    output ogv_pkg::slot_t                          st_rd_slot_o,
    output ogv_pkg::tag_t                           st_rd_tag_o,
    output logic                                    st_rd_orphan_o,
    input  logic                                    st_rd_gnt_i,
    input  logic                 [  BW-1:0]         st_rd_rdata_i,
    input  logic                 [  NL-1:0]         st_rd_ce_i,
    input  logic                 [  NL-1:0]         st_rd_ue_i,
    output logic                                    ld_rd_req_o,
    output ogv_pkg::slot_t                          ld_rd_slot_o,
    output ogv_pkg::tag_t                           ld_rd_tag_o,
    output logic                                    ld_rd_orphan_o,
    input  logic                                    ld_rd_gnt_i,
    input  logic                 [  BW-1:0]         ld_rd_rdata_i,
    input  logic                 [  NL-1:0]         ld_rd_ce_i,
    input  logic                 [  NL-1:0]         ld_rd_ue_i,
    // VRF write (load data)
    output logic                                    ld_wr_req_o,
    output ogv_pkg::slot_t                          ld_wr_slot_o,
    output logic                                    ld_wr_par_o,
    output ogv_pkg::tag_t                           ld_wr_tag_o,
    output logic                 [  BW-1:0]         ld_wr_wdata_o,
    output logic                 [  NL-1:0]         ld_wr_lane_we_o,
    input  logic                                    ld_wr_gnt_i,
    // result buses: FMA early and final (one entry per pipe), misc
    input  logic                 [NFMA-1:0]         fwd_early_valid_i,
    input  ogv_pkg::slot_t       [NFMA-1:0]         fwd_early_slot_i,
    input  logic                 [NFMA-1:0]         fwd_early_par_i,
    input  logic                 [NFMA-1:0][BW-1:0] fwd_early_data_i,
    input  logic                 [NFMA-1:0][NL-1:0] fwd_early_lane_we_i,
    input  logic                 [NFMA-1:0]         fwd_final_valid_i,
    input  ogv_pkg::slot_t       [NFMA-1:0]         fwd_final_slot_i,
    input  logic                 [NFMA-1:0]         fwd_final_par_i,
    input  logic                 [NFMA-1:0][BW-1:0] fwd_final_data_i,
    input  logic                 [NFMA-1:0][NL-1:0] fwd_final_lane_we_i,
    input  logic                                    fwd_misc_valid_i,
    input  ogv_pkg::slot_t                          fwd_misc_slot_i,
    input  ogv_pkg::gen_t                           fwd_misc_par_i,
    input  logic                 [  BW-1:0]         fwd_misc_data_i,
    input  logic                 [  NL-1:0]         fwd_misc_lane_we_i,
    // completion reports
    output logic                                    ld_cpl_valid_o,
    output ogv_pkg::cpl_t                           ld_cpl_o,
    output logic                                    st_cpl_valid_o,
    output ogv_pkg::cpl_t                           st_cpl_o,
    // asynchronous store bus errors
    output logic                                    buserr_valid_o,
    output ogv_pkg::buserr_t                        buserr_err_o,
    input  logic                                    buserr_ready_i,
    // commit broadcast
    input  logic                                    commit_valid_i,
    input  ogv_pkg::tag_t                           commit_tag_i,
    input  logic                                    flush_i,
    input  logic                                    trapped_i,
    input  logic                                    vcfg_valid_i,
    input  ogv_pkg::vcfg_t                          vcfg_i,
    input  logic                                    cq_busy_i,
    output logic                                    lsu_wr_idle_o,
    // configuration
    input  ogv_pkg::core_cfg_t                      regs_cfg_i,
    input  ogv_pkg::mpu_region_t [NMPU-1:0]         regs_mpu_i,
    // AXI timeout fault report
    output logic                                    tmo_valid_o,
    output ogv_pkg::fault_info_t                    tmo_info_o,
    // AXI4 manager
    output logic                 [  IW-1:0]         awid_o,
    output logic                 [  AW-1:0]         awaddr_o,
    output logic                 [     7:0]         awlen_o,
    output logic                 [     2:0]         awsize_o,
    output logic                 [     1:0]         awburst_o,
    output logic                                    awlock_o,
    output logic                 [     3:0]         awcache_o,
    output logic                 [     2:0]         awprot_o,
    output logic                                    awvalid_o,
    input  logic                                    awready_i,
    output logic                 [  DW-1:0]         wdata_o,
    output logic                 [  SW-1:0]         wstrb_o,
    output logic                                    wlast_o,
    output logic                                    wvalid_o,
    input  logic                                    wready_i,
    input  logic                 [  IW-1:0]         bid_i,
    input  logic                 [     1:0]         bresp_i,
    input  logic                                    bvalid_i,
    output logic                                    bready_o,
    output logic                 [  IW-1:0]         arid_o,
    output logic                 [  AW-1:0]         araddr_o,
    output logic                 [     7:0]         arlen_o,
    output logic                 [     2:0]         arsize_o,
    output logic                 [     1:0]         arburst_o,
    output logic                                    arlock_o,
    output logic                 [     3:0]         arcache_o,
    output logic                 [     2:0]         arprot_o,
    output logic                                    arvalid_o,
    input  logic                                    arready_i,
    input  logic                 [  IW-1:0]         rid_i,
    input  logic                 [  DW-1:0]         rdata_i,
    input  logic                 [     1:0]         rresp_i,
    input  logic                                    rlast_i,
    input  logic                                    rvalid_i,
    output logic                                    rready_o,
    // performance event
    output logic                                    perf_rbeat_o,
    // clock gating busy terms
    output logic                                    ld_busy_o,
    output logic                                    st_busy_o
);

  ogv_uop_if ld_uop ();
  ogv_uop_if st_uop ();
  ogv_sb_if #(.CFG(CFG)) sb_ld ();
  ogv_sb_if #(.CFG(CFG)) sb_st ();
  ogv_vrf_rd_if #(.CFG(CFG)) st_rd ();
  ogv_vrf_rd_if #(.CFG(CFG)) ld_rd ();
  ogv_vrf_wr_if #(.CFG(CFG)) ld_wr ();
  ogv_fwd_if #(.CFG(CFG)) fwd_early[NFMA] ();
  ogv_fwd_if #(.CFG(CFG)) fwd_final[NFMA] ();
  ogv_fwd_if #(
      .CFG  (CFG),
      .PAR_W(ogv_pkg::GEN_W)
  ) fwd_misc ();
  ogv_cpl_if ld_cpl ();
  ogv_cpl_if st_cpl ();
  ogv_buserr_if buserr ();
  ogv_ctl_if ctl ();
  ogv_regs_if #(.CFG(CFG)) regs ();
  ogv_fault_if tmo_fault ();
  ogv_axi_if #(.CFG(CFG)) axi ();

  assign ld_uop.valid      = ld_uop_valid_i;
  assign ld_uop.uop        = ld_uop_i;
  assign ld_uop_ready_o    = ld_uop.ready;
  assign st_uop.valid      = st_uop_valid_i;
  assign st_uop.uop        = st_uop_i;
  assign st_uop_ready_o    = st_uop.ready;

  assign sb_ld.written     = sb_ld_written_i;
  assign sb_ld.rd_idle     = sb_ld_rd_idle_i;
  assign sb_ld.wr_ok       = sb_ld_wr_ok_i;
  assign sb_ld_evt_valid_o = sb_ld.evt_valid;
  assign sb_ld_evt_slot_o  = sb_ld.evt_slot;
  assign sb_ld_evt_par_o   = sb_ld.evt_par;
  assign sb_st.written     = sb_st_written_i;
  assign sb_st.rd_idle     = sb_st_rd_idle_i;
  assign sb_st.wr_ok       = sb_st_wr_ok_i;
  assign sb_st_evt_valid_o = sb_st.evt_valid;
  assign sb_st_evt_slot_o  = sb_st.evt_slot;
  assign sb_st_evt_par_o   = sb_st.evt_par;

  assign st_rd_req_o       = st_rd.req;
  assign st_rd_slot_o      = st_rd.slot;
  assign st_rd_tag_o       = st_rd.tag;
  assign st_rd_orphan_o    = st_rd.orphan;
  assign st_rd.gnt         = st_rd_gnt_i;
  assign st_rd.rdata       = st_rd_rdata_i;
  assign st_rd.ce          = st_rd_ce_i;
  assign st_rd.ue          = st_rd_ue_i;
  assign ld_rd_req_o       = ld_rd.req;
  assign ld_rd_slot_o      = ld_rd.slot;
  assign ld_rd_tag_o       = ld_rd.tag;
  assign ld_rd_orphan_o    = ld_rd.orphan;
  assign ld_rd.gnt         = ld_rd_gnt_i;
  assign ld_rd.rdata       = ld_rd_rdata_i;
  assign ld_rd.ce          = ld_rd_ce_i;
  assign ld_rd.ue          = ld_rd_ue_i;

  assign ld_wr_req_o       = ld_wr.req;
  assign ld_wr_slot_o      = ld_wr.slot;
  assign ld_wr_par_o       = ld_wr.par;
  assign ld_wr_tag_o       = ld_wr.tag;
  assign ld_wr_wdata_o     = ld_wr.wdata;
  assign ld_wr_lane_we_o   = ld_wr.lane_we;
  assign ld_wr.gnt         = ld_wr_gnt_i;

  for (genvar p = 0; p < NFMA; p++) begin : g_fwd
    assign fwd_early[p].valid   = fwd_early_valid_i[p];
    assign fwd_early[p].slot    = fwd_early_slot_i[p];
    assign fwd_early[p].par     = fwd_early_par_i[p];
    assign fwd_early[p].data    = fwd_early_data_i[p];
    assign fwd_early[p].lane_we = fwd_early_lane_we_i[p];
    assign fwd_final[p].valid   = fwd_final_valid_i[p];
    assign fwd_final[p].slot    = fwd_final_slot_i[p];
    assign fwd_final[p].par     = fwd_final_par_i[p];
    assign fwd_final[p].data    = fwd_final_data_i[p];
    assign fwd_final[p].lane_we = fwd_final_lane_we_i[p];
  end
  assign fwd_misc.valid   = fwd_misc_valid_i;
  assign fwd_misc.slot    = fwd_misc_slot_i;
  assign fwd_misc.par     = fwd_misc_par_i;
  assign fwd_misc.data    = fwd_misc_data_i;
  assign fwd_misc.lane_we = fwd_misc_lane_we_i;

  assign ld_cpl_valid_o   = ld_cpl.valid;
  assign ld_cpl_o         = ld_cpl.cpl;
  assign st_cpl_valid_o   = st_cpl.valid;
  assign st_cpl_o         = st_cpl.cpl;
  assign buserr_valid_o   = buserr.valid;
  assign buserr_err_o     = buserr.err;
  assign buserr.ready     = buserr_ready_i;

  assign ctl.commit_valid = commit_valid_i;
  assign ctl.commit_tag   = commit_tag_i;
  assign ctl.flush        = flush_i;
  assign ctl.trapped      = trapped_i;
  assign ctl.vcfg_valid   = vcfg_valid_i;
  assign ctl.vcfg         = vcfg_i;
  assign ctl.cq_busy      = cq_busy_i;
  assign lsu_wr_idle_o    = ctl.lsu_wr_idle;

  assign regs.cfg         = regs_cfg_i;
  assign regs.mpu         = regs_mpu_i;
  assign tmo_valid_o      = tmo_fault.valid;
  assign tmo_info_o       = tmo_fault.info;

  assign awid_o           = axi.awid;
  assign awaddr_o         = axi.awaddr;
  assign awlen_o          = axi.awlen;
  assign awsize_o         = axi.awsize;
  assign awburst_o        = axi.awburst;
  assign awlock_o         = axi.awlock;
  assign awcache_o        = axi.awcache;
  assign awprot_o         = axi.awprot;
  assign awvalid_o        = axi.awvalid;
  assign axi.awready      = awready_i;
  assign wdata_o          = axi.wdata;
  assign wstrb_o          = axi.wstrb;
  assign wlast_o          = axi.wlast;
  assign wvalid_o         = axi.wvalid;
  assign axi.wready       = wready_i;
  assign axi.bid          = bid_i;
  assign axi.bresp        = bresp_i;
  assign axi.bvalid       = bvalid_i;
  assign bready_o         = axi.bready;
  assign arid_o           = axi.arid;
  assign araddr_o         = axi.araddr;
  assign arlen_o          = axi.arlen;
  assign arsize_o         = axi.arsize;
  assign arburst_o        = axi.arburst;
  assign arlock_o         = axi.arlock;
  assign arcache_o        = axi.arcache;
  assign arprot_o         = axi.arprot;
  assign arvalid_o        = axi.arvalid;
  assign axi.arready      = arready_i;
  assign axi.rid          = rid_i;
  assign axi.rdata        = rdata_i;
  assign axi.rresp        = rresp_i;
  assign axi.rlast        = rlast_i;
  assign axi.rvalid       = rvalid_i;
  assign rready_o         = axi.rready;

  ogv_lsu #(
      .CFG(CFG)
  ) u_lsu (
      .clk         (clk),
      // the gated clocks are clk here: the gates sit outside the unit
      .clk_ld_i    (clk),
      .clk_st_i    (clk),
      .rst_ni      (rst_ni),
      .ld_uop      (ld_uop),
      .st_uop      (st_uop),
      .sb_ld       (sb_ld),
      .sb_st       (sb_st),
      .st_rd       (st_rd),
      .ld_rd       (ld_rd),
      .ld_wr       (ld_wr),
      .fwd_in_early(fwd_early),
      .fwd_in_final(fwd_final),
      .fwd_in_misc (fwd_misc),
      .ld_cpl      (ld_cpl),
      .st_cpl      (st_cpl),
      .buserr      (buserr),
      .ctl         (ctl),
      .regs        (regs),
      .tmo_fault   (tmo_fault),
      .axi         (axi),
      .perf_rbeat_o(perf_rbeat_o),
      .ld_busy_o   (ld_busy_o),
      .st_busy_o   (st_busy_o)
  );

endmodule
