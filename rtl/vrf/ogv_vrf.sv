// ogv_vrf: vector register file: banks, read-port routing and arbitration,
// SECDED-corrected read data, ECC fault reports, ECC error injection, the
// background scrubber (ogv_vrf_scrub) and the reported-since-written marks.
// Function : NBANK banks (bank = slot % 2, word = slot / 2), each with three
//            FMA read ports and one shared port (ogv_vrf_bank). FMA port
//            fma_rd[3p+k] goes to port k of its slot's bank, always granted
//            (the issue bank phase keeps pipes apart); shared clients sh_rd[c]
//            are arbitrated round-robin per bank. Bank writes come from the
//            writeback network (bank_wr), an armed injection XORed into the
//            next written word of its lane; bank_wr.save reads the old word on
//            the history port (old_word raw; old_rep, also after a restore
//            write: ogv_vrf_ue_mark). ECC_UE reports once per reading
//            instruction (read tag; alloc clears its record; orphaned reads
//            report nothing), counted (ogv_vrf_ue_report). The scrubber reads
//            a shared port no client requests and writes back on scrub_wr.
// Latency  : gnt in the request cycle; rdata/ce/ue the cycle after; ecc_ce and
//            a first ecc_ue two cycles after the request (registered);
//            inj_applied_o the cycle after the injected write; old_word and
//            old_rep the cycle after save (old_rep also after rst).
// Handshake: shared clients hold req, slot and tag until gnt (combinational).
module ogv_vrf #(
    parameter ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE
) (
    // clock and reset
    input  logic                  clk,
    input  logic                  rst_ni,
    // FMA read ports: pipe p operand k at index 3p+k
           ogv_vrf_rd_if.vrf      fma_rd       [CFG.nfma*CFG.nread_fma],
    // shared read ports: 0 store data, 1 load merge, 2 divide, 3 misc
           ogv_vrf_rd_if.vrf      sh_rd        [      ogv_vrf_pkg::NSH],
    // completion-queue allocations (clear the tag's ECC_UE record)
           ogv_alloc_if.mon       alloc,
    // bank writes from the writeback network
           ogv_vrf_bank_if.vrf    bank_wr      [             CFG.nbank],
    // fault reports to the safety manager
           ogv_fault_if.src       ecc_ce,
           ogv_fault_if.src       ecc_ue,
    // uncorrectable word found by a history restore (merged into ecc_ue)
           ogv_fault_if.dst       hb_ue,
    // ECC error injection
    input  ogv_vrf_pkg::vrf_inj_t inj_i,
    output logic                  inj_applied_o,
    // scrubber: configuration and status, write-back, pause and idle
           ogv_scrub_if.vrf       scrub,
           ogv_vrf_wr_if.client   scrub_wr,
    input  logic                  scrub_pause_i,
    output logic                  scrub_idle_o
);

  localparam int unsigned NL = CFG.nlanes;
  localparam int unsigned NFMA = CFG.nfma;
  localparam int unsigned NBANK = CFG.nbank;
  localparam int unsigned NRF = CFG.nread_fma;  // FMA read ports per bank
  localparam int unsigned NREAD = NRF + 1;  // plus the shared port
  localparam int unsigned SH_PORT = NRF;  // bank port index of the shared port
  localparam int unsigned NFP = NFMA * NRF;  // FMA client ports
  localparam int unsigned NSH = ogv_vrf_pkg::NSH;
  localparam int unsigned DEPTH = ogv_pkg::bank_depth(CFG);
  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned DW = ogv_pkg::LANE_W;
  localparam int unsigned BW = ogv_pkg::beat_w(CFG);
  localparam int unsigned LIW = ogv_vrf_pkg::LANE_IDX_W;
  localparam int unsigned QD = ogv_vrf_pkg::SCRUB_QDEPTH;
  localparam int unsigned NBP = NBANK * NREAD;  // decoded bank read ports
  localparam int unsigned IW = $clog2(CFG.cq_depth);  // completion-queue index

  if (!ogv_pkg::cfg_legal(CFG) || NBANK != 2 || NRF != 3 || DEPTH < 2) begin : g_chk
    $fatal(1, "ogv_vrf: illegal configuration (two banks and three FMA ports per bank)");
  end
  if (ogv_vrf_pkg::ADDR_LSB + AW > ogv_pkg::SLOT_W) begin : g_chk_slot
    $fatal(1, "ogv_vrf: the bank word address does not fit in a slot");
  end

  // ---------------------------------------------------------------------------
  // Flat views of the client ports
  // ---------------------------------------------------------------------------
  logic           [NFP-1:0]         fma_req;
  ogv_pkg::slot_t [NFP-1:0]         fma_slot;
  logic           [NFP-1:0]         fma_bank;
  logic           [NFP-1:0][AW-1:0] fma_addr;
  logic           [NSH-1:0]         sh_req;
  ogv_pkg::slot_t [NSH-1:0]         sh_slot;
  logic           [NSH-1:0]         sh_bank;
  logic           [NSH-1:0][AW-1:0] sh_addr;
  logic           [NSH-1:0]         sh_gnt;
  logic           [NFP-1:0][IW-1:0] fma_idx;
  logic           [NFP-1:0]         fma_orphan;
  ogv_pkg::tag_t  [NSH-1:0]         sh_tag;
  logic           [NSH-1:0][IW-1:0] sh_idx;
  logic           [NSH-1:0]         sh_orphan;

  for (genvar i = 0; i < NFP; i++) begin : g_fma_in
    assign fma_req[i]    = fma_rd[i].req;
    assign fma_idx[i]    = fma_rd[i].tag.idx[IW-1:0];
    assign fma_orphan[i] = fma_rd[i].orphan;
    assign fma_slot[i]   = fma_rd[i].slot;
    assign fma_bank[i]   = fma_rd[i].slot[ogv_vrf_pkg::BANK_BIT];
    assign fma_addr[i]   = fma_rd[i].slot[ogv_vrf_pkg::ADDR_LSB+:AW];
    assign fma_rd[i].gnt = fma_rd[i].req;
  end

  for (genvar c = 0; c < NSH; c++) begin : g_sh_in
    assign sh_req[c]    = sh_rd[c].req;
    assign sh_tag[c]    = sh_rd[c].tag;
    assign sh_idx[c]    = sh_tag[c].idx[IW-1:0];
    assign sh_orphan[c] = sh_rd[c].orphan;
    assign sh_slot[c]   = sh_rd[c].slot;
    assign sh_bank[c]   = sh_rd[c].slot[ogv_vrf_pkg::BANK_BIT];
    assign sh_addr[c]   = sh_rd[c].slot[ogv_vrf_pkg::ADDR_LSB+:AW];
    assign sh_rd[c].gnt = sh_gnt[c];
  end

  // Scrubber read request (from its flops) and its grant per bank.
  logic                       sc_rd_req;
  ogv_pkg::slot_t             sc_rd_slot;
  logic                       sc_rd_force;
  logic           [NBANK-1:0] sc_take;
  logic                       sc_bank;
  logic           [   AW-1:0] sc_addr;

  assign sc_bank = sc_rd_slot[ogv_vrf_pkg::BANK_BIT];
  assign sc_addr = sc_rd_slot[ogv_vrf_pkg::ADDR_LSB+:AW];

  // ---------------------------------------------------------------------------
  // Per-bank read-port routing and shared-port arbitration
  // ---------------------------------------------------------------------------
  logic [NBANK-1:0][NREAD-1:0]                 bank_re;
  logic [NBANK-1:0][NREAD-1:0][AW-1:0]         bank_raddr;
  logic [NBANK-1:0][NREAD-1:0][NL-1:0][DW-1:0] bank_rdata;
  logic [NBANK-1:0][NREAD-1:0][NL-1:0]         bank_ce;
  logic [NBANK-1:0][NREAD-1:0][NL-1:0]         bank_ue;
  logic [NBANK-1:0][  NSH-1:0]                 sh_bank_gnt;
  logic [NBANK-1:0][NREAD-1:0][IW-1:0]         bank_idx;  // the reading instruction's tag
  logic [NBANK-1:0][NREAD-1:0]                 bank_orphan;  // the read is orphaned

  for (genvar b = 0; b < NBANK; b++) begin : g_route
    // FMA ports: at most one pipe per bank port (asserted in ogv_vrf_chk).
    for (genvar k = 0; k < NRF; k++) begin : g_fport
      logic [NFMA-1:0] sel;
      logic [  AW-1:0] addr;
      logic [  IW-1:0] idx;
      logic            orphan;
      always_comb begin
        addr   = '0;
        idx    = '0;
        orphan = 1'b0;
        for (int unsigned p = 0; p < NFMA; p++) begin
          sel[p] = fma_req[p*NRF+k] && (fma_bank[p*NRF+k] == 1'(b));
          if (sel[p]) begin
            addr   = addr | fma_addr[p*NRF+k];
            idx    = idx | fma_idx[p*NRF+k];
            orphan = orphan | fma_orphan[p*NRF+k];
          end
        end
      end
      assign bank_raddr[b][k]  = addr;
      assign bank_re[b][k]     = |sel;
      assign bank_idx[b][k]    = idx;
      assign bank_orphan[b][k] = orphan;
    end

    // Shared port: round-robin among the clients whose slot is in this bank.
    // The scrubber takes the port in a cycle no client requests the bank, or
    // when its registered force bit says it has waited its bound; then no
    // client is granted and the round-robin pointer stays.
    logic [NSH-1:0] sh_breq;
    logic [NSH-1:0] sh_bgnt;
    logic           sh_bvalid;
    logic [ AW-1:0] sh_baddr;
    logic [ IW-1:0] sh_bidx;
    logic           sh_borphan;
    logic           sc_breq;
    logic           sc_forced;

    for (genvar c = 0; c < NSH; c++) begin : g_sh_req
      assign sh_breq[c] = sh_req[c] && (sh_bank[c] == 1'(b));
    end

    assign sc_breq    = sc_rd_req && (sc_bank == 1'(b));
    assign sc_forced  = sc_breq && sc_rd_force;
    assign sc_take[b] = sc_breq && (sc_rd_force || (sh_breq == '0));

    ogv_arb_rr #(
        .N(NSH)
    ) u_sh_arb (
        .clk        (clk),
        .rst_ni     (rst_ni),
        .req_i      (sh_breq & {NSH{!sc_forced}}),
        .adv_i      (1'b1),
        .gnt_o      (sh_bgnt),
        .gnt_idx_o  (),
        .gnt_valid_o(sh_bvalid)
    );

    // The tag and orphan bit follow the client granted on the port.
    always_comb begin
      sh_baddr   = '0;
      sh_bidx    = '0;
      sh_borphan = 1'b0;
      for (int unsigned c = 0; c < NSH; c++) begin
        if (sh_bgnt[c]) begin
          sh_baddr   = sh_baddr | sh_addr[c];
          sh_bidx    = sh_bidx | sh_idx[c];
          sh_borphan = sh_borphan | sh_orphan[c];
        end
      end
    end

    assign sh_bank_gnt[b]          = sh_bgnt;
    assign bank_idx[b][SH_PORT]    = sh_bidx;
    assign bank_orphan[b][SH_PORT] = sh_borphan;
    assign bank_raddr[b][SH_PORT]  = sc_take[b] ? sc_addr : sh_baddr;
    assign bank_re[b][SH_PORT]     = sh_bvalid || sc_take[b];
  end

  // A client's slot is in one bank, so at most one bank grants it.
  always_comb begin
    sh_gnt = '0;
    for (int unsigned b = 0; b < NBANK; b++) sh_gnt = sh_gnt | sh_bank_gnt[b];
  end

  // ---------------------------------------------------------------------------
  // Error injection: armed by a request, applied to the next written word of
  // its lane (lowest bank first when both banks write that lane), then cleared.
  // ---------------------------------------------------------------------------
  logic                                   inj_accept;
  logic                                   inj_armed_q;
  logic                                   inj_armed_d;
  logic               [   NL-1:0]         inj_lane_oh;
  logic               [   NL-1:0]         inj_lane_q;  // one-hot lane of the armed injection
  ogv_vrf_pkg::word_t                     inj_flip_q;
  logic               [NBANK-1:0]         inj_bank_hit;
  logic               [NBANK-1:0]         inj_apply;
  logic                                   inj_applied_q;
  logic               [NBANK-1:0][NL-1:0] bank_we;
  ogv_vrf_pkg::word_t [NBANK-1:0][NL-1:0] bank_wdata;

  // A lane index at or above nlanes names no lane: the request is ignored.
  always_comb begin
    for (int unsigned l = 0; l < NL; l++) inj_lane_oh[l] = (inj_i.lane == LIW'(l));
  end
  assign inj_accept = inj_i.valid && (|inj_lane_oh);

  logic [NBANK-1:0]         bank_wr_valid;
  logic [NBANK-1:0][AW-1:0] bank_wr_addr;

  for (genvar b = 0; b < NBANK; b++) begin : g_inj_hit
    assign bank_wr_valid[b] = bank_wr[b].valid;
    assign bank_wr_addr[b]  = bank_wr[b].addr;
    assign bank_we[b]       = bank_wr[b].lane_we & {NL{bank_wr[b].valid}};
    assign inj_bank_hit[b]  = inj_armed_q && (|(bank_we[b] & inj_lane_q));
  end

  // Lowest bank with a hit takes the injection.
  ogv_arb_fixed #(
      .N(NBANK)
  ) u_inj_sel (
      .req_i      (inj_bank_hit),
      .gnt_o      (inj_apply),
      .gnt_idx_o  (),
      .gnt_valid_o()
  );

  for (genvar b = 0; b < NBANK; b++) begin : g_wdata
    for (genvar l = 0; l < NL; l++) begin : g_lane
      logic hit;
      assign hit              = inj_apply[b] && inj_lane_q[l];
      assign bank_wdata[b][l] = bank_wr[b].wdata[l] ^ (hit ? inj_flip_q : '0);
    end
  end

  // A new request replaces a pending one; one applied in the same cycle is done.
  always_comb begin
    inj_armed_d = inj_armed_q;
    if (|inj_apply) inj_armed_d = 1'b0;
    if (inj_accept) inj_armed_d = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      inj_armed_q   <= 1'b0;
      inj_applied_q <= 1'b0;
    end else begin
      inj_armed_q   <= inj_armed_d;
      inj_applied_q <= |inj_apply;
    end
  end

  always_ff @(posedge clk) begin
    if (inj_accept) begin
      inj_lane_q <= inj_lane_oh;
      inj_flip_q <= inj_i.flip;
    end
  end

  assign inj_applied_o = inj_applied_q;

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < NBANK; b++) begin : g_bank
    ogv_vrf_bank #(
        .CFG  (CFG),
        .NREAD(NREAD)
    ) u_bank (
        .clk     (clk),
        .we_i    (bank_we[b]),
        .waddr_i (bank_wr[b].addr),
        .wdata_i (bank_wdata[b]),
        .re_i    (bank_re[b]),
        .raddr_i (bank_raddr[b]),
        .rdata_o (bank_rdata[b]),
        .ce_o    (bank_ce[b]),
        .ue_o    (bank_ue[b]),
        .hre_i   (bank_wr[b].save),
        .hraddr_i(bank_wr[b].addr),
        .hraw_o  (bank_wr[b].old_word)
    );
  end

  // ---------------------------------------------------------------------------
  // Read data return: the cycle after the request, from the bank and port the
  // request used. ce/ue are qualified by the registered grant.
  // ---------------------------------------------------------------------------
  logic [  NFP-1:0]            fma_vld_q;
  logic [  NFP-1:0]            fma_bank_q;
  logic [  NSH-1:0]            sh_vld_q;
  logic [  NSH-1:0]            sh_bank_q;
  logic [NBANK-1:0][NREAD-1:0] bank_re_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      fma_vld_q <= '0;
      sh_vld_q  <= '0;
      bank_re_q <= '0;
    end else begin
      fma_vld_q <= fma_req;
      sh_vld_q  <= sh_gnt;
      bank_re_q <= bank_re;
    end
  end

  for (genvar i = 0; i < NFP; i++) begin : g_fma_bank_q
    always_ff @(posedge clk) begin
      if (fma_req[i]) fma_bank_q[i] <= fma_bank[i];
    end
  end

  for (genvar c = 0; c < NSH; c++) begin : g_sh_bank_q
    always_ff @(posedge clk) begin
      if (sh_gnt[c]) sh_bank_q[c] <= sh_bank[c];
    end
  end

  logic [NFP-1:0][NL-1:0] fma_ue;
  logic [NSH-1:0][NL-1:0] sh_ue;

  for (genvar i = 0; i < NFP; i++) begin : g_fma_out
    localparam int unsigned K = i % NRF;  // bank port of this operand
    assign fma_ue[i]       = bank_ue[fma_bank_q[i]][K] & {NL{fma_vld_q[i]}};
    assign fma_rd[i].rdata = BW'(bank_rdata[fma_bank_q[i]][K]);
    assign fma_rd[i].ce    = bank_ce[fma_bank_q[i]][K] & {NL{fma_vld_q[i]}};
    assign fma_rd[i].ue    = fma_ue[i];
  end

  for (genvar c = 0; c < NSH; c++) begin : g_sh_out
    assign sh_ue[c]       = bank_ue[sh_bank_q[c]][SH_PORT] & {NL{sh_vld_q[c]}};
    assign sh_rd[c].rdata = BW'(bank_rdata[sh_bank_q[c]][SH_PORT]);
    assign sh_rd[c].ce    = bank_ce[sh_bank_q[c]][SH_PORT] & {NL{sh_vld_q[c]}};
    assign sh_rd[c].ue    = sh_ue[c];
  end

  // ---------------------------------------------------------------------------
  // Scrubber: its C1 read data, the pending slots, the read-correct push
  // ---------------------------------------------------------------------------
  logic           [NBANK-1:0]                    sc_rd_q;  // C1: shared port read by the scrubber
  logic           [NBANK-1:0][NREAD-1:0][AW-1:0] raddr_q;  // C1: word address of each port
  logic           [NBANK-1:0][NREAD-1:0]         inst_q;  // C1: the port read for an instruction
  logic           [NBANK-1:0][NREAD-1:0][IW-1:0] idx_q;  // C1: the reading instruction's tag
  logic           [NBANK-1:0][NREAD-1:0]         orphan_q;  // C1: the read is orphaned
  logic           [NBANK-1:0][NREAD-1:0]         live_q;  // C1: instruction read, not orphaned
  logic           [NBANK-1:0][NREAD-1:0]         mark_q;  // C1: the port's read sets marks
  logic           [NBANK-1:0][NREAD-1:0][NL-1:0] ue_rep;  // C1: its uncorrectable lanes
  logic           [NBANK-1:0][NREAD-1:0]         pend_hit;  // C1: the port's slot is pending
  logic           [   QD+1:0]                    pend_valid;
  ogv_pkg::slot_t [   QD+1:0]                    pend_slot;
  logic                                          sc_bank_q;
  logic                                          sc_walk;
  logic           [  NBP-1:0]                    push_cand;
  logic           [  NBP-1:0]                    push_oh;
  ogv_pkg::slot_t [  NBP-1:0]                    port_slot;
  logic                                          push_valid;
  ogv_pkg::slot_t                                push_slot;
  logic           [   NL-1:0]                    sc_ce;
  logic           [   NL-1:0]                    sc_ue;
  logic           [   BW-1:0]                    sc_rdata;
  logic                                          sc_pend;

  always_ff @(posedge clk) begin
    if (!rst_ni) sc_rd_q <= '0;
    else sc_rd_q <= sc_take;
  end

  for (genvar b = 0; b < NBANK; b++) begin : g_raddr_q
    for (genvar p = 0; p < NREAD; p++) begin : g_port
      always_ff @(posedge clk) begin
        if (bank_re[b][p]) begin
          raddr_q[b][p]  <= bank_raddr[b][p];
          idx_q[b][p]    <= bank_idx[b][p];
          orphan_q[b][p] <= bank_orphan[b][p];
        end
      end

      // Slot read by this port in the previous cycle, and whether it is pending.
      always_comb begin
        port_slot[b*NREAD+p]                            = '0;
        port_slot[b*NREAD+p][ogv_vrf_pkg::BANK_BIT]     = 1'(b);
        port_slot[b*NREAD+p][ogv_vrf_pkg::ADDR_LSB+:AW] = raddr_q[b][p];
        pend_hit[b][p]                                  = 1'b0;
        for (int unsigned i = 0; i <= QD + 1; i++) begin
          if (pend_valid[i] && pend_slot[i] == port_slot[b*NREAD+p]) pend_hit[b][p] = 1'b1;
        end
      end

      // The reads that set the marks: instruction reads that are not
      // orphaned and, on the shared port, the scrubber's walk reads.
      if (p == SH_PORT) begin : g_sh
        assign inst_q[b][p] = bank_re_q[b][p] && !sc_rd_q[b];
        assign mark_q[b][p] = live_q[b][p] || (sc_rd_q[b] && sc_walk);
      end else begin : g_fma
        assign inst_q[b][p] = bank_re_q[b][p];
        assign mark_q[b][p] = live_q[b][p];
      end
      assign live_q[b][p]         = inst_q[b][p] && !orphan_q[b][p];
      assign ue_rep[b][p]         = bank_ue[b][p] & {NL{mark_q[b][p]}};

      // An instruction read that corrected a word not yet pending.
      assign push_cand[b*NREAD+p] = inst_q[b][p] && (|bank_ce[b][p]) && !pend_hit[b][p];
    end
  end

  // One push per cycle: the first candidate (bank 0 then bank 1, port order).
  ogv_arb_fixed #(
      .N(NBP)
  ) u_push_first (
      .req_i      (push_cand),
      .gnt_o      (push_oh),
      .gnt_idx_o  (),
      .gnt_valid_o(push_valid)
  );

  always_comb begin
    push_slot = '0;
    for (int unsigned i = 0; i < NBP; i++) begin
      if (push_oh[i]) push_slot = push_slot | port_slot[i];
    end
  end

  // The scrubber's read data: the shared port of the bank it read.
  assign sc_bank_q = sc_rd_q[1];
  assign sc_rdata  = BW'(bank_rdata[sc_bank_q][SH_PORT]);
  assign sc_ce     = bank_ce[sc_bank_q][SH_PORT] & {NL{|sc_rd_q}};
  assign sc_ue     = bank_ue[sc_bank_q][SH_PORT] & {NL{|sc_rd_q}};
  assign sc_pend   = pend_hit[sc_bank_q][SH_PORT];

  ogv_vrf_scrub #(
      .CFG(CFG)
  ) u_scrub (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .cfg_i         (scrub.cfg),
      .status_o      (scrub.status),
      .pause_i       (scrub_pause_i),
      .idle_o        (scrub_idle_o),
      .rd_req_o      (sc_rd_req),
      .rd_slot_o     (sc_rd_slot),
      .rd_force_o    (sc_rd_force),
      .rd_gnt_i      (|sc_take),
      .rd_data_i     (sc_rdata),
      .rd_ce_i       (sc_ce),
      .rd_ue_i       (sc_ue),
      .rd_pend_i     (sc_pend),
      .rd_walk_o     (sc_walk),
      .bank_valid_i  (bank_wr_valid),
      .bank_addr_i   (bank_wr_addr),
      .bank_lane_we_i(bank_we),
      .push_valid_i  (push_valid),
      .push_slot_i   (push_slot),
      .pend_valid_o  (pend_valid),
      .pend_slot_o   (pend_slot),
      .wr_req_o      (scrub_wr.req),
      .wr_slot_o     (scrub_wr.slot),
      .wr_data_o     (scrub_wr.wdata),
      .wr_lane_we_o  (scrub_wr.lane_we),
      .wr_gnt_i      (scrub_wr.gnt)
  );

  // The scrubber's write is no instruction's: no generation, no tag.
  assign scrub_wr.par = 1'b0;
  assign scrub_wr.tag = '0;

  // ---------------------------------------------------------------------------
  // Reported-since-written marks per bank (ogv_vrf_ue_mark): set by the
  // uncorrectable lanes of the reads that the ECC_UE report covers (ue_rep),
  // cleared by every bank write; a restore write puts back the marks of the
  // save (rst_mark on the lanes rst_mark_we) and keeps the others. Returned
  // with the old word of a save and after a restore write (bank_wr.old_rep).
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < NBANK; b++) begin : g_mark
    ogv_vrf_ue_mark #(
        .CFG  (CFG),
        .NREAD(NREAD)
    ) u_mark (
        .clk          (clk),
        .rst_ni       (rst_ni),
        .we_i         (bank_we[b]),
        .waddr_i      (bank_wr[b].addr),
        .save_i       (bank_wr[b].save),
        .rst_i        (bank_wr[b].rst),
        .rst_mark_we_i(bank_wr[b].rst_mark_we),
        .rst_mark_i   (bank_wr[b].rst_mark),
        .rep_i        (ue_rep[b]),
        .rep_addr_i   (raddr_q[b]),
        .old_rep_o    (bank_wr[b].old_rep)
    );
  end

  // ---------------------------------------------------------------------------
  // ECC_UE report (ogv_vrf_ue_report): once per reading instruction, from the
  // per-port lanes ue_rep (those of the live reads make the instruction
  // reports, the scrubber's port those of its walk read), plus the restore's
  // report; several new reports of a cycle are counted and leave one a cycle.
  // ---------------------------------------------------------------------------
  logic [NL-1:0] ue_walk;  // C1: uncorrectable lanes of a walk read

  always_comb begin
    ue_walk = '0;
    for (int unsigned b = 0; b < NBANK; b++) begin
      ue_walk = ue_walk | (ue_rep[b][SH_PORT] & {NL{sc_rd_q[b]}});
    end
  end

  logic                           alloc_valid;
  logic                           alloc_ready;
  logic                 [ IW-1:0] alloc_idx;
  logic                           hb_ue_valid;
  logic                 [LIW-1:0] hb_ue_lane;
  logic                           ue_valid;
  logic                 [LIW-1:0] ue_lane;
  logic                           ue_sub;
  ogv_pkg::fault_info_t           ue_info;

  assign alloc_valid = alloc.valid;
  assign alloc_ready = alloc.ready;
  assign alloc_idx   = alloc.tag.idx[IW-1:0];
  assign hb_ue_valid = hb_ue.valid;
  assign hb_ue_lane  = LIW'(hb_ue.info.lane);

  ogv_vrf_ue_report #(
      .CFG  (CFG),
      .NPORT(NBP)
  ) u_ue_report (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .alloc_i    (alloc_valid && alloc_ready),
      .alloc_idx_i(alloc_idx),
      .live_i     (live_q),
      .idx_i      (idx_q),
      .ue_i       (ue_rep),
      .walk_ue_i  (ue_walk),
      .hb_valid_i (hb_ue_valid),
      .hb_lane_i  (hb_ue_lane),
      .valid_o    (ue_valid),
      .lane_o     (ue_lane),
      .sub_o      (ue_sub)
  );

  always_comb begin
    ue_info      = '0;
    ue_info.src  = ogv_pkg::FSRC_ECC_UE;
    ue_info.lane = $bits(ue_info.lane)'(ue_lane);
    ue_info.sub  = ue_sub;
  end

  assign ecc_ue.valid = ue_valid;
  assign ecc_ue.info  = ue_info;

  // ---------------------------------------------------------------------------
  // ECC_CE report: any granted read that corrected a word, lowest lane. A
  // corrected word in a pending slot (queued or being written back) is not
  // reported again; the scrubber's re-read of a queued slot reports nothing;
  // its walk read reports, with info.sub = 1 when no instruction read
  // contributes to the report.
  // ---------------------------------------------------------------------------
  localparam int unsigned LW = (NL > 1) ? $clog2(NL) : 1;

  logic                 [NL-1:0] ce_lane;
  logic                 [NL-1:0] ce_inst;
  logic                 [NL-1:0] ce_scrub;
  logic                 [LW-1:0] ce_lane_idx;
  logic                          ce_any;
  logic                          ce_valid_q;
  logic                 [LW-1:0] ce_lane_q;
  logic                          ce_sub_q;
  ogv_pkg::fault_info_t          ce_info;

  always_comb begin
    ce_inst = '0;
    for (int unsigned b = 0; b < NBANK; b++) begin
      for (int unsigned p = 0; p < NREAD; p++) begin
        ce_inst = ce_inst | (bank_ce[b][p] & {NL{inst_q[b][p] && !pend_hit[b][p]}});
      end
    end
  end

  assign ce_scrub = sc_ce & {NL{sc_walk && !sc_pend}};
  assign ce_lane  = ce_inst | ce_scrub;

  ogv_arb_fixed #(
      .N(NL)
  ) u_ce_first (
      .req_i      (ce_lane),
      .gnt_o      (),
      .gnt_idx_o  (ce_lane_idx),
      .gnt_valid_o(ce_any)
  );

  always_ff @(posedge clk) begin
    if (!rst_ni) ce_valid_q <= 1'b0;
    else ce_valid_q <= ce_any;
  end

  always_ff @(posedge clk) begin
    if (ce_any) begin
      ce_lane_q <= ce_lane_idx;
      ce_sub_q  <= (ce_inst == '0);
    end
  end

  always_comb begin
    ce_info      = '0;
    ce_info.src  = ogv_pkg::FSRC_ECC_CE;
    ce_info.lane = $bits(ce_info.lane)'(ce_lane_q);
    ce_info.sub  = ce_sub_q;
  end

  assign ecc_ce.valid = ce_valid_q;
  assign ecc_ce.info  = ce_info;

endmodule
