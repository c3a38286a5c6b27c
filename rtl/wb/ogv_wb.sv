// ogv_wb: writeback network: VRF write arbitration, ECC encode, VRF clear.
// Function : per bank (bank = slot % 2) the fixed-latency writers (FMA pipes,
//            slot reserved at beat launch) are always granted; the arbitrated
//            writers (load, divide, misc) share it round robin. One refused
//            WB_WAIT_LIMIT cycles in a row raises wr_evt.hold (registered; no
//            FMA beat launches into the bank) until one is granted. The granted
//            beat is SECDED-encoded per lane word and written with its lane
//            enables (bank_wr); a write event gives slot, generation parity and
//            tag (wr_evt). After reset both banks clear every slot (zero data,
//            valid check bits; NSLOT/2 cycles, init_busy_o, nothing granted). A
//            write with the save bit (hb.save) reads the old word and pushes
//            it with its lane enables and the VRF's mark (old_rep) the next
//            cycle; a restore (hb.rst_valid, ahead of every writer) is written
//            raw with bank_wr.rst and the saved marks (rst_mark_we, rst_mark),
//            and old_rep returns the next cycle on hb.rst_rep. The scrubber's
//            write-back gets a bank only when no writer, clear, restore or flush
//            uses it (no write event, no save); its refused cycles count toward the hold.
// Latency  : gnt, bank_wr and wr_evt in the request cycle (a read next cycle sees the data).
// Handshake: req/gnt; a refused writer holds req and payload until gnt or a
//            flush (flush_i) withdraws it; nothing is granted at a flush.
module ogv_wb #(
    parameter ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE
) (
    // clock and reset
    input  logic              clk,
    input  logic              rst_ni,
    // writers
           ogv_vrf_wr_if.wb   fma_wr     [ CFG.nfma],
           ogv_vrf_wr_if.wb   ld_wr,
           ogv_vrf_wr_if.wb   div_wr,
           ogv_vrf_wr_if.wb   misc_wr,
    // scrubber write-back (lowest priority)
           ogv_vrf_wr_if.wb   scrub_wr,
    // bank write ports to the VRF
           ogv_vrf_bank_if.wb bank_wr    [CFG.nbank],
    // write events to the scoreboard (same cycle as the bank write)
           ogv_wr_evt_if.src  wr_evt     [CFG.nbank],
    // history buffer: save bits, saved words to commit, restore writes
           ogv_hb_if.wb       hb,
    // commit broadcast: flush (every writer withdraws its request)
    input  logic              flush_i,
    // VRF clear after reset in progress
    output logic              init_busy_o
);

  localparam int unsigned NL = CFG.nlanes;
  localparam int unsigned NFMA = CFG.nfma;
  localparam int unsigned NBANK = CFG.nbank;
  localparam int unsigned DEPTH = ogv_pkg::bank_depth(CFG);
  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned DW = ogv_pkg::LANE_W;
  localparam int unsigned CW = ogv_pkg::ECC_W;

  // Writer list: the fixed-latency writers first (granted whenever they
  // request), then the arbitrated writers (round robin among themselves, with
  // the bounded wait). History restore is ahead of every writer.
  localparam int unsigned WR_FMA0 = 0;  // FMA pipe p at WR_FMA0 + p
  localparam int unsigned NFIX = NFMA;  // fixed-latency writers
  localparam int unsigned WR_ARB0 = WR_FMA0 + NFIX;  // first arbitrated writer
  localparam int unsigned WR_LD = WR_ARB0;  // load data
  localparam int unsigned WR_DIV = WR_LD + 1;  // divide unit
  localparam int unsigned WR_MISC = WR_DIV + 1;  // misc and convert pipe
  localparam int unsigned NWR = WR_MISC + 1;
  localparam int unsigned NARB = NWR - WR_ARB0;  // arbitrated writers
  localparam int unsigned WAIT_W = $clog2(ogv_pkg::WB_WAIT_LIMIT + 1);

  localparam logic [AW-1:0] LAST_ADDR = AW'(DEPTH - 1);

  if (!ogv_pkg::cfg_legal(CFG) || NBANK != 2 || DEPTH < 2 || NARB != ogv_pkg::WB_NARB) begin : g_chk
    $fatal(1, "ogv_wb: illegal configuration (two banks required)");
  end
  if (ogv_pkg::WB_WAIT_LIMIT < 1 || NARB < 1) begin : g_chk_wait
    $fatal(1, "ogv_wb: the wait limit and the arbitrated writer count must be at least 1");
  end

  typedef enum logic {
    INIT_CLEAR = 1'b0,  // writing zero words to every slot
    INIT_DONE  = 1'b1   // normal operation
  } init_state_e;

  // ---------------------------------------------------------------------------
  // Flat view of the writers
  // ---------------------------------------------------------------------------
  logic           [NWR-1:0]                 wr_req;
  logic           [NWR-1:0]                 wr_gnt;
  ogv_pkg::slot_t [NWR-1:0]                 wr_slot;
  logic           [NWR-1:0]                 wr_bank;
  logic           [NWR-1:0][AW-1:0]         wr_addr;
  logic           [NWR-1:0]                 wr_par;
  ogv_pkg::tag_t  [NWR-1:0]                 wr_tag;
  logic           [NWR-1:0][NL-1:0][DW-1:0] wr_data;
  logic           [NWR-1:0][NL-1:0]         wr_lane_we;
  logic           [NWR-1:0]                 wr_save;

  for (genvar p = 0; p < NFMA; p++) begin : g_fma_in
    assign wr_req[WR_FMA0+p]     = fma_wr[p].req;
    assign wr_slot[WR_FMA0+p]    = fma_wr[p].slot;
    assign wr_par[WR_FMA0+p]     = fma_wr[p].par;
    assign wr_tag[WR_FMA0+p]     = fma_wr[p].tag;
    assign wr_data[WR_FMA0+p]    = fma_wr[p].wdata;
    assign wr_lane_we[WR_FMA0+p] = fma_wr[p].lane_we;
    assign fma_wr[p].gnt         = wr_gnt[WR_FMA0+p];
  end

  assign wr_req[WR_LD]       = ld_wr.req;
  assign wr_slot[WR_LD]      = ld_wr.slot;
  assign wr_par[WR_LD]       = ld_wr.par;
  assign wr_tag[WR_LD]       = ld_wr.tag;
  assign wr_data[WR_LD]      = ld_wr.wdata;
  assign wr_lane_we[WR_LD]   = ld_wr.lane_we;
  assign ld_wr.gnt           = wr_gnt[WR_LD];

  assign wr_req[WR_DIV]      = div_wr.req;
  assign wr_slot[WR_DIV]     = div_wr.slot;
  assign wr_par[WR_DIV]      = div_wr.par;
  assign wr_tag[WR_DIV]      = div_wr.tag;
  assign wr_data[WR_DIV]     = div_wr.wdata;
  assign wr_lane_we[WR_DIV]  = div_wr.lane_we;
  assign div_wr.gnt          = wr_gnt[WR_DIV];

  assign wr_req[WR_MISC]     = misc_wr.req;
  assign wr_slot[WR_MISC]    = misc_wr.slot;
  assign wr_par[WR_MISC]     = misc_wr.par;
  assign wr_tag[WR_MISC]     = misc_wr.tag;
  assign wr_data[WR_MISC]    = misc_wr.wdata;
  assign wr_lane_we[WR_MISC] = misc_wr.lane_we;
  assign misc_wr.gnt         = wr_gnt[WR_MISC];

  logic                     sc_bank;
  logic [   AW-1:0]         sc_addr;
  logic [NBANK-1:0]         sc_gnt;
  logic [NBANK-1:0]         evt_valid;  // write event per bank (flat view)
  logic [NBANK-1:0]         save_now;  // history save per bank (flat view)
  logic [NBANK-1:0]         bank_valid;  // bank write per bank (flat view)
  logic [NBANK-1:0]         bank_rst;  // restore write per bank (flat view)
  logic [NBANK-1:0][NL-1:0] bank_we;  // bank write lane enables (flat view)

  assign sc_bank      = scrub_wr.slot[ogv_vrf_pkg::BANK_BIT];
  assign sc_addr      = scrub_wr.slot[AW:1];
  assign scrub_wr.gnt = |sc_gnt;

  for (genvar i = 0; i < NWR; i++) begin : g_slot
    assign wr_bank[i] = wr_slot[i][ogv_vrf_pkg::BANK_BIT];
    assign wr_addr[i] = wr_slot[i][AW:1];
    assign wr_save[i] = hb.save[wr_tag[i].idx];
  end

  // ---------------------------------------------------------------------------
  // VRF clear after reset
  // ---------------------------------------------------------------------------
  init_state_e          init_state_q;
  init_state_e          init_state_d;
  logic        [AW-1:0] init_addr_q;
  logic        [AW-1:0] init_addr_d;
  logic                 init_busy;

  assign init_busy = (init_state_q == INIT_CLEAR);

  always_comb begin
    init_state_d = init_state_q;
    init_addr_d  = init_addr_q;
    if (init_busy) begin
      init_addr_d = init_addr_q + 1'b1;
      if (init_addr_q == LAST_ADDR) init_state_d = INIT_DONE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      init_state_q <= INIT_CLEAR;
      init_addr_q  <= '0;
    end else begin
      init_state_q <= init_state_d;
      init_addr_q  <= init_addr_d;
    end
  end

  assign init_busy_o = init_busy;

  // ---------------------------------------------------------------------------
  // Per-bank arbitration, payload select and ECC encode
  // ---------------------------------------------------------------------------
  logic [NBANK-1:0][NWR-1:0] bank_gnt;

  for (genvar b = 0; b < NBANK; b++) begin : g_bank
    logic               [   NWR-1:0]         breq;
    logic               [   NWR-1:0]         bgnt;
    logic                                    bvalid;
    logic               [  NFIX-1:0]         fix_gnt;
    logic                                    fix_valid;
    logic               [  NARB-1:0]         arb_gnt;
    logic                                    arb_valid;
    logic                                    arb_refused;
    logic               [WAIT_W-1:0]         wait_q;
    logic               [WAIT_W-1:0]         wait_d;
    logic                                    hold_q;
    logic               [    AW-1:0]         sel_addr;
    ogv_pkg::slot_t                          sel_slot;
    logic                                    sel_par;
    ogv_pkg::tag_t                           sel_tag;
    logic               [    NL-1:0][DW-1:0] sel_data;
    logic               [    NL-1:0]         sel_we;
    logic               [    NL-1:0][DW-1:0] enc_data;
    logic                                    sel_save;
    logic                                    rst_now;
    logic                                    sc_breq;
    logic                                    save_q;
    ogv_pkg::slot_t                          save_slot_q;
    ogv_pkg::tag_t                           save_tag_q;
    logic               [    NL-1:0]         save_we_q;
    ogv_vrf_pkg::word_t [    NL-1:0]         enc_word;

    // No writer is granted while the clear runs (nothing issues then) or
    // while a history restore writes this bank (every writer is flushed).
    assign rst_now = hb.rst_valid[b] && !init_busy;

    for (genvar i = 0; i < NWR; i++) begin : g_req
      assign breq[i] = wr_req[i] && (wr_bank[i] == 1'(b)) && !init_busy && !rst_now && !flush_i;
    end
    assign sc_breq = scrub_wr.req && (sc_bank == 1'(b)) && !init_busy && !rst_now && !flush_i;

    // Fixed-latency writers first (at most one per bank by the bank phases).
    ogv_arb_fixed #(
        .N(NFIX)
    ) u_arb_fix (
        .req_i      (breq[WR_FMA0+:NFIX]),
        .gnt_o      (fix_gnt),
        .gnt_idx_o  (),
        .gnt_valid_o(fix_valid)
    );

    // Arbitrated writers round robin; the pointer moves only when one is
    // granted, so with the bank drained each waits at most NARB - 1 grants.
    ogv_arb_rr #(
        .N(NARB)
    ) u_arb_rr (
        .clk        (clk),
        .rst_ni     (rst_ni),
        .req_i      (breq[WR_ARB0+:NARB] & {NARB{!fix_valid}}),
        .adv_i      (1'b1),
        .gnt_o      (arb_gnt),
        .gnt_idx_o  (),
        .gnt_valid_o(arb_valid)
    );

    assign bgnt        = {arb_gnt, fix_gnt};
    assign bvalid      = fix_valid || arb_valid;
    // The scrubber only when no listed writer is granted this bank.
    assign sc_gnt[b]   = sc_breq && !bvalid;

    // Bounded wait: consecutive cycles in which an arbitrated writer of this
    // bank is refused (the bank taken by a fixed-latency writer). At the
    // limit the registered hold keeps issue from launching fixed-latency
    // beats into the bank; those in flight write within WB_HOLD_DRAIN
    // cycles, then the bank is free for the arbitrated writers.
    // The scrubber's refused cycles count too (it is below every arbitrated
    // writer, so an arbitrated grant still resets the count).
    assign arb_refused = ((|breq[WR_ARB0+:NARB]) || sc_breq) && !arb_valid && !sc_gnt[b];

    always_comb begin
      wait_d = '0;
      if (arb_refused) begin
        wait_d = (wait_q == WAIT_W'(ogv_pkg::WB_WAIT_LIMIT)) ? wait_q : wait_q + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_ni) begin
        wait_q <= '0;
        hold_q <= 1'b0;
      end else begin
        wait_q <= wait_d;
        hold_q <= (wait_d == WAIT_W'(ogv_pkg::WB_WAIT_LIMIT));
      end
    end

    // One-hot AND-OR select of the granted writer's payload.
    always_comb begin
      sel_addr = '0;
      sel_slot = '0;
      sel_par  = 1'b0;
      sel_tag  = '0;
      sel_data = '0;
      sel_we   = '0;
      sel_save = 1'b0;
      if (sc_gnt[b]) begin
        sel_addr = sc_addr;
        sel_data = scrub_wr.wdata;
        sel_we   = scrub_wr.lane_we;
      end
      for (int unsigned i = 0; i < NWR; i++) begin
        if (bgnt[i]) begin
          sel_save = sel_save | wr_save[i];
          sel_addr = sel_addr | wr_addr[i];
          sel_slot = sel_slot | wr_slot[i];
          sel_par  = sel_par | wr_par[i];
          sel_tag  = sel_tag | wr_tag[i];
          sel_data = sel_data | wr_data[i];
          sel_we   = sel_we | wr_lane_we[i];
        end
      end
    end

    // The clear writes zero data; its check bits come from the same encoder.
    assign enc_data = init_busy ? '0 : sel_data;

    for (genvar l = 0; l < NL; l++) begin : g_lane
      logic [CW-1:0] check;
      ogv_secded_enc u_enc (
          .data_i (enc_data[l]),
          .check_o(check)
      );
      assign enc_word[l] = {check, enc_data[l]};
    end

    // A restore writes the saved word with its stored check bits.
    assign bank_wr[b].wdata = rst_now ? hb.rst_word[b] : enc_word;
    assign bank_wr[b].valid = bvalid || sc_gnt[b] || init_busy || rst_now;
    assign bank_wr[b].addr = init_busy ? init_addr_q : (rst_now ? hb.rst_slot[b][AW:1] : sel_addr);
    assign bank_wr[b].lane_we = (init_busy || rst_now) ? '1 : sel_we;
    assign bank_valid[b] = bank_wr[b].valid;
    assign bank_we[b] = bank_wr[b].lane_we;
    assign bank_rst[b] = rst_now;
    assign save_now[b] = bvalid && sel_save;
    assign bank_wr[b].save = save_now[b];
    // A restore write puts back the VRF's marks of the lanes the saving write
    // wrote, as they were at the save (the history buffer's entry record).
    assign bank_wr[b].rst = rst_now;
    assign bank_wr[b].rst_mark_we = hb.rst_mark_we[b];
    assign bank_wr[b].rst_mark = hb.rst_mark[b];

    // Save: slot, tag and lane enables of the write now, the old word and its
    // mark (lane words already reported uncorrectable) from the VRF next.
    always_ff @(posedge clk) begin
      if (!rst_ni) save_q <= 1'b0;
      else save_q <= bvalid && sel_save;
    end

    always_ff @(posedge clk) begin
      if (bvalid && sel_save) begin
        save_slot_q <= sel_slot;
        save_tag_q  <= sel_tag;
        save_we_q   <= sel_we;
      end
    end

    // old_rep is the mark the cycle after a save (push) and the cycle after
    // a restore write (rst_rep); a bank never does both in one cycle, as no
    // writer is granted from the flush on.
    assign hb.push_valid[b] = save_q;
    assign hb.push_slot[b]  = save_slot_q;
    assign hb.push_tag[b]   = save_tag_q;
    assign hb.push_we[b]    = save_we_q;
    assign hb.push_word[b]  = bank_wr[b].old_word;
    assign hb.push_rep[b]   = bank_wr[b].old_rep;
    assign hb.rst_rep[b]    = bank_wr[b].old_rep;

    assign evt_valid[b]     = bvalid;
    assign wr_evt[b].valid  = evt_valid[b];
    assign wr_evt[b].slot   = sel_slot;
    assign wr_evt[b].par    = sel_par;
    assign wr_evt[b].tag    = sel_tag;
    assign wr_evt[b].hold   = hold_q;

    assign bank_gnt[b]      = bgnt;
  end

  always_comb begin
    wr_gnt = '0;
    for (int unsigned b = 0; b < NBANK; b++) wr_gnt = wr_gnt | bank_gnt[b];
  end

endmodule
