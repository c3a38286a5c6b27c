// ogv_issue_chk: bound assertion checker of ogv_issue (bound by ogv_issue_bind).
// Function : at most one instruction issues per cycle and into at most one
//            queue; nothing issues in a flush cycle or while the VRF is being
//            cleared; an issued FMA uop reaches one pipe queue in the next
//            cycle with two pipes (push register), in its decision cycle with
//            one; an issued load, store, DIV or MISC uop enters the two-entry
//            unit push buffer, which offers its head until its unit takes it,
//            takes a uop only with its skid entry empty, never holds the skid
//            entry alone and pushes one unit queue at a time; the output
//            flush copy equals ctl.flush; no push
//            into a full pipe queue; only the units of this build are
//            presented; uop_i is held until accepted and its ready is the
//            occupancy flop but for the CLRTRAP term; a CLRTRAP enters only an
//            empty issue register and is never held at a flush; an FMA
//            pipe's VRF read is granted in its request cycle.
// Latency  : none (checker only).
// Handshake: observes the uop, allocation and queue handshakes.
module ogv_issue_chk #(
    parameter  ogv_pkg::cfg_t CFG  = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NFMA = CFG.nfma
) (
    // clock and reset
    input logic clk,
    input logic rst_ni,
    // control
    input logic flush,
    input logic init_busy,
    // uop input and allocation
    input logic uop_valid,
    input logic uop_ready,
    input ogv_pkg::unit_e uop_unit,
    input logic uop_clrtrap,  // the presented uop is a CLRTRAP
    input logic issue,
    input logic alloc_valid,
    input logic alloc_ready,
    // unit queues
    input logic fma_iss,  // an FMA uop issues
    input logic push_pend,  // an FMA uop is pushed into a pipe queue
    input logic reg_valid,  // the issue register holds a uop
    input logic reg_clrtrap,  // ... a CLRTRAP
    input logic [NFMA-1:0] q_push,
    input logic [NFMA-1:0] q_full,
    input logic x_iss,  // a load/store/DIV/MISC uop issues
    input logic x_valid,  // the unit push buffer's head holds a uop
    input logic x_skid,  // ... and its skid entry
    input logic flush_gate,  // the output copy of the flush
    input logic ld_push,
    input logic st_push,
    input logic div_push,
    input logic misc_push,
    input logic full_n,  // the issue register's occupancy flop
    // FMA pipes' VRF read requests and grants (always granted)
    input logic [NFMA-1:0][ogv_issue_pkg::NRD-1:0] fma_rd_req,
    input logic [NFMA-1:0][ogv_issue_pkg::NRD-1:0] fma_rd_gnt
);

  import ogv_pkg::*;

  // Checks start with the first reset: before it, state and inputs are unknown
  // (random initial values in simulation). Checker-only state.
  logic rst_seen_q;
  logic chk_off;
  initial rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  assign chk_off = !rst_ni || !rst_seen_q;

  a_issue_is_alloc :
  assert property (@(posedge clk) disable iff (chk_off) issue == (alloc_valid && alloc_ready))
  else $error("ogv_issue: issue without allocation or allocation without issue");

  logic [3:0] x_pushes;  // pushes from the unit push buffer

  assign x_pushes = {ld_push, st_push, div_push, misc_push};

  a_one_queue :
  assert property (@(posedge clk) disable iff (chk_off) !(fma_iss && x_iss))
  else $error("ogv_issue: an issue into two kinds of queue");

  a_one_unit_push :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(x_pushes))
  else $error("ogv_issue: more than one unit queue pushed in a cycle");

  a_push_is_issue :
  assert property (@(posedge clk) disable iff (chk_off) (fma_iss || x_iss) |-> issue)
  else $error("ogv_issue: queue push without issue");

  a_xpush_from_reg :
  assert property (@(posedge clk) disable iff (chk_off) (|x_pushes) |-> (x_valid && !flush))
  else $error("ogv_issue: unit queue push without the unit push buffer");

  a_xpush_next :
  assert property (@(posedge clk) disable iff (chk_off) x_iss |=> (x_valid || flush))
  else $error("ogv_issue: an issued uop did not reach the unit push buffer");

  a_xpush_room :
  assert property (@(posedge clk) disable iff (chk_off) x_iss |-> !x_skid)
  else $error("ogv_issue: unit push buffer overwritten before its uop was taken");

  a_xpush_skid :
  assert property (@(posedge clk) disable iff (chk_off) x_skid |-> x_valid)
  else $error("ogv_issue: unit push buffer skid entry held behind an empty head");

  a_flush_copy :
  assert property (@(posedge clk) disable iff (chk_off) flush_gate == flush)
  else $error("ogv_issue: the output flush copy differs from ctl.flush");

  a_xpush_held :
  assert property (@(posedge clk) disable iff (chk_off)
      (x_valid && !(|x_pushes) && !flush) |=> x_valid)
  else $error("ogv_issue: unit push buffer dropped a uop not taken");

  a_ready_flop :
  assert property (@(posedge clk) disable iff (chk_off) uop_ready |-> full_n)
  else $error("ogv_issue: uop_i.ready high with two uops held");

  a_ready_occ :
  assert property (@(posedge clk) disable iff (chk_off)
      (full_n && !(uop_clrtrap && reg_valid)) |-> uop_ready)
  else $error("ogv_issue: uop_i.ready low with room in the issue register");

  a_one_pipe :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(q_push))
  else $error("ogv_issue: more than one pipe queue pushed in a cycle");

  a_pipe_push :
  assert property (@(posedge clk) disable iff (chk_off) (|q_push) == (push_pend && !flush))
  else $error("ogv_issue: pipe queue push without its push register, or the push lost");

  if (NFMA > 1) begin : g_staged
    a_push_next :
    assert property (@(posedge clk) disable iff (chk_off) fma_iss |=> push_pend || flush)
    else $error("ogv_issue: an issued FMA uop did not reach the push register");
  end
  a_clrtrap_alone :
  assert property (@(posedge clk) disable iff (chk_off)
      (uop_valid && uop_ready && uop_clrtrap) |-> !reg_valid)
  else $error("ogv_issue: a CLRTRAP entered the issue register behind another uop");
  a_clrtrap_flush :
  assert property (@(posedge clk) disable iff (chk_off) flush |-> !(reg_valid && reg_clrtrap))
  else $error("ogv_issue: a CLRTRAP held in the issue register at a flush");

  a_no_issue_flush :
  assert property (@(posedge clk) disable iff (chk_off) issue |-> !flush)
  else $error("ogv_issue: issue in a flush cycle");

  a_no_issue_init :
  assert property (@(posedge clk) disable iff (chk_off) issue |-> !init_busy)
  else $error("ogv_issue: issue while the VRF clear runs");

  for (genvar p = 0; p < NFMA; p++) begin : g_q
    a_push_not_full :
    assert property (@(posedge clk) disable iff (chk_off) q_push[p] |-> !q_full[p])
    else $error("ogv_issue: push into the full queue of pipe %0d", p);
  end

  a_known_unit :
  assert property (@(posedge clk) disable iff (chk_off)
      uop_valid |-> (uop_unit inside {UNIT_NONE, UNIT_FMA, UNIT_DIV, UNIT_LOAD, UNIT_STORE,
      UNIT_MISC}))
  else $error("ogv_issue: uop for a unit this build does not have");

  // A CLRTRAP is exempt: the front end offers it only while the completion
  // queue is empty (command front end chapter), so a CLRTRAP refused because
  // the issue register holds an older uop is withdrawn when that uop
  // allocates, and offered again once the queue has drained.
  a_uop_held :
  assert property (@(posedge clk) disable iff (chk_off)
      (uop_valid && !uop_ready && !flush && !uop_clrtrap) |=> (uop_valid || flush))
  else $error("ogv_issue: uop_i withdrawn before it was accepted");

  a_fma_rd_gnt :
  assert property (@(posedge clk) disable iff (chk_off) (fma_rd_req & ~fma_rd_gnt) == '0)
  else $error("ogv_issue: an FMA pipe's VRF read not granted in its request cycle");

endmodule
