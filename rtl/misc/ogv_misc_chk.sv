// ogv_misc_chk: bound assertion checker of ogv_misc (bound by ogv_misc_bind).
// Function : the shared-port read request holds its slot until granted
//            (also across a flush); a refused write holds req and payload
//            unless a flush intervenes; a read event only the cycle after a
//            granted read outside a flush cycle (so none the cycle after a
//            flush); no write request or completion in a flush cycle; one
//            completion per accepted uop; the result queue is
//            never pushed while full; short and convert passes never reach
//            the gather stage together; a convert pass leaves the converter
//            cores with their valid bits; a write is granted after at most
//            WB_WAIT_BOUND refused cycles (the writeback network's bound of an
//            arbitrated writer); a converter's residue error comes only with
//            its output valid, and its residue report exactly in the next
//            cycle.
// Latency  : none (checker only).
// Handshake: observes the unit's handshakes.
module ogv_misc_chk #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   BW  = ogv_pkg::beat_w(CFG),
    localparam int unsigned   NL  = CFG.nlanes,
    localparam int unsigned   NC  = ogv_misc_pkg::CVT_NCHK
) (
    // clock, reset, flush
    input logic                                            clk,
    input logic                                            rst_ni,
    input logic                                            flush,
    // uop queue
    input logic                                            uop_push,
    input logic           [ogv_pkg::TAG_IDX_W-1:0]         uop_tag,
    // shared read port and read event
    input logic                                            rd_req,
    input logic                                            rd_gnt,
    input ogv_pkg::slot_t                                  rd_slot,
    input logic                                            evt_valid,
    // writer
    input logic                                            wr_req,
    input logic                                            wr_gnt,
    input ogv_pkg::slot_t                                  wr_slot,
    input logic                                            wr_par,
    input logic           [                BW-1:0]         wr_wdata,
    // completion
    input logic                                            cpl_valid,
    input logic           [ogv_pkg::TAG_IDX_W-1:0]         cpl_tag,
    // internal
    input logic                                            rq_push,
    input logic                                            rq_full,
    input logic                                            g_short,
    input logic                                            g_cvt,
    input logic           [                NL-1:0]         cvt_ovalid,
    // converter residue errors per lane and slot (with the output) and
    // reports per lane and checker (a cycle later)
    input logic           [                NL-1:0][   1:0] cvt_res_err,
    input logic           [                NL-1:0][NC-1:0] cvt_res_rep
);

  localparam int unsigned NTAG = 1 << ogv_pkg::TAG_IDX_W;

  // Checks start with the first reset (random initial state before it).
  logic rst_seen_q;
  logic chk_off;
  initial rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  assign chk_off = !rst_ni || !rst_seen_q;

  // Uops accepted and not yet completed, by tag index (checker-only state).
  logic [NTAG-1:0] pend_q;
  always_ff @(posedge clk) begin
    if (!rst_ni || flush) begin
      pend_q <= '0;
    end else begin
      if (cpl_valid) pend_q[cpl_tag] <= 1'b0;
      if (uop_push) pend_q[uop_tag] <= 1'b1;
    end
  end

  a_rd_hold :
  assert property (@(posedge clk) disable iff (chk_off) rd_req && !rd_gnt |=> rd_req && $stable(
      rd_slot
  ))
  else $error("ogv_misc: read request dropped or changed before its grant");

  a_wr_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      wr_req && !wr_gnt |=> flush || (wr_req && $stable(
      wr_slot
  ) && $stable(
      wr_par
  ) && $stable(
      wr_wdata
  )))
  else $error("ogv_misc: write request dropped or changed before its grant");

  // The read event comes from a register, the cycle after the grant; one in
  // a flush cycle belongs to a read of the cycle before (the scoreboard's
  // flush reset takes precedence over it).
  a_evt_granted :
  assert property (@(posedge clk) disable iff (chk_off) evt_valid |-> $past(
      rd_req && rd_gnt && !flush
  ))
  else $error("ogv_misc: read event without a granted read in the cycle before");

  a_quiet_in_flush :
  assert property (@(posedge clk) disable iff (chk_off) flush |-> !wr_req && !cpl_valid)
  else $error("ogv_misc: write or completion in a flush cycle");

  a_cpl_once :
  assert property (@(posedge clk) disable iff (chk_off) cpl_valid |-> pend_q[cpl_tag])
  else $error("ogv_misc: completion of a uop not pending (tag %0d)", cpl_tag);

  a_rq_room :
  assert property (@(posedge clk) disable iff (chk_off) rq_push |-> !rq_full)
  else $error("ogv_misc: result queue pushed while full");

  // Bounded write wait: after WB_WAIT_LIMIT refused cycles of an arbitrated
  // writer the writeback network holds the bank (no FMA beat launches into
  // it); the write is granted after at most WB_WAIT_BOUND refused cycles.
  localparam int unsigned WR_BOUND = ogv_pkg::WB_WAIT_BOUND + 1;
  int unsigned refused_q;
  always_ff @(posedge clk) begin
    if (!rst_ni || flush || !wr_req || wr_gnt) refused_q <= 0;
    else refused_q <= refused_q + 1;
  end

  a_wr_bounded :
  assert property (@(posedge clk) disable iff (chk_off) refused_q < WR_BOUND)
  else $error("ogv_misc: write refused for %0d cycles", refused_q);

  a_gather_one :
  assert property (@(posedge clk) disable iff (chk_off) !(g_short && g_cvt))
  else $error("ogv_misc: short and convert passes at the gather stage together");

  a_cvt_valid :
  assert property (@(posedge clk) disable iff (chk_off) g_cvt |-> (&cvt_ovalid))
  else $error("ogv_misc: convert pass without the converter cores' valid bits");

  for (genvar l = 0; l < NL; l++) begin : g_res
    a_res_err_valid :
    assert property (@(posedge clk) disable iff (chk_off) (cvt_res_err[l] != '0) |-> cvt_ovalid[l])
    else $error("ogv_misc: converter residue error without its output valid (lane %0d)", l);

    a_res_rep :
    assert property (@(posedge clk) disable iff (chk_off)
        (cvt_res_err[l] != '0) |=> (cvt_res_rep[l] != '0))
    else $error("ogv_misc: converter residue error not reported (lane %0d)", l);

    a_res_rep_cause :
    assert property (@(posedge clk) disable iff (chk_off) (cvt_res_rep[l] != '0) |-> $past(
        cvt_res_err[l] != '0
    ))
    else $error("ogv_misc: converter residue report without an error (lane %0d)", l);
  end

endmodule
