// ogv_vrf_tb_top: test wrapper of ogv_vrf and ogv_wb with flat ports.
// Function : instantiates the VRF read, write, bank and event interfaces of
//            one configuration (CONFIG: 0 edge-inference, 1 safety-monitor),
//            connects ogv_wb to ogv_vrf and exposes every port as a flat
//            vector (port i of an array in bits [i*W +: W]); the history
//            buffer's side of ogv_hb_if (save bits, restore writes and the
//            marks they put back, pushes), its restore report (hb_ue), the
//            completion-queue allocations and the banks' marks are flat ports
//            too; assertions are enabled at the first reset (ogv_assert_ctl).
// Latency  : that of ogv_vrf and ogv_wb.
// Handshake: that of ogv_vrf_rd_if and ogv_vrf_wr_if.
module ogv_vrf_tb_top #(
    parameter  int unsigned   CONFIG = 0,
    localparam ogv_pkg::cfg_t CFG    = ogv_pkg::cfg_select(CONFIG),
    localparam int unsigned   NL     = CFG.nlanes,
    localparam int unsigned   NFMA   = CFG.nfma,
    localparam int unsigned   NBANK  = CFG.nbank,
    localparam int unsigned   NFP    = CFG.nfma * CFG.nread_fma,
    localparam int unsigned   NSH    = ogv_vrf_pkg::NSH,
    localparam int unsigned   BW     = ogv_pkg::beat_w(CFG),
    localparam int unsigned   SW     = ogv_pkg::SLOT_W,
    localparam int unsigned   TW     = $bits(ogv_pkg::tag_t),
    localparam int unsigned   FW     = $bits(ogv_pkg::fault_info_t),
    localparam int unsigned   LIW    = ogv_vrf_pkg::LANE_IDX_W,
    localparam int unsigned   WW     = ogv_vrf_pkg::WORD_W,
    localparam int unsigned   STW    = $bits(ogv_pkg::scrub_status_t),
    localparam int unsigned   NCQ    = ogv_pkg::MAX_CQ,
    localparam int unsigned   HWW    = NBANK * NL * WW
) (
    // clock and reset
    input  logic                clk,
    input  logic                rst_ni,
    // FMA read ports
    input  logic [     NFP-1:0] fma_rd_req,
    input  logic [  NFP*SW-1:0] fma_rd_slot,
    input  logic [  NFP*TW-1:0] fma_rd_tag,
    input  logic [     NFP-1:0] fma_rd_orphan,
    output logic [     NFP-1:0] fma_rd_gnt,
    output logic [  NFP*BW-1:0] fma_rd_data,
    output logic [  NFP*NL-1:0] fma_rd_ce,
    output logic [  NFP*NL-1:0] fma_rd_ue,
    // shared read ports
    input  logic [     NSH-1:0] sh_rd_req,
    input  logic [  NSH*SW-1:0] sh_rd_slot,
    input  logic [  NSH*TW-1:0] sh_rd_tag,
    input  logic [     NSH-1:0] sh_rd_orphan,
    output logic [     NSH-1:0] sh_rd_gnt,
    output logic [  NSH*BW-1:0] sh_rd_data,
    output logic [  NSH*NL-1:0] sh_rd_ce,
    output logic [  NSH*NL-1:0] sh_rd_ue,
    // completion-queue allocations
    input  logic                alloc_valid,
    input  logic                alloc_ready,
    input  logic [      TW-1:0] alloc_tag,
    // FMA writers
    input  logic [    NFMA-1:0] fma_wr_req,
    input  logic [ NFMA*SW-1:0] fma_wr_slot,
    input  logic [    NFMA-1:0] fma_wr_par,
    input  logic [ NFMA*TW-1:0] fma_wr_tag,
    input  logic [ NFMA*BW-1:0] fma_wr_data,
    input  logic [ NFMA*NL-1:0] fma_wr_lane_we,
    output logic [    NFMA-1:0] fma_wr_gnt,
    // load writer
    input  logic                ld_wr_req,
    input  logic [      SW-1:0] ld_wr_slot,
    input  logic                ld_wr_par,
    input  logic [      TW-1:0] ld_wr_tag,
    input  logic [      BW-1:0] ld_wr_data,
    input  logic [      NL-1:0] ld_wr_lane_we,
    output logic                ld_wr_gnt,
    // write events
    output logic [   NBANK-1:0] evt_valid,
    output logic [NBANK*SW-1:0] evt_slot,
    output logic [   NBANK-1:0] evt_par,
    output logic [NBANK*TW-1:0] evt_tag,
    // clear after reset
    output logic                init_busy,
    // fault reports
    output logic                ecc_ce_valid,
    output logic [      FW-1:0] ecc_ce_info,
    output logic                ecc_ue_valid,
    output logic [      FW-1:0] ecc_ue_info,
    // error injection
    input  logic                inj_valid,
    input  logic [     LIW-1:0] inj_lane,
    input  logic [      WW-1:0] inj_flip,
    output logic                inj_applied,
    // scrubber: applied configuration, status, write-back, idle
    input  logic                scrub_en,
    input  logic [        15:0] scrub_interval,
    output logic [     STW-1:0] scrub_status,
    output logic                scrub_wr_req,
    output logic                scrub_wr_gnt,
    output logic [      SW-1:0] scrub_wr_slot,
    output logic [      NL-1:0] scrub_wr_lane_we,
    output logic                scrub_idle,
    // history buffer side: save bits per queue index, restore writes per bank
    input  logic [     NCQ-1:0] hb_save,
    input  logic [   NBANK-1:0] hb_rst_valid,
    input  logic [NBANK*SW-1:0] hb_rst_slot,
    input  logic [     HWW-1:0] hb_rst_word,
    input  logic [NBANK*NL-1:0] hb_rst_mark_we,
    input  logic [NBANK*NL-1:0] hb_rst_mark,
    // restore report (merged into ecc_ue)
    input  logic                hb_ue_valid,
    input  logic [     LIW-1:0] hb_ue_lane,
    // history pushes per bank (the cycle after a saving write's grant)
    output logic [   NBANK-1:0] hb_push_valid,
    output logic [NBANK*SW-1:0] hb_push_slot,
    output logic [NBANK*TW-1:0] hb_push_tag,
    output logic [     HWW-1:0] hb_push_word,
    output logic [NBANK*NL-1:0] hb_push_rep,
    // the VRF's marks per bank (bank_wr.old_rep, the cycle after save or rst)
    output logic [NBANK*NL-1:0] bank_old_rep
);

  ogv_vrf_rd_if #(.CFG(CFG)) fma_rd[NFP] ();
  ogv_vrf_rd_if #(.CFG(CFG)) sh_rd[NSH] ();
  ogv_vrf_wr_if #(.CFG(CFG)) fma_wr[NFMA] ();
  ogv_vrf_wr_if #(.CFG(CFG)) ld_wr ();
  ogv_vrf_wr_if #(.CFG(CFG)) div_wr ();
  ogv_vrf_wr_if #(.CFG(CFG)) misc_wr ();
  ogv_vrf_wr_if #(.CFG(CFG)) scrub_wr ();
  ogv_scrub_if scrub ();
  ogv_vrf_bank_if #(.CFG(CFG)) bank_wr[NBANK] ();
  ogv_alloc_if alloc ();
  ogv_wr_evt_if wr_evt[NBANK] ();
  ogv_fault_if ecc_ce ();
  ogv_fault_if ecc_ue ();
  ogv_vrf_pkg::vrf_inj_t inj;

  for (genvar i = 0; i < NFP; i++) begin : g_fma_rd
    assign fma_rd[i].req         = fma_rd_req[i];
    assign fma_rd[i].slot        = fma_rd_slot[i*SW+:SW];
    assign fma_rd[i].tag         = fma_rd_tag[i*TW+:TW];
    assign fma_rd[i].orphan      = fma_rd_orphan[i];
    assign fma_rd_gnt[i]         = fma_rd[i].gnt;
    assign fma_rd_data[i*BW+:BW] = fma_rd[i].rdata;
    assign fma_rd_ce[i*NL+:NL]   = fma_rd[i].ce;
    assign fma_rd_ue[i*NL+:NL]   = fma_rd[i].ue;
  end

  for (genvar c = 0; c < NSH; c++) begin : g_sh_rd
    assign sh_rd[c].req         = sh_rd_req[c];
    assign sh_rd[c].slot        = sh_rd_slot[c*SW+:SW];
    assign sh_rd[c].tag         = sh_rd_tag[c*TW+:TW];
    assign sh_rd[c].orphan      = sh_rd_orphan[c];
    assign sh_rd_gnt[c]         = sh_rd[c].gnt;
    assign sh_rd_data[c*BW+:BW] = sh_rd[c].rdata;
    assign sh_rd_ce[c*NL+:NL]   = sh_rd[c].ce;
    assign sh_rd_ue[c*NL+:NL]   = sh_rd[c].ue;
  end

  for (genvar p = 0; p < NFMA; p++) begin : g_fma_wr
    assign fma_wr[p].req     = fma_wr_req[p];
    assign fma_wr[p].slot    = fma_wr_slot[p*SW+:SW];
    assign fma_wr[p].par     = fma_wr_par[p];
    assign fma_wr[p].tag     = fma_wr_tag[p*TW+:TW];
    assign fma_wr[p].wdata   = fma_wr_data[p*BW+:BW];
    assign fma_wr[p].lane_we = fma_wr_lane_we[p*NL+:NL];
    assign fma_wr_gnt[p]     = fma_wr[p].gnt;
  end

  assign ld_wr.req       = ld_wr_req;
  assign ld_wr.slot      = ld_wr_slot;
  assign ld_wr.par       = ld_wr_par;
  assign ld_wr.tag       = ld_wr_tag;
  assign ld_wr.wdata     = ld_wr_data;
  assign ld_wr.lane_we   = ld_wr_lane_we;
  assign ld_wr_gnt       = ld_wr.gnt;

  // The divide and misc writers are not driven by this bench.
  assign div_wr.req      = 1'b0;
  assign div_wr.slot     = '0;
  assign div_wr.par      = 1'b0;
  assign div_wr.tag      = '0;
  assign div_wr.wdata    = '0;
  assign div_wr.lane_we  = '0;
  assign misc_wr.req     = 1'b0;
  assign misc_wr.slot    = '0;
  assign misc_wr.par     = 1'b0;
  assign misc_wr.tag     = '0;
  assign misc_wr.wdata   = '0;
  assign misc_wr.lane_we = '0;

  for (genvar b = 0; b < NBANK; b++) begin : g_evt
    assign evt_valid[b]       = wr_evt[b].valid;
    assign evt_slot[b*SW+:SW] = wr_evt[b].slot;
    assign evt_par[b]         = wr_evt[b].par;
    assign evt_tag[b*TW+:TW]  = wr_evt[b].tag;
  end

  assign ecc_ce_valid       = ecc_ce.valid;
  assign ecc_ce_info        = ecc_ce.info;
  assign ecc_ue_valid       = ecc_ue.valid;
  assign ecc_ue_info        = ecc_ue.info;

  assign scrub.cfg.en       = scrub_en;
  assign scrub.cfg.interval = scrub_interval;
  assign scrub_status       = scrub.status;
  assign scrub_wr_req       = scrub_wr.req;
  assign scrub_wr_gnt       = scrub_wr.gnt;
  assign scrub_wr_slot      = scrub_wr.slot;
  assign scrub_wr_lane_we   = scrub_wr.lane_we;

  assign inj.valid          = inj_valid;
  assign inj.lane           = inj_lane;
  assign inj.flip           = inj_flip;

  // The history buffer (commit) is not part of this bench: the bench drives
  // its save bits, restore writes and restore report and observes the pushes.
  ogv_hb_if #(.CFG(CFG)) hb ();
  ogv_fault_if hb_ue ();

  assign hb.save      = hb_save;
  assign hb.rst_valid = hb_rst_valid;
  assign hb_ue.valid  = hb_ue_valid;
  always_comb begin
    hb_ue.info      = '0;
    hb_ue.info.src  = ogv_pkg::FSRC_ECC_UE;
    hb_ue.info.lane = hb_ue_lane;
  end

  assign alloc.valid = alloc_valid;
  assign alloc.ready = alloc_ready;
  assign alloc.tag   = alloc_tag;
  assign alloc.uop   = '0;

  for (genvar b = 0; b < NBANK; b++) begin : g_hb
    assign hb.rst_slot[b]         = hb_rst_slot[b*SW+:SW];
    assign hb.rst_mark_we[b]      = hb_rst_mark_we[b*NL+:NL];
    assign hb.rst_mark[b]         = hb_rst_mark[b*NL+:NL];
    assign hb_push_valid[b]       = hb.push_valid[b];
    assign hb_push_slot[b*SW+:SW] = hb.push_slot[b];
    assign hb_push_tag[b*TW+:TW]  = hb.push_tag[b];
    assign hb_push_rep[b*NL+:NL]  = hb.push_rep[b];
    assign bank_old_rep[b*NL+:NL] = bank_wr[b].old_rep;
    for (genvar l = 0; l < NL; l++) begin : g_lane
      assign hb.rst_word[b][l]             = hb_rst_word[(b*NL+l)*WW+:WW];
      assign hb_push_word[(b*NL+l)*WW+:WW] = hb.push_word[b][l];
    end
  end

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
      .flush_i    (1'b0),
      .init_busy_o(init_busy)
  );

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
      .inj_i        (inj),
      .inj_applied_o(inj_applied),
      .scrub        (scrub),
      .scrub_wr     (scrub_wr),
      .scrub_pause_i(init_busy),
      .scrub_idle_o (scrub_idle)
  );

  // Simulation control: assertions off until the first clock edge with reset
  // low (the bench starts from random state, and an edge at time zero can
  // sample it before the bench drives rst_ni); the checkers' own reset gating
  // applies from then on.
  ogv_assert_ctl u_assert_ctl (
      .clk   (clk),
      .rst_ni(rst_ni)
  );

endmodule
