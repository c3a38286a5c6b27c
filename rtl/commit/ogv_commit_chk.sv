// ogv_commit_chk: assertions of the commit unit, bound into ogv_commit.
// Function : completion queue never over- or underflows, at most one
//            retirement per cycle and in tag order, reports name live entries
//            and complete each once, the response FIFO is never written when
//            full and m_rsp holds a beat under back-pressure (no response is
//            lost), bus-error reports are held until accepted, and a
//            committed store lowers lsu_wr_idle no later than the first cycle
//            the FENCE guard has run out (the guard's premise), every trap or
//            machine check retires after a whole history-buffer restore, and
//            every per-unit flush copy equals ctl.flush.
// Latency  : none (checker only).
// Handshake: none.
module ogv_commit_chk #(
    parameter ogv_pkg::cfg_t CFG         = ogv_pkg::CFG_EDGE,
    parameter int unsigned   NCPL        = CFG.nfma + 4,
    // cycles after a store's commit during which commit ignores lsu_wr_idle
    parameter int unsigned   FENCE_GUARD = 3,
    // destinations of the flush copies
    parameter int unsigned   NFL         = ogv_commit_pkg::nflush(CFG.nfma)
) (
    input logic                                          clk,
    input logic                                          rst_ni,
    // completion queue
    input logic             [$clog2(CFG.cq_depth+1)-1:0] cq_count,
    input logic                                          alloc_valid,
    input logic                                          alloc_ready,
    input ogv_pkg::tag_t                                 alloc_tag,
    input ogv_pkg::tag_t                                 alloc_uop_tag,
    input logic             [          CFG.cq_depth-1:0] ent_valid,
    input logic             [          CFG.cq_depth-1:0] ent_done,
    input logic             [          CFG.cq_depth-1:0] ent_flushed,
    input logic             [          CFG.cq_depth-1:0] ent_wrap,
    input logic             [                  NCPL-1:0] rep_valid,
    input ogv_pkg::tag_t                                 rep_tag         [NCPL],
    // head
    input logic                                          retire,
    input logic                                          head_valid,
    input ogv_pkg::tag_t                                 head_tag,
    input logic                                          ok_commit,
    input logic                                          trap_retire,
    input logic                                          head_flushed,
    // trap sequence: restore start, restore running
    input logic                                          hb_restore,
    input logic                                          hb_busy,
    // responses
    input logic                                          rsp_push,
    input logic                                          rsp_full,
    input logic                                          m_tvalid,
    input logic                                          m_tready,
    input logic             [        ogv_pkg::RSP_W-1:0] m_tdata,
    input logic                                          bus_valid,
    input logic                                          bus_ready,
    input ogv_pkg::buserr_t                              bus_err,
    // broadcast
    input logic                                          ctl_commit_valid,
    input logic                                          ctl_flush,
    input logic             [                   NFL-1:0] flush_rep,
    // FENCE guard
    input logic                                          store_commit,
    input logic                                          lsu_wr_idle
);

  import ogv_pkg::*;

  localparam int unsigned DEPTH = CFG.cq_depth;
  localparam int unsigned IDX_W = $clog2(DEPTH);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_ni);

  // Expected tag of the next retirement (program order).
  tag_t exp_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      exp_q <= '0;
    end else if (retire) begin
      if (32'(exp_q.idx) == DEPTH - 1) exp_q <= '{wrap: !exp_q.wrap, idx: '0};
      else exp_q <= '{wrap: exp_q.wrap, idx: exp_q.idx + 1'b1};
    end
  end

  a_cq_bound :
  assert property (32'(cq_count) <= DEPTH)
  else $error("ogv_commit: completion queue count above its depth");

  a_alloc_not_full :
  assert property (alloc_valid && alloc_ready |-> 32'(cq_count) < DEPTH)
  else $error("ogv_commit: allocation into a full completion queue");

  a_alloc_tag :
  assert property (alloc_valid && alloc_ready |-> alloc_uop_tag == alloc_tag)
  else $error("ogv_commit: allocated uop carries a tag other than the one offered");

  a_no_underflow :
  assert property (retire |-> head_valid && cq_count != '0)
  else $error("ogv_commit: retirement from an empty completion queue");

  a_one_retire :
  assert property ($onehot0({ok_commit, trap_retire, retire && head_flushed}))
  else $error("ogv_commit: more than one retirement kind in a cycle");

  a_retire_order :
  assert property (retire |-> head_tag == exp_q)
  else $error("ogv_commit: retirement out of tag order");

  a_commit_not_flush :
  assert property (!(ctl_commit_valid && ctl_flush))
  else $error("ogv_commit: commit and flush pulses in one cycle");

  for (genvar p = 0; p < NCPL; p++) begin : g_rep
    logic [IDX_W-1:0] ri;
    assign ri = rep_tag[p].idx[IDX_W-1:0];

    a_rep_live :
    assert property (rep_valid[p] |-> ent_valid[ri] && ent_wrap[ri] == rep_tag[p].wrap)
    else $error("ogv_commit: report on port %0d names no live entry", p);

    a_rep_once :
    assert property (rep_valid[p] && !ent_flushed[ri] |-> !ent_done[ri])
    else $error("ogv_commit: second report on port %0d for one entry", p);

    for (genvar q = p + 1; q < NCPL; q++) begin : g_pair
      a_rep_distinct :
      assert property (rep_valid[p] && rep_valid[q] |-> rep_tag[p] != rep_tag[q])
      else $error("ogv_commit: ports %0d and %0d report one entry together", p, q);
    end
  end

  a_rsp_room :
  assert property (rsp_push |-> !rsp_full)
  else $error("ogv_commit: response FIFO written while full (response lost)");

  a_rsp_held :
  assert property (m_tvalid && !m_tready |=> m_tvalid && $stable(m_tdata))
  else $error("ogv_commit: m_rsp beat changed under back-pressure");

  // A store that retires in cycle t is on ctl.commit_valid in t+1; commit's
  // FENCE guard ignores lsu_wr_idle in t+1 .. t+FENCE_GUARD and trusts it
  // again in t+FENCE_GUARD+1, so the LSU must have lowered it by then.
  a_fence_guard :
  assert property (store_commit |-> ##[1:FENCE_GUARD+1] !lsu_wr_idle)
  else $error("ogv_commit: committed store left lsu_wr_idle high past the FENCE guard");

  // A TRAP or MCHECK head retires only after the restore of its trap sequence
  // has run and ended (commit chapter, Trap sequence and Machine checks): the
  // flag is set by the restore start and cleared by the trap retirement.
  logic restored_q;

  always_ff @(posedge clk) begin
    if (!rst_ni || trap_retire) restored_q <= 1'b0;
    else if (hb_restore) restored_q <= 1'b1;
  end

  a_trap_restored :
  assert property (trap_retire |-> restored_q && !hb_busy)
  else $error("ogv_commit: trap or machine check retired without a whole restore");

  a_flush_rep :
  assert property (flush_rep == {NFL{ctl_flush}})
  else $error("ogv_commit: a per-unit flush copy differs from ctl.flush");

  a_bus_held :
  assert property (bus_valid && !bus_ready |=> bus_valid && $stable(bus_err))
  else $error("ogv_commit: bus-error report withdrawn before it was accepted");

endmodule

bind ogv_commit ogv_commit_chk #(
    .CFG        (CFG),
    .NCPL       (NCPL),
    .FENCE_GUARD(FENCE_GUARD),
    .NFL        (NFL)
) u_commit_chk (
    .clk             (clk),
    .rst_ni          (rst_ni),
    .cq_count        (u_cq.cnt_q),
    .alloc_valid     (alloc.valid),
    .alloc_ready     (alloc.ready),
    .alloc_tag       (alloc.tag),
    .alloc_uop_tag   (alloc.uop.tag),
    .ent_valid       (u_cq.valid_q),
    .ent_done        (u_cq.done_q),
    .ent_flushed     (u_cq.flushed_q),
    .ent_wrap        (u_cq.wrap_q),
    .rep_valid       (u_cq.rep_valid),
    .rep_tag         (u_cq.rep_tag),
    .retire          (retire),
    .head_valid      (head_valid),
    .head_tag        (head_tag),
    .ok_commit       (ok_commit),
    .trap_retire     (trap_retire),
    .head_flushed    (head_flushed),
    .hb_restore      (hb_restore),
    .hb_busy         (hb_busy),
    .rsp_push        (rsp_push),
    .rsp_full        (rsp_full),
    .m_tvalid        (m_rsp.tvalid),
    .m_tready        (m_rsp.tready),
    .m_tdata         (m_rsp.tdata),
    .bus_valid       (buserr.valid),
    .bus_ready       (buserr.ready),
    .bus_err         (buserr.err),
    .ctl_commit_valid(ctl.commit_valid),
    .ctl_flush       (ctl.flush),
    .flush_rep       (flush_rep_o),
    .store_commit    (ok_commit && head_id.kind == ogv_commit_pkg::K_STORE),
    .lsu_wr_idle     (ctl.lsu_wr_idle)
);
