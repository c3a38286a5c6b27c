// ogv_vrf_scrub: background ECC scrubber of the vector register file.
// Function : walks slot 0 .. NSLOT-1 (one walk read per interval tick, ticks
//            every max(cfg.interval, SCRUB_MIN_INTERVAL) cycles) and re-reads
//            the slots that instruction reads corrected (read-correct queue,
//            served first). A read's corrected lane words are written back
//            (wr_*) through the writeback network as its lowest-priority
//            writer, minus every lane that any bank write touched since the
//            read's grant (bank_*: watched from the grant cycle on). Walk
//            reads count corrected and uncorrectable words; the unit reports
//            them. One word at a time: no read starts while a write-back waits.
// Latency  : read request from a flop the cycle after the tick; data the
//            cycle after the grant (C1); write-back request from C2.
// Handshake: rd_req_o/rd_slot_o held until rd_gnt_i; rd_force_o (a flop) asks
//            for the port after SCRUB_WAIT_LIMIT refused cycles. wr_req_o held
//            with slot and data until wr_gnt_i; its lane enables only narrow,
//            and it is withdrawn when none is left. push_valid_i is a
//            one-cycle request (ignored when full, disabled or pending).
module ogv_vrf_scrub #(
    parameter  ogv_pkg::cfg_t CFG   = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NL    = CFG.nlanes,
    localparam int unsigned   NBANK = CFG.nbank,
    localparam int unsigned   AW    = $clog2(ogv_pkg::bank_depth(CFG)),
    localparam int unsigned   BW    = ogv_pkg::beat_w(CFG),
    localparam int unsigned   QD    = ogv_vrf_pkg::SCRUB_QDEPTH
) (
    // clock and reset
    input  logic                                       clk,
    input  logic                                       rst_ni,
    // applied configuration and status (register block)
    input  ogv_pkg::scrub_cfg_t                        cfg_i,
    output ogv_pkg::scrub_status_t                     status_o,
    // no read starts while high (VRF clear after reset, quiesce)
    input  logic                                       pause_i,
    output logic                                       idle_o,
    // read on the shared port of the slot's bank
    output logic                                       rd_req_o,
    output ogv_pkg::slot_t                             rd_slot_o,
    output logic                                       rd_force_o,
    input  logic                                       rd_gnt_i,
    // C1 of a granted read: corrected data, per-lane status, slot pending
    input  logic                   [   BW-1:0]         rd_data_i,
    input  logic                   [   NL-1:0]         rd_ce_i,
    input  logic                   [   NL-1:0]         rd_ue_i,
    input  logic                                       rd_pend_i,
    // C1 of the scrub read is a walk read (the unit reports it)
    output logic                                       rd_walk_o,
    // bank write ports (every writer), watched for the no-newer-writer rule
    input  logic                   [NBANK-1:0]         bank_valid_i,
    input  logic                   [NBANK-1:0][AW-1:0] bank_addr_i,
    input  logic                   [NBANK-1:0][NL-1:0] bank_lane_we_i,
    // instruction read that corrected a word (C1), not pending
    input  logic                                       push_valid_i,
    input  ogv_pkg::slot_t                             push_slot_i,
    // pending slots (queue, write-back, the last write-back), from flops
    output logic                   [   QD+1:0]         pend_valid_o,
    output ogv_pkg::slot_t         [   QD+1:0]         pend_slot_o,
    // write-back to the writeback network (lowest-priority writer)
    output logic                                       wr_req_o,
    output ogv_pkg::slot_t                             wr_slot_o,
    output logic                   [   BW-1:0]         wr_data_o,
    output logic                   [   NL-1:0]         wr_lane_we_o,
    input  logic                                       wr_gnt_i
);

  localparam int unsigned NSLOT = ogv_pkg::nslot(CFG);
  localparam int unsigned IW = ogv_pkg::SCRUB_IVL_W;
  localparam int unsigned PW = ogv_pkg::SCRUB_PASS_W;
  localparam int unsigned CNTW = ogv_pkg::SCRUB_CNT_W;
  localparam int unsigned WL = ogv_vrf_pkg::SCRUB_WAIT_LIMIT;
  localparam int unsigned WW = $clog2(WL + 1);
  localparam logic [IW-1:0] MIN_IVL = IW'(ogv_vrf_pkg::SCRUB_MIN_INTERVAL);
  localparam ogv_pkg::slot_t LAST_SLOT = ogv_pkg::slot_t'(NSLOT - 1);

  if (NBANK != 2 || QD < 1 || WL < 1 || ogv_vrf_pkg::SCRUB_MIN_INTERVAL < WL + 3) begin : g_chk
    $fatal(1, "ogv_vrf_scrub: two banks, a queue and an interval above the wait bound needed");
  end
  if (NSLOT > (1 << ogv_pkg::SCRUB_POS_W) || NL > 8) begin : g_chk_pos
    $fatal(1, "ogv_vrf_scrub: the slot count does not fit the position field");
  end

  // Scrubber state: idle, read requested, read data (C1), write-back waiting.
  typedef enum logic [1:0] {
    SC_IDLE = 2'd0,
    SC_READ = 2'd1,
    SC_DATA = 2'd2,
    SC_WB   = 2'd3
  } sc_state_e;

  // ---------------------------------------------------------------------------
  // Interval ticks: every max(interval, MIN) cycles while enabled
  // ---------------------------------------------------------------------------
  logic          en;
  logic [IW-1:0] ivl_last_q;  // effective interval - 1 (registered)
  logic [IW-1:0] ivl_cnt_q;
  logic          tick;
  logic          due_q;
  logic          due_d;

  assign en = cfg_i.en;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      ivl_last_q <= MIN_IVL - 1'b1;
    end else begin
      ivl_last_q <= ((cfg_i.interval < MIN_IVL) ? MIN_IVL : cfg_i.interval) - 1'b1;
    end
  end

  assign tick = en && (ivl_cnt_q >= ivl_last_q);

  always_ff @(posedge clk) begin
    if (!rst_ni || !en || tick) ivl_cnt_q <= '0;
    else ivl_cnt_q <= ivl_cnt_q + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Read-correct queue: QD slots in arrival order, entry 0 the oldest. An
  // entry stays until its write-back is written or withdrawn (pop).
  // ---------------------------------------------------------------------------
  logic           [QD-1:0] q_valid_q;
  ogv_pkg::slot_t [QD-1:0] q_slot_q;
  logic           [QD-1:0] q_valid_d;
  ogv_pkg::slot_t [QD-1:0] q_slot_d;
  logic                    q_pop;
  logic                    q_push;
  logic                    q_full;
  logic           [QD-1:0] q_valid_q_pop;

  assign q_full        = q_valid_q[QD-1];
  assign q_push        = en && push_valid_i && !q_full;

  // Valid entries after the pop, before the push.
  assign q_valid_q_pop = q_pop ? (q_valid_q >> 1) : q_valid_q;

  always_comb begin
    q_valid_d = q_valid_q;
    q_slot_d  = q_slot_q;
    if (q_pop) begin
      for (int unsigned i = 0; i + 1 < QD; i++) begin
        q_valid_d[i] = q_valid_q[i+1];
        q_slot_d[i]  = q_slot_q[i+1];
      end
      q_valid_d[QD-1] = 1'b0;
    end
    // The push goes to the first free entry after the pop (entries are
    // contiguous from 0, so that is the entry after the last valid one).
    if (q_push) begin
      for (int unsigned i = 0; i < QD; i++) begin
        if (!q_valid_q_pop[i] && (i == 0 || q_valid_q_pop[i-1])) begin
          q_valid_d[i] = 1'b1;
          q_slot_d[i]  = push_slot_i;
        end
      end
    end
    if (!en) q_valid_d = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) q_valid_q <= '0;
    else q_valid_q <= q_valid_d;
  end

  always_ff @(posedge clk) begin
    q_slot_q <= q_slot_d;
  end

  // ---------------------------------------------------------------------------
  // Read request, wait bound and walk position
  // ---------------------------------------------------------------------------
  sc_state_e               state_q;
  sc_state_e               state_d;
  ogv_pkg::slot_t          slot_q;  // slot of the word in hand
  logic                    walk_q;  // the word in hand is a walk read
  logic           [WW-1:0] wait_q;
  logic           [WW-1:0] wait_d;
  logic                    force_q;
  ogv_pkg::slot_t          pos_q;
  logic           [PW-1:0] passes_q;
  logic                    start;
  logic                    start_walk;
  logic                    granted;

  assign start      = (state_q == SC_IDLE) && en && !pause_i && (q_valid_q[0] || due_q || tick);
  assign start_walk = start && !q_valid_q[0];
  assign granted    = (state_q == SC_READ) && rd_gnt_i;

  // A walk read is due from its tick until it starts; a tick while one is
  // due keeps one due read (ticks do not accumulate).
  assign due_d      = en && (due_q || tick) && !start_walk;

  always_comb begin
    wait_d = '0;
    if ((state_q == SC_READ) && !rd_gnt_i) wait_d = (wait_q == WW'(WL)) ? wait_q : wait_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      due_q    <= 1'b0;
      wait_q   <= '0;
      force_q  <= 1'b0;
      pos_q    <= '0;
      passes_q <= '0;
    end else begin
      due_q   <= due_d;
      wait_q  <= wait_d;
      force_q <= (wait_d == WW'(WL));
      if (granted && walk_q) begin
        pos_q <= (pos_q == LAST_SLOT) ? '0 : pos_q + 1'b1;
        if (pos_q == LAST_SLOT && passes_q != '1) passes_q <= passes_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      slot_q <= start_walk ? pos_q : q_slot_q[0];
      walk_q <= start_walk;
    end
  end

  assign rd_req_o   = (state_q == SC_READ);
  assign rd_slot_o  = slot_q;
  assign rd_force_o = force_q;
  assign rd_walk_o  = (state_q == SC_DATA) && walk_q;

  // ---------------------------------------------------------------------------
  // Watch: lanes of the slot written by any bank write this cycle
  // ---------------------------------------------------------------------------
  logic [NL-1:0] wr_now;
  logic [NL-1:0] dirty_q;  // lanes written since the read's grant
  logic          slot_bank;
  logic [AW-1:0] slot_addr;

  assign slot_bank = slot_q[ogv_vrf_pkg::BANK_BIT];
  assign slot_addr = slot_q[ogv_vrf_pkg::ADDR_LSB+:AW];
  assign wr_now = (bank_valid_i[slot_bank] && bank_addr_i[slot_bank] == slot_addr) ?
      bank_lane_we_i[slot_bank] : '0;

  // ---------------------------------------------------------------------------
  // C1 decision and the write-back
  // ---------------------------------------------------------------------------
  logic [NL-1:0] fix_lanes;  // C1: corrected lanes not written since the read
  logic          wb_start;
  logic [NL-1:0] wb_lane_q;
  logic [NL-1:0] wb_lane_d;
  logic          wb_done;
  logic [BW-1:0] wb_data_q;
  logic          c1;

  assign c1        = (state_q == SC_DATA);
  // A walk read of a queued slot leaves the write-back to the queue.
  assign fix_lanes = rd_ce_i & ~rd_ue_i & ~dirty_q & ~wr_now & {NL{!(walk_q && rd_pend_i)}};
  assign wb_start  = c1 && (|fix_lanes);
  assign wb_lane_d = wb_lane_q & ~wr_now;
  assign wb_done   = (state_q == SC_WB) && (wr_gnt_i || (wb_lane_d == '0));

  always_ff @(posedge clk) begin
    if (granted) dirty_q <= wr_now;
    else if (c1) dirty_q <= dirty_q | wr_now;
  end

  always_ff @(posedge clk) begin
    if (wb_start) wb_data_q <= rd_data_i;
  end

  always_ff @(posedge clk) begin
    if (wb_start) wb_lane_q <= fix_lanes;
    else if (state_q == SC_WB) wb_lane_q <= wb_lane_d;
  end

  // The queue head is popped when its re-read needs no write-back or its
  // write-back is done.
  assign q_pop = q_valid_q[0] && !walk_q && ((c1 && !wb_start) || wb_done);

  always_comb begin
    state_d = state_q;
    case (state_q)
      SC_IDLE: if (start) state_d = SC_READ;
      SC_READ: if (rd_gnt_i) state_d = SC_DATA;
      SC_DATA: state_d = wb_start ? SC_WB : SC_IDLE;
      SC_WB:   if (wb_done) state_d = SC_IDLE;
      default: state_d = SC_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) state_q <= SC_IDLE;
    else state_q <= state_d;
  end

  assign wr_req_o     = (state_q == SC_WB);
  assign wr_slot_o    = slot_q;
  assign wr_data_o    = wb_data_q;
  assign wr_lane_we_o = wb_lane_q;

  assign idle_o       = (state_q == SC_IDLE);

  // Pending slots: the queue and the word being written back.
  for (genvar i = 0; i < QD; i++) begin : g_pend
    assign pend_valid_o[i] = q_valid_q[i];
    assign pend_slot_o[i]  = q_slot_q[i];
  end
  assign pend_valid_o[QD] = (state_q == SC_WB);
  assign pend_slot_o[QD]  = slot_q;

  // A read in the cycle the write-back ends returns the word before it (its
  // C1 is one cycle later): the slot stays pending for that one cycle.
  logic           last_valid_q;
  ogv_pkg::slot_t last_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) last_valid_q <= 1'b0;
    else last_valid_q <= wb_done;
  end

  always_ff @(posedge clk) begin
    if (wb_done) last_slot_q <= slot_q;
  end

  assign pend_valid_o[QD+1] = last_valid_q;
  assign pend_slot_o[QD+1]  = last_slot_q;

  // ---------------------------------------------------------------------------
  // Counters and status (walk reads only)
  // ---------------------------------------------------------------------------
  logic           [CNTW-1:0] ce_cnt_q;
  logic           [CNTW-1:0] ue_cnt_q;
  ogv_pkg::slot_t            ue_slot_q;
  logic                      ue_valid_q;
  logic                      walk_ce;
  logic                      walk_ue;

  assign walk_ce = c1 && walk_q && (|rd_ce_i) && !rd_pend_i;
  assign walk_ue = c1 && walk_q && (|rd_ue_i);

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      ce_cnt_q   <= '0;
      ue_cnt_q   <= '0;
      ue_slot_q  <= '0;
      ue_valid_q <= 1'b0;
    end else begin
      if (walk_ce && ce_cnt_q != '1) ce_cnt_q <= ce_cnt_q + 1'b1;
      if (walk_ue && ue_cnt_q != '1) ue_cnt_q <= ue_cnt_q + 1'b1;
      if (walk_ue) begin
        ue_slot_q  <= slot_q;
        ue_valid_q <= 1'b1;
      end
    end
  end

  always_comb begin
    status_o          = '0;
    status_o.pos      = ogv_pkg::SCRUB_POS_W'(pos_q);
    status_o.passes   = passes_q;
    status_o.ce_cnt   = ce_cnt_q;
    status_o.ue_cnt   = ue_cnt_q;
    status_o.ue_slot  = ogv_pkg::SCRUB_POS_W'(ue_slot_q);
    status_o.ue_valid = ue_valid_q;
  end

endmodule
