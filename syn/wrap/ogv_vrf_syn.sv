// ogv_vrf_syn: synthesis wrapper of the vector register file alone.
// Function : flat ports for every signal of ogv_vrf's interfaces (the flow
//            cannot take interface ports at the top), so that the register
//            file, its banks, shared-port arbiters and SECDED decoders can be
//            synthesized and timed on their own (syn/run_synth.sh edge
//            ogv_vrf_syn). Not part of the design file list.
// Latency  : none of its own (wires only).
// Handshake: those of ogv_vrf.
module ogv_vrf_syn #(
    parameter  ogv_pkg::cfg_t CFG   = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NFP   = CFG.nfma * CFG.nread_fma,
    localparam int unsigned   NSH   = ogv_vrf_pkg::NSH,
    localparam int unsigned   NBANK = CFG.nbank,
    localparam int unsigned   NL    = CFG.nlanes,
    localparam int unsigned   BW    = ogv_pkg::beat_w(CFG),
    localparam int unsigned   DEPTH = ogv_pkg::bank_depth(CFG),
    localparam int unsigned   AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                                       clk,
    input  logic                                       rst_ni,
    // FMA read ports: pipe p operand k at index 3p+k
    input  logic                   [  NFP-1:0]         fma_req_i,
    input  ogv_pkg::slot_t         [  NFP-1:0]         fma_slot_i,
    input  ogv_pkg::tag_t          [  NFP-1:0]         fma_tag_i,
    input  logic                   [  NFP-1:0]         fma_orphan_i,
    output logic                   [  NFP-1:0]         fma_gnt_o,
    output logic                   [  NFP-1:0][BW-1:0] fma_rdata_o,
    output logic                   [  NFP-1:0][NL-1:0] fma_ce_o,
    output logic                   [  NFP-1:0][NL-1:0] fma_ue_o,
    // shared read ports
    input  logic                   [  NSH-1:0]         sh_req_i,
    input  ogv_pkg::slot_t         [  NSH-1:0]         sh_slot_i,
    input  ogv_pkg::tag_t          [  NSH-1:0]         sh_tag_i,
    input  logic                   [  NSH-1:0]         sh_orphan_i,
    output logic                   [  NSH-1:0]         sh_gnt_o,
    output logic                   [  NSH-1:0][BW-1:0] sh_rdata_o,
    output logic                   [  NSH-1:0][NL-1:0] sh_ce_o,
    output logic                   [  NSH-1:0][NL-1:0] sh_ue_o,
    // completion-queue allocations
    input  logic                                       alloc_valid_i,
    input  logic                                       alloc_ready_i,
    input  ogv_pkg::tag_t                              alloc_tag_i,
    // bank writes from the writeback network
    input  logic                   [NBANK-1:0]         bank_valid_i,
    input  logic                   [NBANK-1:0][AW-1:0] bank_addr_i,
    input  ogv_vrf_pkg::word_t     [NBANK-1:0][NL-1:0] bank_wdata_i,
    input  logic                   [NBANK-1:0][NL-1:0] bank_lane_we_i,
    input  logic                   [NBANK-1:0]         bank_save_i,
    input  logic                   [NBANK-1:0]         bank_rst_i,
    input  logic                   [NBANK-1:0][NL-1:0] bank_rst_mark_we_i,
    input  logic                   [NBANK-1:0][NL-1:0] bank_rst_mark_i,
    output ogv_vrf_pkg::word_t     [NBANK-1:0][NL-1:0] bank_old_word_o,
    output logic                   [NBANK-1:0][NL-1:0] bank_old_rep_o,
    // fault reports and the history-restore uncorrectable report
    output logic                                       ecc_ce_valid_o,
    output ogv_pkg::fault_info_t                       ecc_ce_info_o,
    output logic                                       ecc_ue_valid_o,
    output ogv_pkg::fault_info_t                       ecc_ue_info_o,
    input  logic                                       hb_ue_valid_i,
    input  ogv_pkg::fault_info_t                       hb_ue_info_i,
    // ECC error injection
    input  ogv_vrf_pkg::vrf_inj_t                      inj_i,
    output logic                                       inj_applied_o,
    // scrubber: applied configuration, status, write-back, pause and idle
    input  ogv_pkg::scrub_cfg_t                        scrub_cfg_i,
    output ogv_pkg::scrub_status_t                     scrub_status_o,
    output logic                                       scrub_wr_req_o,
    output ogv_pkg::slot_t                             scrub_wr_slot_o,
    output logic                                       scrub_wr_par_o,
    output ogv_pkg::tag_t                              scrub_wr_tag_o,
    output logic                   [   BW-1:0]         scrub_wr_wdata_o,
    output logic                   [   NL-1:0]         scrub_wr_lane_we_o,
    input  logic                                       scrub_wr_gnt_i,
    input  logic                                       scrub_pause_i,
    output logic                                       scrub_idle_o
);

  ogv_vrf_rd_if #(.CFG(CFG)) fma_rd[NFP] ();
  ogv_vrf_rd_if #(.CFG(CFG)) sh_rd[NSH] ();
  ogv_vrf_bank_if #(.CFG(CFG)) bank_wr[NBANK] ();
  ogv_fault_if ecc_ce ();
  ogv_fault_if ecc_ue ();
  ogv_fault_if hb_ue ();
  ogv_alloc_if alloc ();

  assign alloc.valid = alloc_valid_i;
  assign alloc.ready = alloc_ready_i;
  assign alloc.tag   = alloc_tag_i;
  assign alloc.uop   = '0;

  for (genvar i = 0; i < NFP; i++) begin : g_fma
    assign fma_rd[i].req    = fma_req_i[i];
    assign fma_rd[i].slot   = fma_slot_i[i];
    assign fma_rd[i].tag    = fma_tag_i[i];
    assign fma_rd[i].orphan = fma_orphan_i[i];
    assign fma_gnt_o[i]     = fma_rd[i].gnt;
    assign fma_rdata_o[i]   = fma_rd[i].rdata;
    assign fma_ce_o[i]      = fma_rd[i].ce;
    assign fma_ue_o[i]      = fma_rd[i].ue;
  end

  for (genvar c = 0; c < NSH; c++) begin : g_sh
    assign sh_rd[c].req    = sh_req_i[c];
    assign sh_rd[c].slot   = sh_slot_i[c];
    assign sh_rd[c].tag    = sh_tag_i[c];
    assign sh_rd[c].orphan = sh_orphan_i[c];
    assign sh_gnt_o[c]     = sh_rd[c].gnt;
    assign sh_rdata_o[c]   = sh_rd[c].rdata;
    assign sh_ce_o[c]      = sh_rd[c].ce;
    assign sh_ue_o[c]      = sh_rd[c].ue;
  end

  for (genvar b = 0; b < NBANK; b++) begin : g_bank
    assign bank_wr[b].valid       = bank_valid_i[b];
    assign bank_wr[b].addr        = bank_addr_i[b];
    assign bank_wr[b].wdata       = bank_wdata_i[b];
    assign bank_wr[b].lane_we     = bank_lane_we_i[b];
    assign bank_wr[b].save        = bank_save_i[b];
    assign bank_wr[b].rst         = bank_rst_i[b];
    assign bank_wr[b].rst_mark_we = bank_rst_mark_we_i[b];
    assign bank_wr[b].rst_mark    = bank_rst_mark_i[b];
    assign bank_old_word_o[b]     = bank_wr[b].old_word;
    assign bank_old_rep_o[b]      = bank_wr[b].old_rep;
  end

  assign ecc_ce_valid_o = ecc_ce.valid;
  assign ecc_ce_info_o  = ecc_ce.info;
  assign ecc_ue_valid_o = ecc_ue.valid;
  assign ecc_ue_info_o  = ecc_ue.info;
  assign hb_ue.valid    = hb_ue_valid_i;
  assign hb_ue.info     = hb_ue_info_i;

  ogv_vrf_wr_if #(.CFG(CFG)) scrub_wr ();
  ogv_scrub_if scrub ();

  assign scrub.cfg          = scrub_cfg_i;
  assign scrub_status_o     = scrub.status;
  assign scrub_wr_req_o     = scrub_wr.req;
  assign scrub_wr_slot_o    = scrub_wr.slot;
  assign scrub_wr_par_o     = scrub_wr.par;
  assign scrub_wr_tag_o     = scrub_wr.tag;
  assign scrub_wr_wdata_o   = scrub_wr.wdata;
  assign scrub_wr_lane_we_o = scrub_wr.lane_we;
  assign scrub_wr.gnt       = scrub_wr_gnt_i;

  ogv_vrf #(
      .CFG(CFG)
  ) u_vrf (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .fma_rd       (fma_rd),
      .sh_rd        (sh_rd),
      .alloc        (alloc),
      .bank_wr      (bank_wr),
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
