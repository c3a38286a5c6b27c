// ogv_vrf_wb_syn: synthesis wrapper of the writeback network and the register
// file together.
// Function : ogv_wb and ogv_vrf connected by their bank write ports as in
//            ogv_top, with flat ports for every other signal of their
//            interfaces, so that the bank write (writer request, grant,
//            payload select, SECDED encode, injection XOR, RAM write and
//            history read) is timed as one path (syn/run_synth.sh edge
//            ogv_vrf_wb_syn). Writers are numbered as in ogv_wb: the FMA
//            pipes, then load data, divide unit, misc and convert pipe. Not
//            part of the design file list.
// Latency  : none of its own (wires only).
// Handshake: those of ogv_wb and ogv_vrf.
module ogv_vrf_wb_syn #(
    parameter  ogv_pkg::cfg_t CFG   = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NFMA  = CFG.nfma,
    localparam int unsigned   NWR   = NFMA + 3,
    localparam int unsigned   NFP   = CFG.nfma * CFG.nread_fma,
    localparam int unsigned   NSH   = ogv_vrf_pkg::NSH,
    localparam int unsigned   NBANK = CFG.nbank,
    localparam int unsigned   NL    = CFG.nlanes,
    localparam int unsigned   BW    = ogv_pkg::beat_w(CFG),
    localparam int unsigned   WW    = ogv_pkg::LANE_ECC_W
) (
    input  logic                                                         clk,
    input  logic                                                         rst_ni,
    // writers: FMA pipes at 0 .. NFMA-1, then load, divide, misc
    input  logic                   [            NWR-1:0]                 wr_req_i,
    input  ogv_pkg::slot_t         [            NWR-1:0]                 wr_slot_i,
    input  logic                   [            NWR-1:0]                 wr_par_i,
    input  ogv_pkg::tag_t          [            NWR-1:0]                 wr_tag_i,
    input  logic                   [            NWR-1:0][BW-1:0]         wr_wdata_i,
    input  logic                   [            NWR-1:0][NL-1:0]         wr_lane_we_i,
    output logic                   [            NWR-1:0]                 wr_gnt_o,
    // write events to the scoreboard
    output logic                   [          NBANK-1:0]                 evt_valid_o,
    output ogv_pkg::slot_t         [          NBANK-1:0]                 evt_slot_o,
    output logic                   [          NBANK-1:0]                 evt_par_o,
    output ogv_pkg::tag_t          [          NBANK-1:0]                 evt_tag_o,
    output logic                   [          NBANK-1:0]                 evt_hold_o,
    // history buffer
    input  logic                   [ogv_pkg::MAX_CQ-1:0]                 hb_save_i,
    input  logic                   [          NBANK-1:0]                 hb_rst_valid_i,
    input  ogv_pkg::slot_t         [          NBANK-1:0]                 hb_rst_slot_i,
    input  logic                   [          NBANK-1:0][NL-1:0][WW-1:0] hb_rst_word_i,
    input  logic                   [          NBANK-1:0][NL-1:0]         hb_rst_mark_we_i,
    input  logic                   [          NBANK-1:0][NL-1:0]         hb_rst_mark_i,
    output logic                   [          NBANK-1:0]                 hb_push_valid_o,
    output ogv_pkg::slot_t         [          NBANK-1:0]                 hb_push_slot_o,
    output ogv_pkg::tag_t          [          NBANK-1:0]                 hb_push_tag_o,
    output logic                   [          NBANK-1:0][NL-1:0][WW-1:0] hb_push_word_o,
    output logic                   [          NBANK-1:0][NL-1:0]         hb_push_we_o,
    output logic                   [          NBANK-1:0][NL-1:0]         hb_push_rep_o,
    output logic                   [          NBANK-1:0][NL-1:0]         hb_rst_rep_o,
    // flush and VRF clear
    input  logic                                                         flush_i,
    output logic                                                         init_busy_o,
    // FMA read ports: pipe p operand k at index 3p+k
    input  logic                   [            NFP-1:0]                 fma_req_i,
    input  ogv_pkg::slot_t         [            NFP-1:0]                 fma_slot_i,
    input  ogv_pkg::tag_t          [            NFP-1:0]                 fma_tag_i,
    input  logic                   [            NFP-1:0]                 fma_orphan_i,
    output logic                   [            NFP-1:0]                 fma_gnt_o,
    output logic                   [            NFP-1:0][BW-1:0]         fma_rdata_o,
    output logic                   [            NFP-1:0][NL-1:0]         fma_ce_o,
    output logic                   [            NFP-1:0][NL-1:0]         fma_ue_o,
    // shared read ports
    input  logic                   [            NSH-1:0]                 sh_req_i,
    input  ogv_pkg::slot_t         [            NSH-1:0]                 sh_slot_i,
    input  ogv_pkg::tag_t          [            NSH-1:0]                 sh_tag_i,
    input  logic                   [            NSH-1:0]                 sh_orphan_i,
    output logic                   [            NSH-1:0]                 sh_gnt_o,
    output logic                   [            NSH-1:0][BW-1:0]         sh_rdata_o,
    output logic                   [            NSH-1:0][NL-1:0]         sh_ce_o,
    output logic                   [            NSH-1:0][NL-1:0]         sh_ue_o,
    // completion-queue allocations (the VRF's record of reported tags)
    input  logic                                                         alloc_valid_i,
    input  logic                                                         alloc_ready_i,
    input  ogv_pkg::tag_t                                                alloc_tag_i,
    // fault reports and the history-restore uncorrectable report
    output logic                                                         ecc_ce_valid_o,
    output ogv_pkg::fault_info_t                                         ecc_ce_info_o,
    output logic                                                         ecc_ue_valid_o,
    output ogv_pkg::fault_info_t                                         ecc_ue_info_o,
    input  logic                                                         hb_ue_valid_i,
    input  ogv_pkg::fault_info_t                                         hb_ue_info_i,
    // ECC error injection
    input  ogv_vrf_pkg::vrf_inj_t                                        inj_i,
    output logic                                                         inj_applied_o,
    // scrubber: applied configuration, status, pause and idle
    input  ogv_pkg::scrub_cfg_t                                          scrub_cfg_i,
    output ogv_pkg::scrub_status_t                                       scrub_status_o,
    input  logic                                                         scrub_pause_i,
    output logic                                                         scrub_idle_o
);

  ogv_vrf_wr_if #(.CFG(CFG)) fma_wr[NFMA] ();
  ogv_vrf_wr_if #(.CFG(CFG)) ld_wr ();
  ogv_vrf_wr_if #(.CFG(CFG)) div_wr ();
  ogv_vrf_wr_if #(.CFG(CFG)) misc_wr ();
  ogv_vrf_bank_if #(.CFG(CFG)) bank_wr[NBANK] ();
  ogv_wr_evt_if wr_evt[NBANK] ();
  ogv_hb_if #(.CFG(CFG)) hb ();
  ogv_vrf_rd_if #(.CFG(CFG)) fma_rd[NFP] ();
  ogv_vrf_rd_if #(.CFG(CFG)) sh_rd[NSH] ();
  ogv_fault_if ecc_ce ();
  ogv_fault_if ecc_ue ();
  ogv_fault_if hb_ue ();
  ogv_alloc_if alloc ();

  for (genvar p = 0; p < NFMA; p++) begin : g_fma_wr
    assign fma_wr[p].req     = wr_req_i[p];
    assign fma_wr[p].slot    = wr_slot_i[p];
    assign fma_wr[p].par     = wr_par_i[p];
    assign fma_wr[p].tag     = wr_tag_i[p];
    assign fma_wr[p].wdata   = wr_wdata_i[p];
    assign fma_wr[p].lane_we = wr_lane_we_i[p];
    assign wr_gnt_o[p]       = fma_wr[p].gnt;
  end

  assign ld_wr.req        = wr_req_i[NFMA];
  assign ld_wr.slot       = wr_slot_i[NFMA];
  assign ld_wr.par        = wr_par_i[NFMA];
  assign ld_wr.tag        = wr_tag_i[NFMA];
  assign ld_wr.wdata      = wr_wdata_i[NFMA];
  assign ld_wr.lane_we    = wr_lane_we_i[NFMA];
  assign wr_gnt_o[NFMA]   = ld_wr.gnt;
  assign div_wr.req       = wr_req_i[NFMA+1];
  assign div_wr.slot      = wr_slot_i[NFMA+1];
  assign div_wr.par       = wr_par_i[NFMA+1];
  assign div_wr.tag       = wr_tag_i[NFMA+1];
  assign div_wr.wdata     = wr_wdata_i[NFMA+1];
  assign div_wr.lane_we   = wr_lane_we_i[NFMA+1];
  assign wr_gnt_o[NFMA+1] = div_wr.gnt;
  assign misc_wr.req      = wr_req_i[NFMA+2];
  assign misc_wr.slot     = wr_slot_i[NFMA+2];
  assign misc_wr.par      = wr_par_i[NFMA+2];
  assign misc_wr.tag      = wr_tag_i[NFMA+2];
  assign misc_wr.wdata    = wr_wdata_i[NFMA+2];
  assign misc_wr.lane_we  = wr_lane_we_i[NFMA+2];
  assign wr_gnt_o[NFMA+2] = misc_wr.gnt;

  for (genvar b = 0; b < NBANK; b++) begin : g_evt
    assign evt_valid_o[b] = wr_evt[b].valid;
    assign evt_slot_o[b]  = wr_evt[b].slot;
    assign evt_par_o[b]   = wr_evt[b].par;
    assign evt_tag_o[b]   = wr_evt[b].tag;
    assign evt_hold_o[b]  = wr_evt[b].hold;
  end

  assign hb.save         = hb_save_i;
  assign hb.rst_valid    = hb_rst_valid_i;
  assign hb.rst_slot     = hb_rst_slot_i;
  assign hb.rst_word     = hb_rst_word_i;
  assign hb.rst_mark_we  = hb_rst_mark_we_i;
  assign hb.rst_mark     = hb_rst_mark_i;
  assign hb_push_valid_o = hb.push_valid;
  assign hb_push_slot_o  = hb.push_slot;
  assign hb_push_tag_o   = hb.push_tag;
  assign hb_push_word_o  = hb.push_word;
  assign hb_push_we_o    = hb.push_we;
  assign hb_push_rep_o   = hb.push_rep;
  assign hb_rst_rep_o    = hb.rst_rep;

  for (genvar i = 0; i < NFP; i++) begin : g_fma_rd
    assign fma_rd[i].req    = fma_req_i[i];
    assign fma_rd[i].slot   = fma_slot_i[i];
    assign fma_rd[i].tag    = fma_tag_i[i];
    assign fma_rd[i].orphan = fma_orphan_i[i];
    assign fma_gnt_o[i]     = fma_rd[i].gnt;
    assign fma_rdata_o[i]   = fma_rd[i].rdata;
    assign fma_ce_o[i]      = fma_rd[i].ce;
    assign fma_ue_o[i]      = fma_rd[i].ue;
  end

  for (genvar c = 0; c < NSH; c++) begin : g_sh_rd
    assign sh_rd[c].req    = sh_req_i[c];
    assign sh_rd[c].slot   = sh_slot_i[c];
    assign sh_rd[c].tag    = sh_tag_i[c];
    assign sh_rd[c].orphan = sh_orphan_i[c];
    assign sh_gnt_o[c]     = sh_rd[c].gnt;
    assign sh_rdata_o[c]   = sh_rd[c].rdata;
    assign sh_ce_o[c]      = sh_rd[c].ce;
    assign sh_ue_o[c]      = sh_rd[c].ue;
  end

  assign ecc_ce_valid_o = ecc_ce.valid;
  assign ecc_ce_info_o  = ecc_ce.info;
  assign ecc_ue_valid_o = ecc_ue.valid;
  assign ecc_ue_info_o  = ecc_ue.info;
  assign hb_ue.valid    = hb_ue_valid_i;
  assign hb_ue.info     = hb_ue_info_i;
  assign alloc.valid    = alloc_valid_i;
  assign alloc.ready    = alloc_ready_i;
  assign alloc.tag      = alloc_tag_i;

  // The scrubber's write-back runs from the VRF to the writeback network.
  ogv_vrf_wr_if #(.CFG(CFG)) scrub_wr ();
  ogv_scrub_if scrub ();

  assign scrub.cfg      = scrub_cfg_i;
  assign scrub_status_o = scrub.status;

  ogv_wb #(
      .CFG(CFG)
  ) u_wb (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .fma_wr     (fma_wr),
      .ld_wr      (ld_wr),
      .div_wr     (div_wr),
      .misc_wr    (misc_wr),
      .scrub_wr   (scrub_wr),
      .bank_wr    (bank_wr),
      .wr_evt     (wr_evt),
      .hb         (hb),
      .flush_i    (flush_i),
      .init_busy_o(init_busy_o)
  );

  ogv_vrf #(
      .CFG(CFG)
  ) u_vrf (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .fma_rd       (fma_rd),
      .sh_rd        (sh_rd),
      .bank_wr      (bank_wr),
      .alloc        (alloc),
      .ecc_ce       (ecc_ce),
      .ecc_ue       (ecc_ue),
      .hb_ue        (hb_ue),
      .inj_i        (inj_i),
      .inj_applied_o(inj_applied_o),
      .scrub        (scrub),
      .scrub_wr     (scrub_wr),
      .scrub_pause_i(scrub_pause_i),
      .scrub_idle_o (scrub_idle_o)
  );

endmodule
