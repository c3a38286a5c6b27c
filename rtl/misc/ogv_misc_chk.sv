// ogv_misc_chk: bound assertion checker of ogv_misc (bound by ogv_misc_bind).
// Function : the shared-port read request holds its slot until granted
//            (also across a flush); a refused write holds req and payload,
//            also in a flush cycle, and drops after a flush; a write request
//            meets its WAW/WAR check in every cycle it is up; nothing granted
//            and no completion in a flush cycle; a pending forwarded beat is
//            on the bus in the next cycle; a read event only the cycle after
//            a granted read outside a flush cycle; one completion per uop;
//            the result queue is never pushed while full; short and convert
//            passes never reach the gather stage together; a convert pass
//            leaves the converter cores with their valid bits; a write is
//            granted after at most WB_WAIT_BOUND refused cycles; a residue
//            error comes only with its output valid, its report a cycle later.
// Latency  : none (checker only).
// Handshake: observes the unit's handshakes.
module ogv_misc_chk #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   BW  = ogv_pkg::beat_w(CFG),
    localparam int unsigned   NS  = ogv_pkg::nslot(CFG),
    localparam int unsigned   NG  = ogv_pkg::NGEN,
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
    input ogv_pkg::gen_t                                   wr_gen,
    // scoreboard view
    input logic           [                NS-1:0][NG-1:0] sb_written,
    input logic           [                NS-1:0][NG-1:0] sb_rd_idle,
    input logic           [                NS-1:0][NG-1:0] sb_wr_ok,
    // forwarding: pending beat and bus
    input logic                                            fwd_pend,
    input ogv_pkg::slot_t                                  fwd_pend_slot,
    input ogv_pkg::gen_t                                   fwd_pend_par,
    input logic                                            fwd_valid,
    input ogv_pkg::slot_t                                  fwd_slot,
    input ogv_pkg::gen_t                                   fwd_par,
    input logic           [                BW-1:0]         fwd_data,
    // completion
    input logic                                            cpl_valid,
    input logic           [ogv_pkg::TAG_IDX_W-1:0]         cpl_tag,
    // internal
    input logic                                            rq_push,
    input logic                                            rq_full,
    input logic           [                   2:0]         rq_count,
    input logic                                            dup,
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

  // The request leaves the write register: a refused request stays up, with
  // its payload, also in a flush cycle (the flush clears it at its end).
  a_wr_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      wr_req && !wr_gnt && !flush |=> wr_req && $stable(
      wr_slot
  ) && $stable(
      wr_par
  ) && $stable(
      wr_gen
  ) && $stable(
      wr_wdata
  ))
  else $error("ogv_misc: write request dropped or changed before its grant");

  a_wr_par :
  assert property (@(posedge clk) disable iff (chk_off) wr_req |-> (wr_par == wr_gen[0]))
  else $error("ogv_misc: write parity is not the generation's");

  a_wr_drop_after_flush :
  assert property (@(posedge clk) disable iff (chk_off) flush |=> !wr_req)
  else $error("ogv_misc: write request after a flush cycle");

  // The check made when the beat entered the write register still holds in
  // every cycle the request is up (monotonic while this writer is pending).
  localparam int unsigned SI_W = $clog2(NS);
  logic          [SI_W-1:0] wr_si;
  ogv_pkg::gen_t            wr_old;
  assign wr_si  = wr_slot[SI_W-1:0];
  assign wr_old = wr_gen - 1'b1;

  a_wr_checked :
  assert property (@(posedge clk) disable iff (chk_off) wr_req |-> (sb_written[wr_si][wr_old] &&
      sb_rd_idle[wr_si][wr_old]) || sb_wr_ok[wr_si][wr_gen])
  else $error("ogv_misc: write request whose WAW/WAR check does not hold (slot %0d)", wr_slot);

  // Forwarding rule: the beat pending in cycle L is on the bus in L + 1 (not
  // in a flush cycle), with its slot, two-bit generation and the data written.
  a_fwd_next :
  assert property (@(posedge clk) disable iff (chk_off)
      fwd_pend && !flush |=> flush || (fwd_valid && (fwd_slot == $past(
      fwd_pend_slot
  )) && (fwd_par == $past(
      fwd_pend_par
  )) && (fwd_data == $past(
      wr_wdata
  ))))
  else $error("ogv_misc: pending beat not on the forwarding bus in the next cycle");

  a_fwd_pend_is_wr :
  assert property (@(posedge clk) disable iff (chk_off) fwd_pend |-> wr_req &&
      (fwd_pend_slot == wr_slot) && (fwd_pend_par == wr_gen))
  else $error("ogv_misc: pending beat is not the write register's");

  // A beat taken into the write register from the gather stage is the only
  // entry of the result queue in the next cycle, where it is dropped.
  a_dup_one :
  assert property (@(posedge clk) disable iff (chk_off) dup |-> (rq_count == 3'd1))
  else $error("ogv_misc: gather-stage write with other entries in the result queue");

  // The read event comes from a register, the cycle after the grant; one in
  // a flush cycle belongs to a read of the cycle before (the scoreboard's
  // flush reset takes precedence over it).
  a_evt_granted :
  assert property (@(posedge clk) disable iff (chk_off) evt_valid |-> $past(
      rd_req && rd_gnt && !flush
  ))
  else $error("ogv_misc: read event without a granted read in the cycle before");

  a_quiet_in_flush :
  assert property (@(posedge clk) disable iff (chk_off) flush |-> !wr_gnt && !cpl_valid)
  else $error("ogv_misc: write grant or completion in a flush cycle");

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
