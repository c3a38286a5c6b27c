// ogv_wb_syn: synthesis wrapper of the writeback network alone.
// Function : flat ports for every signal of ogv_wb's interfaces (the flow
//            cannot take interface ports at the top), so that the write
//            arbitration, ECC encoders, history save and VRF clear can be
//            synthesized and timed on their own (syn/run_synth.sh edge
//            ogv_wb_syn). Writers are numbered as in ogv_wb: the FMA pipes,
//            then load data, divide unit, misc and convert pipe. Not part of
//            the design file list.
// Latency  : none of its own (wires only).
// Handshake: those of ogv_wb.
module ogv_wb_syn #(
    parameter  ogv_pkg::cfg_t CFG   = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NFMA  = CFG.nfma,
    localparam int unsigned   NWR   = NFMA + 3,
    localparam int unsigned   NBANK = CFG.nbank,
    localparam int unsigned   NL    = CFG.nlanes,
    localparam int unsigned   BW    = ogv_pkg::beat_w(CFG),
    localparam int unsigned   WW    = ogv_pkg::LANE_ECC_W,
    localparam int unsigned   DEPTH = ogv_pkg::bank_depth(CFG),
    localparam int unsigned   AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                                                     clk,
    input  logic                                                     rst_ni,
    // writers: FMA pipes at 0 .. NFMA-1, then load, divide, misc
    input  logic               [            NWR-1:0]                 wr_req_i,
    input  ogv_pkg::slot_t     [            NWR-1:0]                 wr_slot_i,
    input  logic               [            NWR-1:0]                 wr_par_i,
    input  ogv_pkg::tag_t      [            NWR-1:0]                 wr_tag_i,
    input  logic               [            NWR-1:0][BW-1:0]         wr_wdata_i,
    input  logic               [            NWR-1:0][NL-1:0]         wr_lane_we_i,
    output logic               [            NWR-1:0]                 wr_gnt_o,
    // scrubber write-back (lowest priority)
    input  logic                                                     sc_req_i,
    input  ogv_pkg::slot_t                                           sc_slot_i,
    input  logic               [             BW-1:0]                 sc_wdata_i,
    input  logic               [             NL-1:0]                 sc_lane_we_i,
    output logic                                                     sc_gnt_o,
    // bank write ports to the VRF
    output logic               [          NBANK-1:0]                 bank_valid_o,
    output logic               [          NBANK-1:0][AW-1:0]         bank_addr_o,
    output ogv_vrf_pkg::word_t [          NBANK-1:0][NL-1:0]         bank_wdata_o,
    output logic               [          NBANK-1:0][NL-1:0]         bank_lane_we_o,
    output logic               [          NBANK-1:0]                 bank_save_o,
    output logic               [          NBANK-1:0]                 bank_rst_o,
    output logic               [          NBANK-1:0][NL-1:0]         bank_rst_mark_we_o,
    output logic               [          NBANK-1:0][NL-1:0]         bank_rst_mark_o,
    input  ogv_vrf_pkg::word_t [          NBANK-1:0][NL-1:0]         bank_old_word_i,
    input  logic               [          NBANK-1:0][NL-1:0]         bank_old_rep_i,
    // write events to the scoreboard
    output logic               [          NBANK-1:0]                 evt_valid_o,
    output ogv_pkg::slot_t     [          NBANK-1:0]                 evt_slot_o,
    output logic               [          NBANK-1:0]                 evt_par_o,
    output ogv_pkg::tag_t      [          NBANK-1:0]                 evt_tag_o,
    output logic               [          NBANK-1:0]                 evt_hold_o,
    // history buffer
    input  logic               [ogv_pkg::MAX_CQ-1:0]                 hb_save_i,
    input  logic               [          NBANK-1:0]                 hb_rst_valid_i,
    input  ogv_pkg::slot_t     [          NBANK-1:0]                 hb_rst_slot_i,
    input  logic               [          NBANK-1:0][NL-1:0][WW-1:0] hb_rst_word_i,
    input  logic               [          NBANK-1:0][NL-1:0]         hb_rst_mark_we_i,
    input  logic               [          NBANK-1:0][NL-1:0]         hb_rst_mark_i,
    output logic               [          NBANK-1:0]                 hb_push_valid_o,
    output ogv_pkg::slot_t     [          NBANK-1:0]                 hb_push_slot_o,
    output ogv_pkg::tag_t      [          NBANK-1:0]                 hb_push_tag_o,
    output logic               [          NBANK-1:0][NL-1:0][WW-1:0] hb_push_word_o,
    output logic               [          NBANK-1:0][NL-1:0]         hb_push_we_o,
    output logic               [          NBANK-1:0][NL-1:0]         hb_push_rep_o,
    output logic               [          NBANK-1:0][NL-1:0]         hb_rst_rep_o,
    // flush and VRF clear
    input  logic                                                     flush_i,
    output logic                                                     init_busy_o
);

  ogv_vrf_wr_if #(.CFG(CFG)) fma_wr[NFMA] ();
  ogv_vrf_wr_if #(.CFG(CFG)) ld_wr ();
  ogv_vrf_wr_if #(.CFG(CFG)) div_wr ();
  ogv_vrf_wr_if #(.CFG(CFG)) misc_wr ();
  ogv_vrf_wr_if #(.CFG(CFG)) scrub_wr ();

  assign scrub_wr.req     = sc_req_i;
  assign scrub_wr.slot    = sc_slot_i;
  assign scrub_wr.par     = 1'b0;
  assign scrub_wr.tag     = '0;
  assign scrub_wr.wdata   = sc_wdata_i;
  assign scrub_wr.lane_we = sc_lane_we_i;
  assign sc_gnt_o         = scrub_wr.gnt;
  ogv_vrf_bank_if #(.CFG(CFG)) bank_wr[NBANK] ();
  ogv_wr_evt_if wr_evt[NBANK] ();
  ogv_hb_if #(.CFG(CFG)) hb ();

  for (genvar p = 0; p < NFMA; p++) begin : g_fma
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

  for (genvar b = 0; b < NBANK; b++) begin : g_bank
    assign bank_valid_o[b]       = bank_wr[b].valid;
    assign bank_addr_o[b]        = bank_wr[b].addr;
    assign bank_wdata_o[b]       = bank_wr[b].wdata;
    assign bank_lane_we_o[b]     = bank_wr[b].lane_we;
    assign bank_save_o[b]        = bank_wr[b].save;
    assign bank_rst_o[b]         = bank_wr[b].rst;
    assign bank_rst_mark_we_o[b] = bank_wr[b].rst_mark_we;
    assign bank_rst_mark_o[b]    = bank_wr[b].rst_mark;
    assign bank_wr[b].old_word   = bank_old_word_i[b];
    assign bank_wr[b].old_rep    = bank_old_rep_i[b];
    assign evt_valid_o[b]        = wr_evt[b].valid;
    assign evt_slot_o[b]         = wr_evt[b].slot;
    assign evt_par_o[b]          = wr_evt[b].par;
    assign evt_tag_o[b]          = wr_evt[b].tag;
    assign evt_hold_o[b]         = wr_evt[b].hold;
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

endmodule
