// ogv_issue_pick: FMA pipe choice of the issue unit (two pipes).
// Function : estimates, for each pipe, the cycle (counted from the next one)
//            in which the first step of the uop in the push register could
//            launch there: no earlier than 1 + the pipe's queued lane cycles,
//            than its operands can be forwarded (producer queued: from the
//            prepared producer lane cycles; producer in flight: from the
//            stage records), rounded up to a cycle in which the bank phase
//            lets the pipe start a bank-0 step. Picks the earlier pipe, then
//            the one with fewer queued lane cycles, then pipe 0; never a full
//            queue. The stage-record part is a thermometer code, so that its
//            maximum and the compare are AND-OR trees (issue chapter, Pipe
//            choice).
// Latency  : combinational (push cycle; every input but the stage records is
//            a register of ogv_issue).
// Handshake: none; tgt_o is used only while the push register holds a uop.
module ogv_issue_pick #(
    parameter  ogv_pkg::cfg_t CFG    = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NS     = ogv_pkg::nslot(CFG),
    localparam int unsigned   NFMA   = CFG.nfma,
    localparam int unsigned   NST    = ogv_issue_pkg::FMA_NST,
    localparam int unsigned   DW     = ogv_issue_pkg::DIST_W,
    localparam int unsigned   LOAD_W = ogv_issue_pkg::LOAD_W,
    localparam int unsigned   EST_W  = ogv_issue_pkg::EST_W,
    localparam int unsigned   NRD    = ogv_issue_pkg::NRD
) (
    // bank phase (ogv_issue_pkg::phase_ok)
    input logic phase_i,
    // the uop of the push register: format, registers and generation
    // parities of beat 0 of vs1, vs2 and vd, and which of them the first step
    // reads (counted reads)
    input ogv_pkg::fp_fmt_e fmt_i,
    input logic widen_i,
    input logic [NRD-1:0][ogv_pkg::VREG_W-1:0] rd_reg_i,
    input logic [NRD-1:0] rd_par_i,
    input logic [NRD-1:0] rd_i,
    // queue state
    input logic [NFMA-1:0][LOAD_W-1:0] load_i,  // queued lane cycles
    input logic [NFMA-1:0][EST_W-1:0] tq_i,  // queued producer lane cycles
    input logic [NFMA-1:0] full_i,
    // latest writer of each slot is a queued FMA uop (wfma_i) of pipe wpipe_i
    input logic [NS-1:0] wfma_i,
    input logic [NS-1:0] wpipe_i,
    // in-flight stage records of every pipe
    input logic [NFMA-1:0][NST-1:0] flt_wr_i,
    input ogv_pkg::slot_t [NFMA-1:0][NST-1:0] flt_slot_i,
    input logic [NFMA-1:0][NST-1:0] flt_par_i,
    input logic [NFMA-1:0][NST-1:0][DW-1:0] flt_dist_i,
    input logic [NFMA-1:0][NST-1:0] flt_early_i,
    input logic [NFMA-1:0][NST-1:0] flt_half_i,
    // chosen pipe
    output logic tgt_o
);

  import ogv_pkg::*;
  import ogv_issue_pkg::*;

  localparam int unsigned BPR = ogv_pkg::bpr(CFG);
  localparam int unsigned SI_W = $clog2(NS);
  localparam logic [DW-1:0] Q_SAME = DW'(6);  // queued producer, same pipe
  localparam logic [DW-1:0] Q_SAME64 = DW'(8);  // ... FP64
  localparam logic [DW-1:0] Q_OTHER = DW'(7);  // queued producer, other pipe
  localparam logic [DW-1:0] Q_OTHER16 = DW'(9);  // ... 16-bit two-pass
  localparam int unsigned TH_W = 1 << DW;  // thermometer codes of values 0 .. TH_W
  localparam logic [EST_W-1:0] TH_MAX = EST_W'(TH_W);

  if (NFMA != 2 || EST_W <= DW + 1 || NS > (1 << SLOT_W)) begin : g_chk
    $fatal(1, "ogv_issue_pick: two pipes and estimates wider than a distance expected");
  end

  // ---------------------------------------------------------------------------
  // Reads of the first step
  // ---------------------------------------------------------------------------
  slot_t [NRD-1:0] f_slot;
  logic  [NRD-1:0] f_queued;  // producer is an FMA uop not yet launched
  logic  [NRD-1:0] f_qpipe;  // ... of pipe 1
  logic            two_pass_u;

  assign two_pass_u = is_two_pass(fmt_i, widen_i);

  for (genvar i = 0; i < NRD; i++) begin : g_slot
    assign f_slot[i] = slot_t'(int'(rd_reg_i[i]) * BPR);
  end

  always_comb begin
    for (int i = 0; i < NRD; i++) begin
      logic [SI_W-1:0] si;
      si          = f_slot[i][SI_W-1:0];  // a register beat of this VRF
      f_queued[i] = wfma_i[si];
      f_qpipe[i]  = wpipe_i[si];
    end
  end

  // ---------------------------------------------------------------------------
  // Register part: queued lane cycles and queued producers
  // ---------------------------------------------------------------------------
  // Earliest launch of a producer still queued (or launching now) in pipe q:
  // no earlier than q's first bank-0 cycle t0 (1 or 2) nor than the prepared
  // lane cycles queued ahead of it, rounded to t0's parity. Its offset in
  // pipe p adds the distance of that pipe; the parity of prod_t is exact, so
  // the dependent step lands on the right phase (same pipe for 32/16-bit,
  // the other pipe for FP64).
  logic [NFMA-1:0]                       bank0_odd;  // pipe p starts bank-0 steps in odd cycles
  logic [NFMA-1:0][EST_W-1:0]            prod_t;
  logic [NFMA-1:0][ NFMA-1:0][EST_W-1:0] q_off;  // [producer pipe q][pipe p]

  for (genvar q = 0; q < NFMA; q++) begin : g_prod
    logic [EST_W-1:0] t0;

    assign bank0_odd[q] = phase_i ^ 1'(q);
    assign t0           = bank0_odd[q] ? EST_W'(1) : EST_W'(2);
    assign prod_t[q]    = (tq_i[q] > t0) ? tq_i[q] + EST_W'(tq_i[q][0] != bank0_odd[q]) : t0;
  end

  always_comb begin
    for (int q = 0; q < NFMA; q++) begin
      for (int p = 0; p < NFMA; p++) begin
        if (q == p) begin
          q_off[q][p] = prod_t[q] + EST_W'((fmt_i == FMT_FP64) ? Q_SAME64 : Q_SAME);
        end else begin
          q_off[q][p] = prod_t[q] + EST_W'(two_pass_u ? Q_OTHER16 : Q_OTHER);
        end
      end
    end
  end

  // Start estimate of pipe p: the largest of 1 + its queued lane cycles and
  // the offsets of the first step's reads, rounded up to a cycle of p's
  // bank-0 parity. Rounding up to a parity is monotone, so it commutes with
  // the maximum: start = max(round(e), round(f)), e being the part from
  // registers (queued lane cycles, reads whose producer is queued) and f the
  // part from the stage records, which arrive last.
  logic [NFMA-1:0][EST_W-1:0] e_max;
  logic [NFMA-1:0][EST_W-1:0] e_rnd;  // e rounded to the pipe's parity
  logic [NFMA-1:0]            e_big;  // ... beyond the thermometer range
  logic [NFMA-1:0][ TH_W-1:0] e_th;  // ... as a thermometer code (bit j: e_rnd > j)

  for (genvar p = 0; p < NFMA; p++) begin : g_est_reg
    always_comb begin
      e_max[p] = EST_W'(load_i[p]) + EST_W'(1);
      for (int i = 0; i < NRD; i++) begin
        if (rd_i[i] && f_queued[i] && (q_off[f_qpipe[i]][p] > e_max[p])) begin
          e_max[p] = q_off[f_qpipe[i]][p];
        end
      end
    end

    assign e_rnd[p] = (e_max[p][0] != bank0_odd[p]) ? e_max[p] + EST_W'(1) : e_max[p];
    assign e_big[p] = e_rnd[p] > TH_MAX;

    for (genvar j = 0; j < TH_W; j++) begin : g_th
      assign e_th[p][j] = e_rnd[p] > EST_W'(j);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage-record part, as thermometer codes
  // ---------------------------------------------------------------------------
  // A record is taken when it writes the slot of a read whose producer is in
  // flight, with the read's parity (one equality compare per record and
  // read). The reads take the slot's latest generation, whose writer is the
  // matching record of largest offset. Offset in pipe p of a record of write
  // distance d: d - 2 on the early bus, d - 1 otherwise, d - 4 for a 16-bit
  // first pass of p read by a 16-bit uop (half result), zero when negative.
  // As a thermometer code it is the code of d shifted down by that amount,
  // formed from the record alone, in parallel with the slot compares.
  logic [NFMA-1:0][ NST-1:0]                    rec_hit;
  logic [NFMA-1:0][NFMA-1:0][NST-1:0][TH_W-1:0] rec_th;  // [pipe p][record's pipe q][stage]

  always_comb begin
    for (int q = 0; q < NFMA; q++) begin
      for (int c = 0; c < NST; c++) begin
        rec_hit[q][c] = 1'b0;
        for (int i = 0; i < NRD; i++) begin
          if (rd_i[i] && !f_queued[i] && flt_wr_i[q][c] && (flt_slot_i[q][c] == f_slot[i]) &&
              (flt_par_i[q][c] == rd_par_i[i])) begin
            rec_hit[q][c] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NFMA; p++) begin
      for (int q = 0; q < NFMA; q++) begin
        for (int c = 0; c < NST; c++) begin
          int unsigned sh;
          if (two_pass_u && (q == p) && flt_half_i[q][c]) sh = 4;
          else if (flt_early_i[q][c]) sh = 2;
          else sh = 1;
          for (int j = 0; j < TH_W; j++) begin
            rec_th[p][q][c][j] = (j + sh < TH_W) && (32'(flt_dist_i[q][c]) > j + sh);
          end
        end
      end
    end
  end

  // Per pipe: the maximum over the taken records (an OR of their codes),
  // rounded up to the pipe's parity (bit j of a value of the other parity
  // takes bit j - 1: an offset of exactly j becomes j + 1), and the code of
  // the whole estimate (an OR with the register part, when that is in range).
  logic [NFMA-1:0][TH_W-1:0] f_th;
  logic [NFMA-1:0][TH_W-1:0] s_th;

  always_comb begin
    for (int p = 0; p < NFMA; p++) begin
      logic [TH_W-1:0] m;
      m = '0;
      for (int q = 0; q < NFMA; q++) begin
        for (int c = 0; c < NST; c++) begin
          if (rec_hit[q][c]) m = m | rec_th[p][q][c];
        end
      end
      for (int j = 0; j < TH_W; j++) begin
        if (1'(j) == bank0_odd[p]) f_th[p][j] = m[j];
        else if (j == 0) f_th[p][j] = 1'b1;
        else f_th[p][j] = m[j-1];
      end
      s_th[p] = e_th[p] | f_th[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Choice: pipe 1 starts earlier (lt) or in the same cycle (eq). An estimate
  // beyond the thermometer range is its register part alone, later than any
  // estimate in range.
  // ---------------------------------------------------------------------------
  logic lt;
  logic eq;
  logic pref;

  always_comb begin
    if (e_big[0] && e_big[1]) begin
      lt = e_rnd[1] < e_rnd[0];
      eq = e_rnd[1] == e_rnd[0];
    end else if (e_big[0] || e_big[1]) begin
      lt = e_big[0];
      eq = 1'b0;
    end else begin
      lt = |(s_th[0] & ~s_th[1]);
      eq = s_th[0] == s_th[1];
    end
  end

  assign pref  = lt || (eq && (load_i[1] < load_i[0]));
  assign tgt_o = full_i[pref] ? !pref : pref;

endmodule
