// ogv_safety_chk: assertions of the safety manager, bound into ogv_safety.
// Function : checks the safety chapter's rules: a syndrome bit is set only by
//            a report of its source and cleared only by a software clear of
//            that bit (a report wins); the first error is taken only from a
//            report while none is held, then stays unchanged until a clear
//            leaves no syndrome bit set, and it is held exactly while a
//            syndrome bit is set; every source and residue block counter
//            steps by one per reporting cycle, saturates at its maximum
//            (never wraps) and changes otherwise only by a software clear.
// Latency  : none (checker only).
// Handshake: none.
module ogv_safety_chk #(
    localparam int unsigned NS = ogv_pkg::NFSRC,
    localparam int unsigned NB = ogv_pkg::NRBLK,
    localparam int unsigned CW = ogv_safety_pkg::CNT_W
) (
    input logic                                        clk,
    input logic                                        rst_ni,
    // reports of this cycle: per source (residue: any port) and per block
    input logic                       [NS-1:0]         rep,
    input logic                       [NB-1:0]         rblk,
    // software controls (register block pulses)
    input logic                                        synd_clr,
    input logic                       [NS-1:0]         synd_clr_mask,
    input logic                                        cnt_clr,
    input logic                       [   2:0]         cnt_clr_idx,
    input logic                                        rcnt_clr,
    input logic                       [   3:0]         rcnt_clr_idx,
    // state
    input logic                       [NS-1:0]         synd_q,
    input ogv_safety_pkg::first_err_t                  first_q,
    input logic                       [NS-1:0][CW-1:0] cnt_q,
    input logic                       [NB-1:0][CW-1:0] rcnt_q
);

  localparam logic [CW-1:0] CNT_MAX = '1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_ni);

  logic rearm;  // a clear that leaves no syndrome bit set

  assign rearm = synd_clr && ((synd_q & ~synd_clr_mask) == '0);

  for (genvar s = 0; s < NS; s++) begin : g_src
    a_synd_set_by_report :
    assert property (!synd_q[s] && !rep[s] |=> !synd_q[s])
    else $error("ogv_safety: syndrome bit %0d set without a report", s);

    a_synd_report_sets :
    assert property (rep[s] |=> synd_q[s])
    else $error("ogv_safety: report of source %0d did not set its syndrome bit", s);

    a_synd_clr_by_sw :
    assert property (synd_q[s] && !(synd_clr && synd_clr_mask[s]) |=> synd_q[s])
    else $error("ogv_safety: syndrome bit %0d cleared without a software clear", s);

    a_cnt_step :
    assert property (!(cnt_clr && (cnt_clr_idx == 3'(s))) |=> cnt_q[s] == $past(
        cnt_q[s]
    ) + CW'($past(
        rep[s]
    ) && ($past(
        cnt_q[s]
    ) != CNT_MAX)))
    else $error("ogv_safety: counter %0d did not count, saturate or hold", s);

    a_cnt_clr :
    assert property (cnt_clr && (cnt_clr_idx == 3'(s)) |=> cnt_q[s] <= CW'($past(rep[s])))
    else $error("ogv_safety: counter %0d not cleared by software", s);
  end

  for (genvar b = 0; b < NB; b++) begin : g_blk
    a_rcnt_step :
    assert property (!(rcnt_clr && (rcnt_clr_idx == 4'(b))) |=> rcnt_q[b] == $past(
        rcnt_q[b]
    ) + CW'($past(
        rblk[b]
    ) && ($past(
        rcnt_q[b]
    ) != CNT_MAX)))
    else $error("ogv_safety: residue counter %0d did not count, saturate or hold", b);

    a_rcnt_clr :
    assert property (rcnt_clr && (rcnt_clr_idx == 4'(b)) |=> rcnt_q[b] <= CW'($past(rblk[b])))
    else $error("ogv_safety: residue counter %0d not cleared by software", b);
  end

  a_first_written_once :
  assert property (first_q.valid && !rearm |=> $stable(first_q))
  else $error("ogv_safety: first error overwritten before the syndrome was cleared");

  a_first_from_report :
  assert property (!first_q.valid && (rep == '0) |=> !first_q.valid)
  else $error("ogv_safety: first error set without a report");

  a_first_taken :
  assert property ((!first_q.valid || rearm) && (rep != '0) |=> first_q.valid)
  else $error("ogv_safety: report while no first error is held was not recorded");

  a_first_with_synd :
  assert property (first_q.valid == (synd_q != '0))
  else $error("ogv_safety: first error held while the syndrome is all clear, or not held");

endmodule

bind ogv_safety ogv_safety_chk u_safety_chk (
    .clk          (clk),
    .rst_ni       (rst_ni),
    .rep          (rep),
    .rblk         (rblk),
    .synd_clr     (regs.synd_clr),
    .synd_clr_mask(regs.synd_clr_mask),
    .cnt_clr      (regs.cnt_clr),
    .cnt_clr_idx  (regs.cnt_clr_idx),
    .rcnt_clr     (regs.rcnt_clr),
    .rcnt_clr_idx (regs.rcnt_clr_idx),
    .synd_q       (synd_q),
    .first_q      (first_q),
    .cnt_q        (cnt_q),
    .rcnt_q       (rcnt_q)
);
