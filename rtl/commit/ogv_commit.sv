// ogv_commit: completion queue, in-order commit and the response stream.
// Function : retires the completion-queue head (ogv_commit_cq) in order, at
//            most one per cycle, when it is complete (FENCE: also when the
//            committed stores have finished) and the response FIFO has room.
//            Keeps the accrued flags and the trapped state, takes traps and
//            machine checks at the head (response, flush, younger entries
//            answered FLUSHED), and merges asynchronous BUS_ERROR reports into
//            the response stream.
// Latency  : an entry complete in cycle t retires in t+1 at the earliest; its
//            response is on m_rsp in t+2. ctl outputs are registered: commit
//            and flush pulses follow the retiring cycle by one cycle.
// Handshake: alloc ready = queue not full; cpl valid only; buserr valid/ready
//            (accepted whenever the response FIFO has room, ahead of commit);
//            m_rsp AXI4-Stream, one beat per response, TLAST high.
module ogv_commit #(
    parameter ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE
) (
    // clock and reset
    input  logic               clk,
    input  logic               rst_ni,
    // completion-queue allocation (from issue)
           ogv_alloc_if.commit alloc,
    // completion reports: [0..NFMA-1] FMA pipes, [NFMA] load, [NFMA+1] store
           ogv_cpl_if.commit   cpl       [CFG.nfma+3],
    // asynchronous write-response errors (from the LSU)
           ogv_buserr_if.dst   buserr,
    // commit broadcast to every unit
           ogv_ctl_if.commit   ctl,
    // responses (AXI4-Stream manager, 128-bit)
           ogv_axis_if.src     m_rsp,
    // status and events
    output logic               done_evt_o,              // pulse: a command with IRQ set committed
    output logic               idle_o,                  // queue empty and committed stores finished
    output logic               trapped_o,
    output logic               perf_cmd_o               // pulse per retired command
);

  import ogv_pkg::*;
  import ogv_commit_pkg::*;

  localparam int unsigned NCPL = CFG.nfma + 3;  // FMA pipes, load, store, divide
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
  logic    flush_now;  // a trap or machine check retires this cycle
  logic    flush_q;  // registered flush pulse (ctl.flush)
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
      .flush_all_i   (flush_now),
      .flush_alloc_i (flush_q),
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
  logic               rollback_done;
  logic               ok_commit;
  logic [GUARD_W-1:0] guard_q;
  logic [GUARD_W-1:0] guard_d;

  // History-buffer hook: a rollback would hold the trap sequence here until
  // the destinations of the trapping and younger instructions are restored,
  // before the TRAP or MCHECK response and the flush. This build has no
  // history buffer, so the trap retires at once.
  assign rollback_done = 1'b1;

  assign head_trap = !head_flushed && (head_res.trap || head_res.mcheck);
  assign need_rsp = head_flushed || head_trap || !head_id.suppress;
  assign fence_wait = (head_id.kind == K_FENCE) && !head_flushed
      && !(ctl.lsu_wr_idle && guard_q == '0);
  assign bus_go = buserr.valid && !rsp_full;

  // The head retires when complete (flushed entries need no report), when a
  // FENCE has seen every committed store finish, and when its response, if
  // any, can enter the FIFO in this cycle (a pending BUS_ERROR goes first).
  always_comb begin
    retire = head_valid && (head_flushed || head_done) && !fence_wait;
    if (need_rsp && (rsp_full || buserr.valid)) retire = 1'b0;
    if (head_trap && !rollback_done) retire = 1'b0;
  end

  assign flush_now = retire && head_trap;
  assign ok_commit = retire && !head_flushed && !head_trap;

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
    if (flush_now) trapped_d = 1'b1;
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
      rsp_status = head_res.mcheck ? ST_MCHECK : ST_TRAP;
      rsp_cause  = head_res.cause;
      rsp_elem   = head_res.elem;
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
      flush_q        <= 1'b0;
      vcfg_valid_q   <= 1'b0;
      done_evt_q     <= 1'b0;
      perf_cmd_q     <= 1'b0;
      trapped_q      <= 1'b0;
      accrued_q      <= '0;
      guard_q        <= '0;
    end else begin
      commit_valid_q <= ok_commit;
      flush_q        <= flush_now;
      vcfg_valid_q   <= ok_commit && cfg_kind(head_id.kind);
      done_evt_q     <= retire && head_id.irq;
      perf_cmd_q     <= retire;
      trapped_q      <= trapped_d;
      accrued_q      <= accrued_d;
      guard_q        <= guard_d;
    end
  end

  // Payload of the broadcast pulses (datapath: enables, no reset).
  always_ff @(posedge clk) begin
    if (ok_commit) commit_tag_q <= head_tag;
  end

  always_ff @(posedge clk) begin
    if (ok_commit && cfg_kind(head_id.kind)) vcfg_q <= head_vcfg;
  end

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
