// ogv_div_step: one radix-4 iteration of the divide and square-root recurrence.
// Function : on the carry-save residual (ws, wc), per element: digit q in
//            {-2..2} from the estimate (top 9 bits of 4 ws + 4 wc) against the
//            thresholds of the divisor's (square root: the partial root's)
//            interval; residual 4 w - q d (square root: 4 w - q (S + q u / 2)
//            from the root registers S = q_i, S - 4u = qm_i and the digit
//            position u = pos_i) by one row of 3:2 adders; on-the-fly update
//            of q_i / qm_i; the digit position moves two places down. With
//            split_i the word is two independent 30-bit halves (carries,
//            shifts and the +1 of a negated multiple stay in their half);
//            otherwise one FP64 element whose digit comes from the top half.
// Latency  : combinational.
// Handshake: none.
module ogv_div_step
  import ogv_div_pkg::*;
(
    // mode
    input  logic  split_i,  // two 32-bit-format elements
    input  logic  sqrt_i,   // square root
    // state in
    input  word_t ws_i,     // residual, sum vector
    input  word_t wc_i,     // residual, carry vector
    input  word_t d_i,      // divisor
    input  word_t q_i,      // quotient (root) so far
    input  word_t qm_i,     // quotient minus one unit of the last digit
    input  word_t pos_i,    // one-hot: LSB of the next digit, per element
    // state out
    output word_t ws_o,
    output word_t wc_o,
    output word_t q_o,
    output word_t qm_o,
    output word_t pos_o
);

  import ogv_div_tab_pkg::*;

  localparam int unsigned EW = QDS_EST_W;

  // The estimate covers the field's integer bits and the table's fraction bits.
  if (QDS_EST_W - QDS_FRAC != INT_W || QDS_EST_W + 2 > HW) begin : g_chk
    $fatal(1, "ogv_div_step: estimate geometry does not match the residual field");
  end

  // Shifts of a word that keep the halves apart when split.
  function automatic word_t shl(word_t v, int unsigned n, logic split);
    word_t r;
    r = v << n;
    for (int unsigned b = 0; b < n; b++) begin
      if (split) r[HW+b] = 1'b0;
    end
    return r;
  endfunction

  function automatic word_t shr(word_t v, int unsigned n, logic split);
    word_t r;
    r = v >> n;
    for (int unsigned b = 0; b < n; b++) begin
      if (split) r[HW-1-b] = 1'b0;
    end
    return r;
  endfunction

  // Digit selection per half (the top half's digit also serves FP64).
  logic [1:0] sel_pos;  // digit > 0
  logic [1:0] sel_neg;  // digit < 0
  logic [1:0] sel_two;  // |digit| = 2

  for (genvar h = 0; h < 2; h++) begin : g_qds
    qds_est_t                 est;
    qds_est_t                 m_p2;
    qds_est_t                 m_p1;
    qds_est_t                 m_z;
    qds_est_t                 m_m1;
    logic     [QDS_DELTA-1:0] idx;
    logic     [       HW-1:0] root;  // partial root field of this half
    logic                     ge_p2;
    logic                     ge_p1;
    logic                     ge_z;
    logic                     ge_m1;

    // Estimate of 4 w: both vectors truncated to 5 fraction bits.
    assign est  = qds_est_t'(ws_i[HW*h+HW-3-:EW]) + qds_est_t'(wc_i[HW*h+HW-3-:EW]);

    // Table index: divisor fraction bits, or the partial root clamped to
    // [1, 2) (it may lie slightly outside).
    assign root = q_i[HW*h+:HW];
    always_comb begin
      if (!sqrt_i) begin
        idx = d_i[HW*h+FRAC32-1-:QDS_DELTA];
      end else if (root[FRAC32+1] || root[FRAC32+2]) begin
        idx = '1;
      end else if (!root[FRAC32]) begin
        idx = '0;
      end else begin
        idx = root[FRAC32-1-:QDS_DELTA];
      end
    end

    assign {m_p2, m_p1, m_z, m_m1} = qds_thr(idx);
    assign ge_p2                   = (est >= m_p2);
    assign ge_p1                   = (est >= m_p1);
    assign ge_z                    = (est >= m_z);
    assign ge_m1                   = (est >= m_m1);

    logic dig_pos;
    logic dig_neg;
    logic dig_two;
    assign dig_pos = ge_p1;
    assign dig_neg = !ge_z;
    assign dig_two = ge_p2 || !ge_m1;

    if (h == 0) begin : g_lo
      assign sel_pos[0] = split_i ? dig_pos : g_qds[1].dig_pos;
      assign sel_neg[0] = split_i ? dig_neg : g_qds[1].dig_neg;
      assign sel_two[0] = split_i ? dig_two : g_qds[1].dig_two;
    end else begin : g_hi
      assign sel_pos[1] = dig_pos;
      assign sel_neg[1] = dig_neg;
      assign sel_two[1] = dig_two;
    end
  end

  // Multiples: division d or 2d; square root S + u/2, 2S + 2u (positive
  // digits, subtracted) and S - u/2 = SM + 7u/2, 2S - 2u = 2SM + 6u
  // (negative digits, added). The OR-ed bits lie below the root's last digit.
  word_t d2;
  word_t pos_l1;
  word_t pos_l2;
  word_t pos_r1;
  word_t mp1;
  word_t mp2;
  word_t mm1;
  word_t mm2;

  assign d2     = shl(d_i, 1, split_i);
  assign pos_l1 = shl(pos_i, 1, split_i);
  assign pos_l2 = shl(pos_i, 2, split_i);
  assign pos_r1 = shr(pos_i, 1, split_i);
  assign mp1    = q_i | pos_r1;
  assign mp2    = shl(q_i, 1, split_i) | pos_l1;
  assign mm1    = qm_i | pos_l1 | pos_i | pos_r1;
  assign mm2    = shl(qm_i, 1, split_i) | pos_l2 | pos_l1;

  // Addend per half: ~multiple (+1 below) for a positive digit, the multiple
  // for a negative one, zero for digit 0.
  word_t addend;
  word_t inject;  // the +1 of a negated multiple, at each element's LSB

  for (genvar h = 0; h < 2; h++) begin : g_add
    logic [HW-1:0] mult;
    always_comb begin
      if (!sqrt_i) begin
        mult = sel_two[h] ? d2[HW*h+:HW] : d_i[HW*h+:HW];
      end else if (sel_pos[h]) begin
        mult = sel_two[h] ? mp2[HW*h+:HW] : mp1[HW*h+:HW];
      end else begin
        mult = sel_two[h] ? mm2[HW*h+:HW] : mm1[HW*h+:HW];
      end
    end
    assign addend[HW*h+:HW] = sel_pos[h] ? ~mult : (sel_neg[h] ? mult : '0);
  end

  always_comb begin
    inject     = '0;
    inject[0]  = sel_pos[0];
    inject[HW] = split_i && sel_pos[1];
  end

  // 3:2 carry-save row on the residual shifted two places.
  word_t ws4;
  word_t wc4;
  word_t maj;

  assign ws4  = shl(ws_i, 2, split_i);
  assign wc4  = shl(wc_i, 2, split_i);
  assign maj  = (ws4 & wc4) | (ws4 & addend) | (wc4 & addend);
  assign ws_o = ws4 ^ wc4 ^ addend;
  assign wc_o = shl(maj, 1, split_i) | inject;

  // On-the-fly conversion. Digit field values written at the position:
  // Q:  2->2 1->1 0->0 -1->Q-1|3 -2->Q-1|2;
  // QM: 2->Q|1 1->Q|0 0->QM|3 -1->QM|2 -2->QM|1.
  for (genvar h = 0; h < 2; h++) begin : g_otf
    logic          sel_zero;
    logic [   1:0] vq;
    logic [   1:0] vqm;
    logic [HW-1:0] p;
    logic [HW-1:0] p1;
    assign sel_zero = !sel_pos[h] && !sel_neg[h];
    assign vq[1] = sel_two[h] || sel_neg[h];
    assign vq[0] = !sel_two[h] && !sel_zero;
    assign vqm[1] = sel_zero || (sel_neg[h] && !sel_two[h]);
    assign vqm[0] = sel_two[h] || sel_zero;
    assign p = pos_i[HW*h+:HW];
    assign p1 = pos_l1[HW*h+:HW];
    assign q_o[HW*h+:HW] = (sel_neg[h] ? qm_i[HW*h+:HW] : q_i[HW*h+:HW]) |
        (vq[1] ? p1 : '0) | (vq[0] ? p : '0);
    assign qm_o[HW*h+:HW] = (sel_pos[h] ? q_i[HW*h+:HW] : qm_i[HW*h+:HW]) |
        (vqm[1] ? p1 : '0) | (vqm[0] ? p : '0);
  end

  assign pos_o = shr(pos_i, 2, split_i);

endmodule
