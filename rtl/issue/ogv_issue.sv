// ogv_issue: in-order issue, per-beat scoreboard and the FMA sequencers.
// Function : takes one decoded uop per cycle into the issue register
//            (ogv_issue_dec: two entries with their per-slot decode); the
//            decision on its head allocates the completion-queue entry (tag),
//            captures the generation of every beat it reads or writes and
//            updates the scoreboard. Load, store, DIV and MISC uops go into a
//            two-entry unit push buffer and from it to the LSU, divide or misc
//            queue; an FMA uop goes, with two pipes, to the FMA push register
//            and, one cycle later, to the pipe that can start its first beat
//            first; with one pipe into its queue at the decision. UNIT_NONE
//            uops only allocate. Write events are registered before the
//            scoreboard. Stalls: allocation, push buffer or pipe queue without
//            room, a generation to be reused still pending, VRF clear.
// Latency  : uop_i to the decision one cycle; the decision reads registers.
//            Unit queues get a uop one cycle after its decision at the
//            earliest; the scoreboard sees a VRF write one cycle after it.
// Handshake: uop_i valid/ready (ready: fewer than two uops held, a flop);
//            FMA VRF reads requested at launch, always granted; alloc
//            valid/ready; ld/st/div/misc_uop from the push buffer. ctl.flush
//            clears the state; flush_gate_i (same pulse) gates the outputs.
module ogv_issue #(
    parameter  ogv_pkg::cfg_t CFG   = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NFMA  = CFG.nfma,
    localparam int unsigned   NBANK = CFG.nbank
) (
    // clock and reset
    input logic clk,
    input logic rst_ni,
    // decoded uops from the front end
    ogv_uop_if.dst uop_i,
    // completion-queue allocation
    ogv_alloc_if.issue alloc,
    // commit broadcast (flush: clears the unit's state)
    ogv_ctl_if.unit ctl,
    // the same flush from a commit flop of its own, with few loads: gates the
    // outputs in the flush cycle (no output depends on ctl.flush)
    input logic flush_gate_i,
    // LSU and divide-unit instruction queues
    ogv_uop_if.src ld_uop,
    ogv_uop_if.src st_uop,
    ogv_uop_if.src div_uop,
    // misc and convert pipe instruction queue
    ogv_uop_if.src misc_uop,
    // FMA pipes: step launch and in-flight view; VRF read requests of the
    // launch (pipe p operand k at index 3p+k; read data go to the pipe)
    ogv_fma_beat_if.seq fma_beat[NFMA],
    ogv_vrf_rd_if.client_req fma_rd[ogv_issue_pkg::NRD*NFMA],
    // scoreboard views and read events of the LSU
    ogv_sb_if.sb sb_ld,
    ogv_sb_if.sb sb_st,
    ogv_sb_if.sb sb_div,
    // scoreboard view and read events of the misc pipe
    ogv_sb_if.sb sb_misc,
    // VRF write events (writeback network)
    ogv_wr_evt_if.dst wr_evt[NBANK],
    // status
    input logic vrf_init_busy_i,  // VRF clear after reset: issue nothing
    output logic perf_stall_o,  // a valid uop could not issue this cycle
    // misc pipe: result beat pending now (slot, generation)
    input logic misc_pend_i,
    input ogv_pkg::slot_t misc_pend_slot_i,
    input ogv_pkg::gen_t misc_pend_par_i,
    // lane-compare diagnostic (safety manager)
    input logic lc_armed_i,  // the next FMA uop takes the diagnostic
    output logic lc_take_o,  // an FMA uop entered a queue while armed
    output logic lc_diag_o,  // ... and is diagnosed
    // clock gating (registered): wake per region, FMA queue busy, idle
    output logic [ogv_pkg::NCGR-1:0] cg_wake_o,
    output logic [NFMA-1:0] cg_fma_busy_o,
    output logic idle_o
);

  import ogv_pkg::*;
  import ogv_issue_pkg::*;

  localparam int unsigned NS = ogv_pkg::nslot(CFG);
  localparam int unsigned NG = ogv_pkg::NGEN;
  localparam int unsigned BPR = ogv_pkg::bpr(CFG);
  localparam int unsigned NST = FMA_NST;
  localparam int unsigned NEVT = NFMA * NRD + 4;  // FMA ports, misc, load, store, divide
  localparam int unsigned CNT_W = $clog2(3 * CFG.cq_depth + 1);
  localparam int unsigned QW = $bits(fma_uop_t);
  localparam int unsigned QCNT_W = $clog2(CFG.uq_depth + 1);

  if (!ogv_pkg::cfg_legal(CFG)) begin : g_chk_cfg
    $fatal(1, "ogv_issue: illegal configuration");
  end
  if (NS > (1 << SLOT_W) || (NS & (NS - 1)) != 0 || CFG.uq_depth < 1) begin : g_chk_geom
    $fatal(1, "ogv_issue: slot or queue geometry out of range");
  end
  if (FMA_WLAT_LC16 > WB_HOLD_DRAIN || FMA_WLAT16 > WB_HOLD_DRAIN || FMA_WLAT > WB_HOLD_DRAIN ||
      NBANK != 2) begin : g_chk_drain
    $fatal(1, "ogv_issue: FMA write distance beyond the writeback hold drain");
  end

  // ---------------------------------------------------------------------------
  // Free-running bank phase (see ogv_issue_pkg::phase_ok)
  // ---------------------------------------------------------------------------
  logic phase_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) phase_q <= 1'b0;
    else phase_q <= !phase_q;
  end

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  gen_t  [   NS-1:0]                    sb_gen;
  logic  [   NS-1:0][NG-1:0]            sb_wpend;
  logic  [ NFMA-1:0]                    wl_valid;
  slot_t [ NFMA-1:0]                    wl_slot;
  gen_t  [ NFMA-1:0]                    wl_gen;
  logic  [   NS-1:0][NG-1:0]            sb_wr_now;
  logic  [   NS-1:0][NG-1:0]            sb_prev_wr;
  logic  [   NS-1:0][NG-1:0][CNT_W-1:0] sb_rdcnt;
  logic  [   NS-1:0][   1:0]            iss_inc;
  logic  [   NS-1:0]                    iss_wr;
  logic  [ NEVT-1:0]                    rd_en;  // read events (FMA ports: offered reads)
  logic  [ NFMA-1:0]                    rd_go;  // the FMA step launches
  slot_t [ NEVT-1:0]                    rd_slot;
  gen_t  [ NEVT-1:0]                    rd_par;
  logic  [NBANK-1:0]                    wr_valid;
  slot_t [NBANK-1:0]                    wr_slot;
  logic  [NBANK-1:0]                    wr_par;
  logic  [NBANK-1:0]                    wr_hold;
  logic                                 issue;
  uop_t                                 u;  // the uop of the issue register

  // Write events are registered here: the scoreboard, the generation-reuse
  // check and the issue decision see a VRF write one cycle after it (the
  // written data is in the VRF from that cycle on). The bank grant of the
  // writeback network thus ends in these flops. hold is registered by the
  // writeback network and goes to the sequencers directly.
  for (genvar b = 0; b < NBANK; b++) begin : g_wr_evt
    always_ff @(posedge clk) begin
      if (!rst_ni) wr_valid[b] <= 1'b0;
      else wr_valid[b] <= wr_evt[b].valid;
    end
    always_ff @(posedge clk) begin
      if (wr_evt[b].valid) begin
        wr_slot[b] <= wr_evt[b].slot;
        wr_par[b]  <= wr_evt[b].par;
      end
    end
    assign wr_hold[b] = wr_evt[b].hold;
  end

  // The misc pipe's read events follow the FMA ports; the LSU and
  // divide-unit events come last.
  assign rd_en[NFMA*NRD]   = sb_misc.evt_valid;
  assign rd_slot[NFMA*NRD] = sb_misc.evt_slot;
  assign rd_par[NFMA*NRD]  = sb_misc.evt_par;
  assign rd_en[NEVT-3]     = sb_ld.evt_valid;
  assign rd_slot[NEVT-3]   = sb_ld.evt_slot;
  assign rd_par[NEVT-3]    = sb_ld.evt_par;
  assign rd_en[NEVT-2]     = sb_st.evt_valid;
  assign rd_slot[NEVT-2]   = sb_st.evt_slot;
  assign rd_par[NEVT-2]    = sb_st.evt_par;
  assign rd_en[NEVT-1]     = sb_div.evt_valid;
  assign rd_slot[NEVT-1]   = sb_div.evt_slot;
  assign rd_par[NEVT-1]    = sb_div.evt_par;

  ogv_issue_sb #(
      .CFG(CFG)
  ) u_sb (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .flush_i    (ctl.flush),
      .iss_valid_i(issue),
      .iss_inc_i  (iss_inc),
      .iss_wr_i   (iss_wr),
      .iss_ld_i   (u.unit inside {UNIT_LOAD, UNIT_DIV}),
      .rd_en_i    (rd_en),
      .rd_go_i    (rd_go),
      .rd_slot_i  (rd_slot),
      .rd_par_i   (rd_par),
      .wl_valid_i (wl_valid),
      .wl_slot_i  (wl_slot),
      .wl_gen_i   (wl_gen),
      .wr_valid_i (wr_valid),
      .wr_slot_i  (wr_slot),
      .wr_par_i   (wr_par),
      .gen_o      (sb_gen),
      .wpend_o    (sb_wpend),
      .wr_now_o   (sb_wr_now),
      .prev_wr_o  (sb_prev_wr),
      .rdcnt_o    (sb_rdcnt)
  );

  // The units and the sequencers see a generation written from the cycle
  // after its VRF write (the data is then in the VRF): the written flags
  // with the registered write event of this cycle (wr_now, from flops only).
  always_comb begin
    for (int s = 0; s < NS; s++) begin
      for (int p = 0; p < NG; p++) begin
        sb_ld.written[s][p]   = sb_wr_now[s][p];
        sb_ld.rd_idle[s][p]   = (sb_rdcnt[s][p] == '0);
        sb_st.written[s][p]   = sb_wr_now[s][p];
        sb_st.rd_idle[s][p]   = (sb_rdcnt[s][p] == '0);
        // The writer of generation p has passed its checks (its pending bit
        // stays clear until generation p is reused, which needs p written).
        sb_ld.wr_ok[s][p]     = !sb_wpend[s][p];
        sb_st.wr_ok[s][p]     = sb_ld.wr_ok[s][p];
        sb_misc.written[s][p] = sb_wr_now[s][p];
        sb_misc.rd_idle[s][p] = sb_ld.rd_idle[s][p];
        sb_misc.wr_ok[s][p]   = sb_ld.wr_ok[s][p];
      end
    end
  end

  // The divide unit's view is the load path's (its writes check before the write).
  always_comb begin
    for (int s = 0; s < NS; s++) begin
      for (int p = 0; p < NG; p++) begin
        sb_div.written[s][p] = sb_wr_now[s][p];
        sb_div.rd_idle[s][p] = (sb_rdcnt[s][p] == '0);
        sb_div.wr_ok[s][p]   = sb_ld.wr_ok[s][p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue register: the uop and the beats it reads and writes
  // ---------------------------------------------------------------------------
  logic dec_valid;  // the issue register holds a uop
  logic dec_clrtrap;
  logic is_fma;
  logic is_load;
  logic is_store;
  logic is_div;
  logic is_none;
  logic is_misc;
  logic reuse_busy;

  ogv_issue_dec #(
      .CFG(CFG)
  ) u_dec (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .flush_i   (ctl.flush),
      .in_valid_i(uop_i.valid),
      .in_uop_i  (uop_i.uop),
      .in_ready_o(uop_i.ready),
      .valid_o   (dec_valid),
      .uop_o     (u),
      .iss_wr_o  (iss_wr),
      .iss_inc_o (iss_inc),
      .clrtrap_o (dec_clrtrap),
      .take_i    (issue)
  );

  assign is_fma   = (u.unit == UNIT_FMA);
  assign is_load  = (u.unit == UNIT_LOAD);
  assign is_store = (u.unit == UNIT_STORE);
  assign is_div   = (u.unit == UNIT_DIV);
  assign is_none  = (u.unit == UNIT_NONE);
  assign is_misc  = (u.unit == UNIT_MISC);

  // A write creates generation n = gen + 1, reusing the number of generation
  // n - NG. That generation must have no pending reader and must be written,
  // at the latest in this cycle (a later write would complete the new
  // generation with old data), and the writer of the generation after it
  // (n - NG + 1) must have passed its own checks of it (FMA: launched; load:
  // checks held), else it would see the new generation's flags and readers.
  // The per-slot term depends on the scoreboard state and write events only;
  // the registered decode meets it in one AND per slot and an OR tree.
  logic [NS-1:0] reuse_blk;  // from registers only (wr_now: the registered write event)

  always_comb begin
    for (int s = 0; s < NS; s++) begin
      gen_t n;
      n            = sb_gen[s] + 1'b1;
      reuse_blk[s] = (sb_rdcnt[s][n] != '0) || !sb_wr_now[s][n] || sb_wpend[s][n+1'b1];
    end
  end

  assign reuse_busy = |(iss_wr & reuse_blk);

  // Generation parities captured for the uop (per beat of each group).
  uop_t u_iss;

  always_comb begin
    u_iss     = u;
    u_iss.tag = alloc.tag;
    for (int b = 0; b < MAX_GRP_BEATS; b++) begin
      u_iss.par_vd[b]  = sb_gen[(int'(u.vd)*BPR+b)&(NS-1)];
      u_iss.par_vs1[b] = sb_gen[(int'(u.vs1)*BPR+b)&(NS-1)];
      u_iss.par_vs2[b] = sb_gen[(int'(u.vs2)*BPR+b)&(NS-1)];
    end
  end

  // ---------------------------------------------------------------------------
  // FMA pipe queues and pipe choice
  // ---------------------------------------------------------------------------
  logic     [  NFMA-1:0]             q_full;
  logic     [  NFMA-1:0]             q_empty;
  logic     [  NFMA-1:0]             q_push;
  logic     [  NFMA-1:0]             q_pop;
  fma_uop_t [  NFMA-1:0]             q_head;
  logic     [  NFMA-1:0][LOAD_W-1:0] load_q;
  logic     [  NFMA-1:0]             step;
  logic                              tgt;
  logic                              fma_room;
  logic     [LOAD_W-1:0]             cost;
  logic     [  NFMA-1:0]             q_room;
  logic     [  NFMA-1:0][QCNT_W-1:0] q_count;

  // Lane-compare diagnostic: the first FMA uop issued while armed takes it;
  // it is marked (two passes per beat) when diagnosable. The take is
  // reported from a flop one cycle after the decision (lc_take_q), so the
  // safety manager still shows armed in that cycle: the decision then marks
  // no uop. A take reported in a flush cycle is withdrawn (its uop is
  // killed), and the diagnostic stays armed for a later FMA uop.
  logic                              lc_mark;
  logic                              fma_uop_push;
  logic                              lc_take_q;
  logic                              lc_diag_q;

  assign lc_mark      = lc_armed_i && !lc_take_q && lc_diagnosable(u.fmt, u.widen, CFG.nlanes);
  assign fma_uop_push = issue && is_fma && !ctl.flush;
  assign lc_take_o    = lc_take_q && !flush_gate_i;
  assign lc_diag_o    = lc_diag_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) lc_take_q <= 1'b0;
    else lc_take_q <= fma_uop_push && lc_armed_i && !lc_take_q;
  end
  always_ff @(posedge clk) begin
    if (fma_uop_push) lc_diag_q <= lc_mark;
  end

  // Lane cycles the uop occupies its pipe: one per pass of each step (two
  // per 16-bit beat or per step of a lane-compare diagnosed uop, four per
  // beat of a diagnosed 16-bit uop).
  always_comb begin
    logic [LOAD_W-1:0] steps;
    if (u.widen && !fma_is_red(u.funct)) steps = LOAD_W'({u.src_beats, 1'b0});
    else steps = LOAD_W'(u.dst_beats);
    if (steps == '0) steps = LOAD_W'(1);
    case (npass(
        u.fmt, u.widen, lc_mark
    ))
      3'd4:    cost = steps << 2;
      3'd2:    cost = steps << 1;
      default: cost = steps;
    endcase
    if (fma_is_red(u.funct) && (u.vl != '0))
      cost = red_cost(u.funct, u.vl, u.src_beats, CFG.nlanes);
  end

  // ---------------------------------------------------------------------------
  // Push register (two pipes): the FMA uop issued in the previous cycle
  // ---------------------------------------------------------------------------
  // With two pipes the pipe choice runs one cycle after the decision, on this
  // register. With one pipe the target is known at the decision, so the uop
  // goes into its queue in the decision cycle and the register stays empty.
  localparam bit STAGED = (NFMA > 1);

  logic                  pv_q;  // an FMA uop waits for its pipe choice and push
  fma_uop_t              pu_q;
  logic     [LOAD_W-1:0] pcost_q;
  fma_uop_t              dec_rec;  // queue record of the uop being decided
  logic                  push_pend;  // an FMA uop is pushed into a pipe queue now
  fma_uop_t              push_rec;
  logic     [LOAD_W-1:0] push_cost;

  always_comb begin
    dec_rec    = fma_uop_of(u_iss);
    dec_rec.lc = lc_mark;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni || ctl.flush) begin
      pv_q <= 1'b0;
    end else begin
      pv_q <= STAGED && issue && is_fma;
    end
  end

  always_ff @(posedge clk) begin
    if (STAGED && issue && is_fma) begin
      pu_q    <= dec_rec;
      pcost_q <= cost;
    end
  end

  assign push_pend = STAGED ? pv_q : (issue && is_fma);
  assign push_rec  = STAGED ? pu_q : dec_rec;
  assign push_cost = STAGED ? pcost_q : cost;

  // An FMA uop issues only when every pipe queue has room for it in its push
  // cycle, so the pipe choice is never forced to the other pipe by a full
  // queue (issue runs ahead of a dependent chain, whose queue fills first).
  // An FMA uop in the push register goes to a queue chosen only in that
  // cycle: every queue then needs two free entries.
  for (genvar p = 0; p < NFMA; p++) begin : g_room
    assign q_room[p] = (32'(q_count[p]) + 32'(pv_q)) < CFG.uq_depth;
  end
  assign fma_room = &q_room;

  // ---------------------------------------------------------------------------
  // Issue decision
  // ---------------------------------------------------------------------------
  logic       base_ok;  // everything but the allocation, the unit queue and the flush
  logic       unit_ok;
  logic       is_xunit;  // a load, store, DIV or MISC uop (through the unit push buffer)
  logic       x_room;  // the unit push buffer can take a uop in this cycle
  logic       x_iss;  // a uop enters the unit push buffer

  // Unit push buffer: the load, store, DIV or MISC uops issued in earlier
  // cycles, offered to their units' queues from flops until taken. Two
  // entries: the head (xv_q) is offered; the skid entry (sv_q) takes a uop
  // issued while the head waits. Its room is the skid entry's empty flop,
  // so neither the allocation valid nor the decision depends on a unit's
  // ready in the same cycle (the ready ends in this buffer's flops), and a
  // uop per cycle still passes while the units take them. The allocation
  // ready reaches only flops of this unit. One buffer for the four units
  // keeps their pushes in program order.
  logic       xv_q;  // head entry holds a uop
  logic [3:0] xsel_q;  // its one-hot unit: load, store, divide, misc
  uop_t       xu_q;
  logic       sv_q;  // skid entry holds a uop
  logic [3:0] ssel_q;
  uop_t       su_q;
  logic       x_take;  // the unit takes the uop of the head
  logic       x_head_free;  // the head is empty or taken in this cycle
  logic       x_head_load;  // the head takes the skid entry or the issued uop

  assign is_xunit = is_load || is_store || is_div || is_misc;
  assign x_take = xv_q && ((xsel_q[0] && ld_uop.ready) || (xsel_q[1] && st_uop.ready) ||
      (xsel_q[2] && div_uop.ready) || (xsel_q[3] && misc_uop.ready));
  assign x_room = !sv_q;

  assign base_ok = !vrf_init_busy_i && !reuse_busy;
  always_comb begin
    unit_ok = 1'b0;
    if (is_none) unit_ok = 1'b1;
    if (is_fma) unit_ok = fma_room;
    if (is_xunit) unit_ok = x_room;
  end

  // The decision takes the clearing flush, the allocation valid its output
  // copy: both are the same commit pulse.
  assign issue       = dec_valid && base_ok && unit_ok && !ctl.flush && alloc.ready;
  assign alloc.valid = dec_valid && base_ok && unit_ok && !flush_gate_i;
  assign alloc.uop   = u_iss;
  assign x_iss       = issue && is_xunit;

  assign x_head_free = !xv_q || x_take;
  assign x_head_load = x_head_free && (sv_q || x_iss);

  always_ff @(posedge clk) begin
    if (!rst_ni || ctl.flush) begin
      xv_q <= 1'b0;
      sv_q <= 1'b0;
    end else begin
      if (x_head_free) xv_q <= sv_q || x_iss;
      // The skid entry takes an issued uop the head cannot take; it moves to
      // the head when the head frees (x_room keeps x_iss low while it holds).
      if (x_iss && !x_head_free) sv_q <= 1'b1;
      else if (x_head_free) sv_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (x_head_load) begin
      xu_q   <= sv_q ? su_q : u_iss;
      xsel_q <= sv_q ? ssel_q : {is_misc, is_div, is_store, is_load};
    end
  end

  always_ff @(posedge clk) begin
    if (x_iss && !x_head_free) begin
      su_q   <= u_iss;
      ssel_q <= {is_misc, is_div, is_store, is_load};
    end
  end

  assign ld_uop.valid   = xv_q && xsel_q[0] && !flush_gate_i;
  assign ld_uop.uop     = xu_q;
  assign st_uop.valid   = xv_q && xsel_q[1] && !flush_gate_i;
  assign st_uop.uop     = xu_q;
  assign div_uop.valid  = xv_q && xsel_q[2] && !flush_gate_i;
  assign div_uop.uop    = xu_q;
  assign misc_uop.valid = xv_q && xsel_q[3] && !flush_gate_i;
  assign misc_uop.uop   = xu_q;

  // Stall count pulse, registered (a cycle late; the same count).
  logic perf_stall_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) perf_stall_q <= 1'b0;
    else perf_stall_q <= dec_valid && !issue;
  end
  assign perf_stall_o = perf_stall_q;

  // ---------------------------------------------------------------------------
  // Per pipe: queue, sequencer, load counter
  // ---------------------------------------------------------------------------
  logic  [NFMA-1:0][NST-1:0]             flt_wr;
  slot_t [NFMA-1:0][NST-1:0]             flt_slot;
  logic  [NFMA-1:0][NST-1:0]             flt_par;
  logic  [NFMA-1:0][NST-1:0][DIST_W-1:0] flt_dist;
  logic  [NFMA-1:0][NST-1:0]             flt_early;
  logic  [NFMA-1:0][NST-1:0]             flt_half;
  logic  [NFMA-1:0][NRD-1:0]             fma_rd_req;
  logic  [NFMA-1:0][NRD-1:0]             fma_rd_gnt;  // always granted (ogv_issue_chk)

  for (genvar p = 0; p < NFMA; p++) begin : g_pipe
    logic [QW-1:0] q_rdata;

    assign flt_wr[p]    = fma_beat[p].flt_wr;
    assign flt_slot[p]  = fma_beat[p].flt_slot;
    assign flt_par[p]   = fma_beat[p].flt_par;
    assign flt_dist[p]  = fma_beat[p].flt_dist;
    assign flt_early[p] = fma_beat[p].flt_early;
    assign flt_half[p]  = fma_beat[p].flt_half;
    // A reduction's steps are not counted; its sequencer counts its cost down
    // one per cycle without another counted step (ldec).
    assign step[p]      = (fma_beat[p].valid && !fma_beat[p].nocnt) || fma_beat[p].ldec;
    assign q_push[p]    = push_pend && !ctl.flush && (tgt == 1'(p));
    assign q_head[p]    = fma_uop_t'(q_rdata);

    // The launch's VRF reads, in the launch cycle (C0): the sequencer's launch
    // and read enables, from the scoreboard state and the pipes' registered
    // in-flight views, end in the VRF's read registers. No flush gate of its
    // own: the sequencer launches nothing in a flush cycle, and a read must not
    // start then, as every read reports its ECC status to the safety manager.
    // The tag is the launched instruction's (the queue head, a flop of the
    // queue); an FMA read is granted in its request cycle, so it is never
    // held across a flush and never orphaned.
    for (genvar k = 0; k < NRD; k++) begin : g_rd
      assign fma_rd[p*NRD+k].req    = fma_beat[p].valid && fma_beat[p].rd_en[k];
      assign fma_rd[p*NRD+k].slot   = fma_beat[p].rd_slot[k];
      assign fma_rd[p*NRD+k].tag    = fma_beat[p].tag;
      assign fma_rd[p*NRD+k].orphan = 1'b0;
      assign fma_rd_req[p][k]       = fma_rd[p*NRD+k].req;
      assign fma_rd_gnt[p][k]       = fma_rd[p*NRD+k].gnt;
    end

    ogv_fifo #(
        .WIDTH(QW),
        .DEPTH(CFG.uq_depth)
    ) u_queue (
        .clk    (clk),
        .rst_ni (rst_ni),
        .flush_i(ctl.flush),
        .push_i (q_push[p]),
        .wdata_i(QW'(push_rec)),
        .full_o (q_full[p]),
        .pop_i  (q_pop[p]),
        .rdata_o(q_rdata),
        .empty_o(q_empty[p]),
        .count_o(q_count[p])
    );

    ogv_fma_seq #(
        .CFG (CFG),
        .PIPE(p)
    ) u_seq (
        .clk         (clk),
        .rst_ni      (rst_ni),
        .flush_i     (ctl.flush),
        .flush_gate_i(flush_gate_i),
        .phase_i     (phase_q),
        .wr_hold_i   (wr_hold),
        .head_valid_i(!q_empty[p]),
        .head_i      (q_head[p]),
        .pop_o       (q_pop[p]),
        .written_i   (sb_wr_now),
        .rdcnt_i     (sb_rdcnt),
        .prev_wr_i   (sb_prev_wr),
        .flt_wr_i    (flt_wr),
        .flt_slot_i  (flt_slot),
        .flt_par_i   (flt_par),
        .flt_dist_i  (flt_dist),
        .flt_early_i (flt_early),
        .flt_half_i  (flt_half[p]),
        .xp_valid_i  (misc_pend_i),
        .xp_slot_i   (misc_pend_slot_i),
        .xp_par_i    (misc_pend_par_i),
        .beat        (fma_beat[p]),
        .dec_en_o    (rd_en[p*NRD+:NRD]),
        .launch_o    (rd_go[p]),
        .dec_slot_o  (rd_slot[p*NRD+:NRD]),
        .dec_par_o   (rd_par[p*NRD+:NRD]),
        .wl_valid_o  (wl_valid[p]),
        .wl_slot_o   (wl_slot[p]),
        .wl_gen_o    (wl_gen[p])
    );

    // Queued lane cycles: added at push, one removed per step launched. Both
    // sums are formed ahead of the push select (the push ends the pipe choice).
    logic [LOAD_W-1:0] lq_kept;
    logic [LOAD_W-1:0] lq_pushed;

    assign lq_kept   = load_q[p] - LOAD_W'(step[p]);
    assign lq_pushed = lq_kept + push_cost;

    always_ff @(posedge clk) begin
      if (!rst_ni || ctl.flush) begin
        load_q[p] <= '0;
      end else begin
        load_q[p] <= q_push[p] ? lq_pushed : lq_kept;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pipe choice: the pipe that can start the uop's first step first
  // ---------------------------------------------------------------------------
  // The first step writes destination beat 0, which is in bank 0 (a register
  // is a whole number of bank rows), and reads beat 0 of vs1, vs2 and the
  // accumulated vd (ogv_issue_pick). The estimate only picks the queue; the
  // sequencer makes the exact checks.
  if (NFMA == 1) begin : g_one_pipe
    assign tgt = 1'b0;
  end else begin : g_two_pipes
    logic [NS-1:0] wfma_q;  // the latest writer of the slot is a queued FMA uop
    logic [NS-1:0] wpipe_q;  // ... of pipe 1
    logic [NS-1:0] pwr_q;  // slots written by the instruction issued last cycle

    always_ff @(posedge clk) begin
      if (!rst_ni || ctl.flush) pwr_q <= '0;
      else pwr_q <= issue ? iss_wr : '0;
    end

    // Pipe of the latest FMA writer of every slot, while that writer's step
    // of the slot has not launched (the step reports the generation it
    // writes; a launch of an older writer's step leaves the bit set). Set in
    // the push cycle, for the instruction of the push register (any unit).
    always_ff @(posedge clk) begin
      if (!rst_ni || ctl.flush) begin
        wfma_q  <= '0;
        wpipe_q <= '0;
      end else begin
        for (int s = 0; s < NS; s++) begin
          if (pwr_q[s]) begin
            wfma_q[s]  <= pv_q;
            wpipe_q[s] <= tgt;
          end else begin
            for (int q = 0; q < NFMA; q++) begin
              if (wl_valid[q] && (32'(wl_slot[q]) == s) && (wl_gen[q] == sb_gen[s])) begin
                wfma_q[s] <= 1'b0;
              end
            end
          end
        end
      end
    end

    // Lane cycles queued ahead of a producer still queued (or launching now)
    // in pipe q, assumed of the consumer's format and cost and last in q's
    // queue: tq = max(0, queued lane cycles + 1 - the uop's cost) (issue runs
    // ahead of a dependent chain, so its producers may be several deep in a
    // queue). It is prepared in the decision cycle for the push cycle (tq_q,
    // loaded with the push register) from the counter's next-state variants
    // (push of the uop now in the push register, step launched), so that the
    // pipe choice starts from a register.
    localparam int unsigned TQ_W = EST_W + 2;  // two's complement, one carry bit

    logic [NFMA-1:0][EST_W-1:0] tq_q;

    for (genvar q = 0; q < NFMA; q++) begin : g_tq
      logic [ TQ_W-1:0] kept1;  // no push, no step
      logic [ TQ_W-1:0] kept0;  // no push, a step
      logic [ TQ_W-1:0] push1;  // push, no step
      logic [ TQ_W-1:0] push0;  // push and a step
      logic [ TQ_W-1:0] tq_n;
      logic [EST_W-1:0] tq_d;

      assign kept1 = TQ_W'(load_q[q]) + TQ_W'(1) - TQ_W'(cost);
      assign kept0 = TQ_W'(load_q[q]) - TQ_W'(cost);
      assign push1 = kept1 + TQ_W'(push_cost);
      assign push0 = kept0 + TQ_W'(push_cost);
      assign tq_n  = q_push[q] ? (step[q] ? push0 : push1) : (step[q] ? kept0 : kept1);
      assign tq_d  = tq_n[TQ_W-1] ? '0 : EST_W'(tq_n);

      always_ff @(posedge clk) begin
        if (issue && is_fma) tq_q[q] <= tq_d;
      end
    end

    // Reads of the first step: beat 0 of vs1, vs2 and the accumulated vd
    // (pu_q.rd_vs1 is already cleared for a scalar operand).
    logic [NRD-1:0][VREG_W-1:0] f_reg;
    logic [NRD-1:0]             f_par;
    logic [NRD-1:0]             f_rd;

    assign f_reg[RD_VS1] = pu_q.vs1;
    assign f_reg[RD_VS2] = pu_q.vs2;
    assign f_reg[RD_VD]  = pu_q.vd;
    assign f_par[RD_VS1] = pu_q.par_vs1[0][0];
    assign f_par[RD_VS2] = pu_q.par_vs2[0][0];
    assign f_par[RD_VD]  = pu_q.par_vd[0][0];
    assign f_rd[RD_VS1]  = pu_q.rd_vs1 && (pu_q.src_beats != '0);
    assign f_rd[RD_VS2]  = pu_q.rd_vs2 && (pu_q.src_beats != '0);
    assign f_rd[RD_VD]   = pu_q.rd_vd && (pu_q.dst_beats != '0);

    ogv_issue_pick #(
        .CFG(CFG)
    ) u_pick (
        .phase_i    (phase_q),
        .fmt_i      (pu_q.fmt),
        .widen_i    (pu_q.widen),
        .rd_reg_i   (f_reg),
        .rd_par_i   (f_par),
        .rd_i       (f_rd),
        .load_i     (load_q),
        .tq_i       (tq_q),
        .full_i     (q_full),
        .wfma_i     (wfma_q),
        .wpipe_i    (wpipe_q),
        .flt_wr_i   (flt_wr),
        .flt_slot_i (flt_slot),
        .flt_par_i  (flt_par),
        .flt_dist_i (flt_dist),
        .flt_early_i(flt_early),
        .flt_half_i (flt_half),
        .tgt_o      (tgt)
    );
  end


  // ---------------------------------------------------------------------------
  // Clock-gating wake and idle terms (registered)
  // ---------------------------------------------------------------------------
  ogv_issue_cg #(
      .NFMA(NFMA)
  ) u_cg (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .flush_i    (ctl.flush),
      .dec_valid_i(dec_valid),
      .dec_unit_i (u.unit),
      .xv_i       (xv_q),
      .xsel_i     (xsel_q),
      .sv_i       (sv_q),
      .ssel_i     (ssel_q),
      .pv_i       (pv_q),
      .q_empty_i  (q_empty),
      .wake_o     (cg_wake_o),
      .fma_busy_o (cg_fma_busy_o),
      .idle_o     (idle_o)
  );

endmodule
