// ogv_commit: completion queue, in-order commit and the response stream.
// Function : retires the completion-queue head (ogv_commit_cq) in order, at
//            most one per cycle, when it is complete (FENCE: also when the
//            committed stores have finished) and the response FIFO has room.
//            Keeps the accrued flags and the trapped state, runs the trap
//            sequence for a trap or machine check at the head (flush, drain,
//            history-buffer restore, response, younger entries answered
//            FLUSHED), forces the head MCHECK on a watchdog expiry,
//            and merges asynchronous BUS_ERROR reports into the responses.
// Latency  : an entry complete in cycle t retires in t+1 at the earliest; its
//            response is on m_rsp in t+2. A trap head: flush pulse in t+2,
//            retirement after the restore (t+4 at the earliest). ctl outputs
//            and the flush copies are registered (a cycle after the decision).
// Handshake: alloc ready = queue not full; cpl valid only; buserr valid/ready
//            (accepted whenever the response FIFO has room, ahead of commit);
//            m_rsp AXI4-Stream, one beat per response, TLAST high.
module ogv_commit #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NFL = ogv_commit_pkg::nflush(CFG.nfma)
) (
    // clock and reset
    input logic clk,
    input logic rst_ni,
    // gated clock of the history buffer's storage
    input logic clk_hb_i,
    // completion-queue allocation (from issue)
    ogv_alloc_if.commit alloc,
    // completion reports: [0..NFMA-1] FMA pipes, [NFMA] load, [NFMA+1] store,
    // [NFMA+2] divide unit, [NFMA+3] misc and convert pipe
    ogv_cpl_if.commit cpl[CFG.nfma+4],
    // asynchronous write-response errors (from the LSU)
    ogv_buserr_if.dst buserr,
    // commit broadcast to every unit; the flush also as one registered copy
    // per destination unit (ogv_commit_pkg::FL_*), each equal to ctl.flush
    ogv_ctl_if.commit ctl,
    output logic [NFL-1:0] flush_rep_o,
    // VL of a fault-only-first load, to the front end
    ogv_fof_if.commit fof,
    // responses (AXI4-Stream manager, 128-bit)
    ogv_axis_if.src m_rsp,
    // history buffer: save bits, saves from and restores to the writeback
    ogv_hb_if.commit hb,
    // uncorrectable word found by a restore (to the VRF's ECC report)
    ogv_fault_if.src hb_ue,
    // watchdog expiry while the completion queue is busy (pulse)
    input logic wdog_i,
    // status and events
    output logic done_evt_o,  // pulse: a command with IRQ set committed
    output logic idle_o,  // queue empty and committed stores finished
    output logic trapped_o,
    output logic perf_cmd_o,  // pulse per retired command
    output logic hb_busy_o  // clock gating: history buffer busy
);

  import ogv_pkg::*;
  import ogv_commit_pkg::*;

  localparam int unsigned NCPL = CFG.nfma + 4;  // FMA pipes, load, store, divide, misc
  localparam int unsigned RSP_DEPTH = 4;  // response FIFO entries
  // Cycles after a store commits during which lsu_wr_idle is not trusted: the
  // commit pulse is registered here and the LSU lowers lsu_wr_idle within two
  // cycles of seeing it.
  localparam int unsigned FENCE_GUARD = 3;
  localparam int unsigned GUARD_W = $clog2(FENCE_GUARD + 1);

  if (CFG.nfma < 1 || CFG.nfma > 2) begin : g_chk_cfg
    $fatal(1, "ogv_commit: one or two FMA pipes are supported");
  end

  // ---------------------------------------------------------------------------
  // Completion queue
  // ---------------------------------------------------------------------------
  logic    retire;
  logic    flush_now;  // the trap sequence starts: flush in the next cycle
  logic    flush_q;  // registered flush pulse (ctl.flush)
  logic    trap_retire;  // the head of a trap sequence retires
  logic    hb_fits;
  logic    ts_busy;  // a trap sequence runs (allocations are flushed)
  logic    head_valid;
  tag_t    head_tag;
  logic    head_done;
  logic    head_flushed;
  cq_id_t  head_id;
  cq_res_t head_res;
  logic    cq_empty;

  // Allocations in the trap cycle and the flush cycle are younger than the
  // trap and are answered FLUSHED, as are all entries already queued.
  ogv_commit_cq #(
      .CFG (CFG),
      .NCPL(NCPL)
  ) u_cq (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .alloc         (alloc),
      .cpl           (cpl),
      .retire_i      (retire),
      .flush_all_i   (trap_retire),
      .flush_young_i (flush_now),
      .hb_fits_i     (hb_fits),
      .flush_alloc_i (ts_busy),
      .head_valid_o  (head_valid),
      .head_tag_o    (head_tag),
      .head_done_o   (head_done),
      .head_flushed_o(head_flushed),
      .head_id_o     (head_id),
      .head_res_o    (head_res),
      .empty_o       (cq_empty)
  );

  // ---------------------------------------------------------------------------
  // Head decision
  // ---------------------------------------------------------------------------
  logic               rsp_full;
  logic               rsp_empty;
  logic               rsp_push;
  logic [  RSP_W-1:0] rsp_wdata;
  logic               bus_go;  // a BUS_ERROR report enters the response FIFO
  logic               head_trap;  // the head takes a trap or machine check
  logic               need_rsp;
  logic               fence_wait;
  logic               ok_commit;
  logic [GUARD_W-1:0] guard_q;
  logic [GUARD_W-1:0] guard_d;

  // ---------------------------------------------------------------------------
  // Watchdog: an expiry forces the head complete as MCHECK WATCHDOG
  // ---------------------------------------------------------------------------
  logic               wdog_head_q;

  always_ff @(posedge clk) begin
    if (!rst_ni || retire) wdog_head_q <= 1'b0;
    else if (wdog_i && head_valid && !head_flushed) wdog_head_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Trap sequence: flush, drain of saves in flight, restore, response
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    TS_IDLE    = 2'd0,  // no trap at the head
    TS_DRAIN   = 2'd1,  // ctl.flush cycle: saves of the last grants are pushed
    TS_RESTORE = 2'd2,  // history-buffer restore (TRAP and MCHECK)
    TS_RSP     = 2'd3   // the head retires with its response
  } ts_state_e;

  ts_state_e ts_q;
  ts_state_e ts_d;
  logic      head_mck;  // the head's trap is a machine check (keeps its cause)
  logic      hb_busy;
  logic      hb_ue_seen;
  logic      hb_restore;

  assign head_trap = !head_flushed && (wdog_head_q || (head_done && (head_res.trap ||
      head_res.mcheck)));
  assign head_mck = wdog_head_q || head_res.mcheck;
  assign need_rsp = head_flushed || head_trap || !head_id.suppress;
  assign fence_wait = (head_id.kind == K_FENCE) && !head_flushed
      && !(ctl.lsu_wr_idle && guard_q == '0);
  assign bus_go = buserr.valid && !rsp_full;
  assign ts_busy = (ts_q != TS_IDLE);
  assign flush_now = (ts_q == TS_IDLE) && head_valid && head_trap;
  // A machine check restores as a trap does: every younger instruction saved
  // its writes (commit chapter, Machine checks).
  assign hb_restore = (ts_q == TS_DRAIN);

  always_comb begin
    ts_d = ts_q;
    case (ts_q)
      TS_IDLE:    if (flush_now) ts_d = TS_DRAIN;
      TS_DRAIN:   ts_d = TS_RESTORE;
      TS_RESTORE: if (!hb_busy && !hb_restore) ts_d = TS_RSP;
      TS_RSP:     if (retire) ts_d = TS_IDLE;
      default:    ts_d = TS_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) ts_q <= TS_IDLE;
    else ts_q <= ts_d;
  end

  // The head retires when complete (flushed entries need no report), when a
  // FENCE has seen every committed store finish, and when its response, if
  // any, can enter the FIFO in this cycle (a pending BUS_ERROR goes first).
  // A trap head retires only at the end of its trap sequence.
  always_comb begin
    retire = head_valid && (head_flushed || head_done) && !fence_wait && !head_trap;
    if (ts_q == TS_RSP) retire = head_valid;
    if (need_rsp && (rsp_full || buserr.valid)) retire = 1'b0;
  end

  assign trap_retire = retire && (ts_q == TS_RSP);
  assign ok_commit   = retire && !head_flushed && !head_trap;

  ogv_commit_hb #(
      .CFG(CFG)
  ) u_hb (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .alloc_i     (alloc.valid && alloc.ready),
      .alloc_uop_i (alloc.uop),
      .fits_o      (hb_fits),
      .cq_busy_i   (!cq_empty),
      .retire_i    (retire),
      .retire_ok_i (ok_commit),
      .retire_tag_i(head_tag),
      .clear_i     (trap_retire),
      .restore_i   (hb_restore),
      .busy_o      (hb_busy),
      .ue_o        (hb_ue_seen),
      .hb          (hb),
      .hb_ue       (hb_ue),
      .clk_ram_i   (clk_hb_i),
      .cg_busy_o   (hb_busy_o)
  );

  always_comb begin
    guard_d = guard_q;
    if (ok_commit && head_id.kind == K_STORE) guard_d = GUARD_W'(FENCE_GUARD);
    else if (guard_q != '0) guard_d = guard_q - 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Architectural state kept by commit
  // ---------------------------------------------------------------------------
  flags_t accrued_q;
  flags_t accrued_d;
  logic   trapped_q;
  logic   trapped_d;

  always_comb begin
    accrued_d = accrued_q;
    if (ok_commit) begin
      if (head_id.kind == K_CLRFLAGS) accrued_d = '0;
      else accrued_d = accrued_q | head_res.flags;
    end
  end

  always_comb begin
    trapped_d = trapped_q;
    if (trap_retire) trapped_d = 1'b1;
    else if (ok_commit && head_id.kind == K_CLRTRAP) trapped_d = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Response word
  // ---------------------------------------------------------------------------
  rsp_status_e                  rsp_status;
  flags_t                       rsp_flags;
  cause_e                       rsp_cause;
  logic        [ELEM_IDX_W-1:0] rsp_elem;
  logic        [    LANE_W-1:0] rsp_result;
  vcfg_t                        head_vcfg;
  logic        [     RSP_W-1:0] cmt_word;
  logic        [     RSP_W-1:0] bus_word;

  assign head_vcfg = vcfg_t'(head_res.result[VCFG_W-1:0]);

  always_comb begin
    rsp_status = ST_OK;
    rsp_flags  = head_res.flags;
    rsp_cause  = CAUSE_NONE;
    rsp_elem   = '0;
    rsp_result = '0;
    if (head_flushed) begin
      rsp_status = ST_FLUSHED;
      rsp_flags  = '0;
    end else if (head_trap) begin
      rsp_status = (head_mck || hb_ue_seen) ? ST_MCHECK : ST_TRAP;
      rsp_cause  = head_res.cause;
      rsp_elem   = head_res.elem;
      if (!head_mck && hb_ue_seen) rsp_cause = CAUSE_ECC_UE;
      // a watchdog machine check reports no flags and no element, whatever
      // the stalled instruction reports during the trap sequence
      if (wdog_head_q) begin
        rsp_cause = CAUSE_WATCHDOG;
        rsp_flags = '0;
        rsp_elem  = '0;
      end
    end else begin
      case (head_id.kind)
        K_SETVL:        rsp_result = LANE_W'(head_vcfg.vl);
        K_GETFLAGS:     rsp_result = LANE_W'(accrued_q);
        K_VEC, K_STORE: rsp_result = head_res.result;
        default:        rsp_result = '0;
      endcase
    end
  end

  assign cmt_word = rsp_word(
      rsp_status, rsp_flags, rsp_cause, head_id.host_tag, rsp_elem, head_id.seq, rsp_result
  );
  assign bus_word = rsp_word(
      ST_BUS_ERROR, '0, buserr.err.cause, buserr.err.host_tag, '0, buserr.err.seq, '0
  );

  // ---------------------------------------------------------------------------
  // Response FIFO: one writer per cycle, BUS_ERROR first. A BUS_ERROR follows
  // its store's response because the store's response entered the FIFO at
  // its commit, before the store was released to AXI.
  // ---------------------------------------------------------------------------
  assign buserr.ready = !rsp_full;
  assign rsp_push = bus_go || (retire && need_rsp);
  assign rsp_wdata = bus_go ? bus_word : cmt_word;

  ogv_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(RSP_DEPTH)
  ) u_rspq (
      .clk    (clk),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (rsp_push),
      .wdata_i(rsp_wdata),
      .full_o (rsp_full),
      .pop_i  (m_rsp.tvalid && m_rsp.tready),
      .rdata_o(m_rsp.tdata),
      .empty_o(rsp_empty),
      .count_o()
  );

  assign m_rsp.tvalid = !rsp_empty;
  assign m_rsp.tlast  = 1'b1;

  // ---------------------------------------------------------------------------
  // Registered broadcast and status
  // ---------------------------------------------------------------------------
  logic  commit_valid_q;
  tag_t  commit_tag_q;
  logic  vcfg_valid_q;
  vcfg_t vcfg_q;
  logic  done_evt_q;
  logic  perf_cmd_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      commit_valid_q <= 1'b0;
      vcfg_valid_q   <= 1'b0;
      done_evt_q     <= 1'b0;
      perf_cmd_q     <= 1'b0;
      trapped_q      <= 1'b0;
      accrued_q      <= '0;
      guard_q        <= '0;
    end else begin
      commit_valid_q <= ok_commit;
      vcfg_valid_q   <= ok_commit && cfg_kind(head_id.kind);
      done_evt_q     <= retire && head_id.irq;
      perf_cmd_q     <= retire;
      trapped_q      <= trapped_d;
      accrued_q      <= accrued_d;
      guard_q        <= guard_d;
    end
  end

  // The flush pulse: the commit unit's own flop (ctl.flush, this unit's
  // history buffer and completion queue) and one copy per destination unit.
  // Each copy is a flop of its own with the same input, kept apart from the
  // others in synthesis (keep attribute), so that each destination's loads
  // hang on one short net and the flush reaches no unit through another
  // unit's buffer tree.
  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_ni) flush_q <= 1'b0;
    else flush_q <= flush_now;
  end

  for (genvar d = 0; d < NFL; d++) begin : g_flush_rep
    logic rep_q;

    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_ni) rep_q <= 1'b0;
      else rep_q <= flush_now;
    end

    assign flush_rep_o[d] = rep_q;
  end

  // Payload of the broadcast pulses (datapath: enables, no reset).
  always_ff @(posedge clk) begin
    if (ok_commit) commit_tag_q <= head_tag;
  end

  always_ff @(posedge clk) begin
    if (ok_commit && cfg_kind(head_id.kind)) vcfg_q <= head_vcfg;
  end

  // Fault-only-first load: its VL (the result of its OK report) one cycle
  // after its OK retirement, as the configuration broadcast.
  logic                     fof_valid_q;
  logic [ogv_pkg::VL_W-1:0] fof_vl_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) fof_valid_q <= 1'b0;
    else fof_valid_q <= ok_commit && head_id.fof;
  end

  always_ff @(posedge clk) begin
    if (ok_commit && head_id.fof) fof_vl_q <= head_res.result[ogv_pkg::VL_W-1:0];
  end

  assign fof.valid        = fof_valid_q;
  assign fof.vl           = fof_vl_q;

  assign ctl.commit_valid = commit_valid_q;
  assign ctl.commit_tag   = commit_tag_q;
  assign ctl.flush        = flush_q;
  assign ctl.trapped      = trapped_q;
  assign ctl.vcfg_valid   = vcfg_valid_q;
  assign ctl.vcfg         = vcfg_q;
  assign ctl.cq_busy      = !cq_empty;

  assign done_evt_o       = done_evt_q;
  assign idle_o           = cq_empty && ctl.lsu_wr_idle && (guard_q == '0);
  assign trapped_o        = trapped_q;
  assign perf_cmd_o       = perf_cmd_q;

endmodule
