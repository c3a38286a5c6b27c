// ogv_safety_chk: assertions of the safety manager, bound into ogv_safety.
// Function : checks the safety chapter's rules: a syndrome bit is set only by
//            a report of its source and cleared only by a software clear of
//            that bit (a report wins); the first error is taken only from a
//            report while none is held, then stays unchanged until a clear
//            leaves no syndrome bit set, and it is held exactly while a
//            syndrome bit is set; every source and residue block counter
//            steps by one per reporting cycle, saturates at its maximum
//            (never wraps) and changes otherwise only by a software clear;
//            the lane-compare pass counter likewise, per clean diagnostic.
// Latency  : none (checker only).
// Handshake: none.
module ogv_safety_chk #(
    localparam int unsigned NS = ogv_pkg::NFSRC,
    localparam int unsigned NB = ogv_pkg::NRBLK,
    localparam int unsigned CW = ogv_safety_pkg::CNT_W,
    localparam int unsigned PW = ogv_safety_pkg::LC_PCNT_W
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
    input logic                       [NB-1:0][CW-1:0] rcnt_q,
    // lane-compare pass counter: increment (a clean diagnostic), clear, state
    input logic                                        lc_clean,
    input logic                                        lc_cnt_clr,
    input logic                       [PW-1:0]         lc_pcnt_q
);

  localparam logic [CW-1:0] CNT_MAX = '1;

  // Checks start with the first reset: before it, state and inputs are unknown
  // (random initial values in simulation). Checker-only state.
  logic rst_seen_q;
  logic chk_off;
  initial rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  assign chk_off = !rst_ni || !rst_seen_q;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (chk_off);

  logic rearm;  // a clear that leaves no syndrome bit set

  assign rearm = synd_clr && ((synd_q & ~synd_clr_mask) == '0);

  // Each rule registers its condition and expected value at the clock edge
  // that updates the state and compares them with the state one cycle later.
  for (genvar s = 0; s < NS; s++) begin : g_src
    logic          keep0_q;  // bit clear and no report
    logic          set_q;  // source reported
    logic          keep1_q;  // bit set and no software clear of it
    logic          cstep_q;  // no software clear of the counter
    logic          cclr_q;  // software clear of the counter
    logic [CW-1:0] cexp_q;  // counter after one step

    always_ff @(posedge clk) begin
      if (!rst_ni) begin
        keep0_q <= 1'b0;
        set_q   <= 1'b0;
        keep1_q <= 1'b0;
        cstep_q <= 1'b0;
        cclr_q  <= 1'b0;
      end else begin
        keep0_q <= !synd_q[s] && !rep[s];
        set_q   <= rep[s];
        keep1_q <= synd_q[s] && !(synd_clr && synd_clr_mask[s]);
        cstep_q <= !(cnt_clr && (cnt_clr_idx == 3'(s)));
        cclr_q  <= cnt_clr && (cnt_clr_idx == 3'(s));
      end
      cexp_q <= cnt_q[s] + CW'(rep[s] && (cnt_q[s] != CNT_MAX));
    end

    a_synd_set_by_report :
    assert property (keep0_q |-> !synd_q[s])
    else $error("ogv_safety: syndrome bit %0d set without a report", s);

    a_synd_report_sets :
    assert property (set_q |-> synd_q[s])
    else $error("ogv_safety: report of source %0d did not set its syndrome bit", s);

    a_synd_clr_by_sw :
    assert property (keep1_q |-> synd_q[s])
    else $error("ogv_safety: syndrome bit %0d cleared without a software clear", s);

    a_cnt_step :
    assert property (cstep_q |-> cnt_q[s] == cexp_q)
    else $error("ogv_safety: counter %0d did not count, saturate or hold", s);

    a_cnt_clr :
    assert property (cclr_q |-> cnt_q[s] <= CW'(set_q))
    else $error("ogv_safety: counter %0d not cleared by software", s);
  end

  for (genvar b = 0; b < NB; b++) begin : g_blk
    logic          rstep_q;
    logic          rclr_q;
    logic          rrep_q;
    logic [CW-1:0] rexp_q;

    always_ff @(posedge clk) begin
      if (!rst_ni) begin
        rstep_q <= 1'b0;
        rclr_q  <= 1'b0;
        rrep_q  <= 1'b0;
      end else begin
        rstep_q <= !(rcnt_clr && (rcnt_clr_idx == 4'(b)));
        rclr_q  <= rcnt_clr && (rcnt_clr_idx == 4'(b));
        rrep_q  <= rblk[b];
      end
      rexp_q <= rcnt_q[b] + CW'(rblk[b] && (rcnt_q[b] != CNT_MAX));
    end

    a_rcnt_step :
    assert property (rstep_q |-> rcnt_q[b] == rexp_q)
    else $error("ogv_safety: residue counter %0d did not count, saturate or hold", b);

    a_rcnt_clr :
    assert property (rclr_q |-> rcnt_q[b] <= CW'(rrep_q))
    else $error("ogv_safety: residue counter %0d not cleared by software", b);
  end

  logic                       fkeep_q;  // first error held, no re-arming clear
  logic                       fnone_q;  // none held and no report
  logic                       ftake_q;  // none held (or re-armed) and a report
  ogv_safety_pkg::first_err_t fprev_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      fkeep_q <= 1'b0;
      fnone_q <= 1'b0;
      ftake_q <= 1'b0;
    end else begin
      fkeep_q <= first_q.valid && !rearm;
      fnone_q <= !first_q.valid && (rep == '0);
      ftake_q <= (!first_q.valid || rearm) && (rep != '0);
    end
    fprev_q <= first_q;
  end

  a_first_written_once :
  assert property (fkeep_q |-> first_q == fprev_q)
  else $error("ogv_safety: first error overwritten before the syndrome was cleared");

  a_first_from_report :
  assert property (fnone_q |-> !first_q.valid)
  else $error("ogv_safety: first error set without a report");

  a_first_taken :
  assert property (ftake_q |-> first_q.valid)
  else $error("ogv_safety: report while no first error is held was not recorded");

  a_first_with_synd :
  assert property (first_q.valid == (synd_q != '0))
  else $error("ogv_safety: first error held while the syndrome is all clear, or not held");

  // Lane-compare pass counter.
  logic          pinc_q;  // a diagnostic completed with no mismatch
  logic          pclr_q;  // software clear
  logic [PW-1:0] pprev_q;
  logic          pvalid_q;  // a cycle out of reset was sampled

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      pvalid_q <= 1'b0;
    end else begin
      pvalid_q <= 1'b1;
    end
    pinc_q  <= lc_clean;
    pclr_q  <= lc_cnt_clr;
    pprev_q <= lc_pcnt_q;
  end

  a_pcnt_hold :
  assert property ((pvalid_q && !pclr_q && !pinc_q) |-> lc_pcnt_q == pprev_q)
  else $error("ogv_safety: lane-compare pass counter changed without a clean diagnostic");

  a_pcnt_step :
  assert property ((pvalid_q && !pclr_q && pinc_q) |-> lc_pcnt_q == pprev_q + PW'(pprev_q != '1))
  else $error("ogv_safety: lane-compare pass counter did not count or saturate");

  a_pcnt_clr :
  assert property ((pvalid_q && pclr_q) |-> lc_pcnt_q == PW'(pinc_q))
  else $error("ogv_safety: lane-compare pass counter not cleared by software");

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
    .rcnt_q       (rcnt_q),
    .lc_clean     (lc_clean),
    .lc_cnt_clr   (regs.lc_cnt_clr),
    .lc_pcnt_q    (lc_pcnt_q)
);
