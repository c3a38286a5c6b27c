// ogv_fma_lcmp: lane-compare diagnostic of an FMA pipe at C8.
// Function : a lane-data injection (inject_i for this pipe, INJ_LANE_DATA)
//            arms a one-shot flip of one result bit of one lane, applied to
//            the next pass of a diagnosed instruction at C8; compares the
//            copies of each lane pair (2k, 2k+1; one lane: its two halves,
//            16-bit: the two 16-bit results), results and flags; keeps a
//            beat's mismatch over its passes per hold index and reports a
//            mismatch, registered, whatever the beat's fate; counts the
//            instruction's passes and keeps its first mismatching pass.
// Latency  : ln_res_o and beat_lc_o combinational at C8; the report
//            (lc_valid_o, lc_info_o) one cycle after the mismatching pass;
//            lc_res_o holds the summary until end_i (cleared after it).
// Handshake: none: one pass per cycle, report valid for one cycle; flush_i
//            drops the summary.
module ogv_fma_lcmp #(
    parameter  ogv_pkg::cfg_t CFG    = ogv_pkg::CFG_EDGE,
    parameter  int unsigned   PIPE   = 0,
    localparam int unsigned   NL     = CFG.nlanes,
    localparam int unsigned   NPAIR  = (NL == 1) ? 1 : NL / 2,
    localparam int unsigned   LOG_NL = $clog2(NL)
) (
    // clock and reset
    input  logic                                                    clk,
    input  logic                                                    rst_ni,
    input  logic                                                    flush_i,
    // the safety manager's injection request
    input  ogv_safety_pkg::inject_t                                 inject_i,
    // C8 step: valid, lane-compare mark, pass (later pass, number, passes
    // still to come), hold index, format, first element
    input  logic                                                    c8_valid_i,
    input  logic                                                    c8_lc_i,
    input  logic                                                    c8_pass_b_i,
    input  logic                    [                    1:0]       c8_pnum_i,
    input  logic                    [                    1:0]       c8_prem_i,
    input  logic                                                    c8_hidx_i,
    input  ogv_pkg::fp_fmt_e                                        c8_fmt_i,
    input  logic                                                    c8_widen_i,
    input  logic                    [ogv_pkg::ELEM_IDX_W-1:0]       c8_elem_base_i,
    // lane results and flags at C8
    input  logic                    [                 NL-1:0][63:0] ln_res_i,
    input  ogv_pkg::flags_t         [                 NL-1:0][ 1:0] ln_flags_i,
    // completion of the diagnosed instruction (ogv_fma_cpl lc_end_o)
    input  logic                                                    end_i,
    // lane results after the injection; mismatch on this beat (any pass)
    output logic                    [                 NL-1:0][63:0] ln_res_o,
    output logic                                                    beat_lc_o,
    // mismatch report
    output logic                                                    lc_valid_o,
    output ogv_pkg::fault_info_t                                    lc_info_o,
    // result summary of the diagnosed instruction (valid with end_i)
    output ogv_safety_pkg::lc_res_t                                 lc_res_o
);

  import ogv_pkg::*;

  if (PIPE >= CFG.nfma || !ogv_pkg::cfg_legal(CFG)) begin : g_chk
    $fatal(1, "ogv_fma_lcmp: illegal PIPE or configuration");
  end

  // ---------------------------------------------------------------------------
  // C8: lane-compare data injection (one result bit of one lane, once)
  // ---------------------------------------------------------------------------
  logic       lcinj_q;  // a lane-data flip is armed
  logic [2:0] lcinj_lane_q;
  logic       lcinj_sub_q;
  logic       lc_pass8;  // a pass of a diagnosed instruction at C8

  assign lc_pass8 = c8_valid_i && c8_lc_i;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      lcinj_q <= 1'b0;
    end else if (inject_i.valid && (inject_i.pipe == 2'(PIPE))) begin
      lcinj_q <= (inject_i.target == ogv_safety_pkg::INJ_LANE_DATA) && (inject_i.lane < 3'(NL));
    end else if (lc_pass8) begin
      lcinj_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (inject_i.valid && (inject_i.pipe == 2'(PIPE))) begin
      lcinj_lane_q <= inject_i.lane;
      lcinj_sub_q  <= inject_i.sub;
    end
  end

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      ln_res_o[l] = ln_res_i[l];
      if (lcinj_q && lc_pass8 && (lcinj_lane_q == 3'(l))) begin
        ln_res_o[l][32*int'(lcinj_sub_q)] = !ln_res_i[l][32*int'(lcinj_sub_q)];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // C8: lane compare of the pair copies, mismatch report
  // ---------------------------------------------------------------------------
  logic                    two16;  // 16-bit non-widening: 16-bit results compared
  logic        [NPAIR-1:0] pair_rmis;  // the pair's results differ
  logic        [NPAIR-1:0] pair_fmis;  // the pair's flags differ
  logic        [NPAIR-1:0] pair_mis;
  logic                    lc_mis;  // a diagnosed pass at C8 mismatches
  logic        [      1:0] lc_mis_h_q;  // earlier passes of the beat mismatched, per hold index
  logic                    lc_rep_q;
  fault_info_t             lc_info_q;
  fault_info_t             lc_info;
  logic        [      3:0] bidx;  // destination beat index, mod 16
  logic        [      2:0] mis_pair;  // even lane of the lowest mismatching pair

  assign two16 = (c8_fmt_i == FMT_FP16 || c8_fmt_i == FMT_BF16) && !c8_widen_i;

  always_comb begin
    for (int k = 0; k < NPAIR; k++) begin
      if (NL == 1) begin
        pair_rmis[k] = two16 ? (ln_res_o[0][15:0] != ln_res_o[0][47:32]) :
            (ln_res_o[0][31:0] != ln_res_o[0][63:32]);
        pair_fmis[k] = (ln_flags_i[0][0] != ln_flags_i[0][1]);
      end else begin
        pair_rmis[k] = (ln_res_o[2*k] != ln_res_o[2*k+1]);
        pair_fmis[k] = (ln_flags_i[2*k] != ln_flags_i[2*k+1]);
      end
    end
    pair_mis = pair_rmis | pair_fmis;
  end

  assign lc_mis = lc_pass8 && (|pair_mis);

  always_comb begin
    logic [1:0] esh;  // log2 of the destination elements per lane word
    esh      = (c8_fmt_i == FMT_FP64) ? 2'd0 : (two16 ? 2'd2 : 2'd1);
    bidx     = 4'(c8_elem_base_i >> (LOG_NL + int'(esh)));
    mis_pair = '0;
    for (int k = NPAIR - 1; k >= 0; k--) begin
      if (pair_mis[k]) mis_pair = 3'(2 * k);
    end
    lc_info.src   = FSRC_LANE_CMP;
    lc_info.pipe  = 2'(PIPE);
    lc_info.lane  = mis_pair;
    lc_info.block = res_block_e'(bidx);
    lc_info.sub   = c8_pnum_i[0];
  end

  // The report does not depend on the beat's fate (a flush in this cycle).
  always_ff @(posedge clk) begin
    if (!rst_ni) lc_rep_q <= 1'b0;
    else lc_rep_q <= lc_mis;
  end

  always_ff @(posedge clk) begin
    if (lc_mis) lc_info_q <= lc_info;
    if (c8_valid_i && (c8_prem_i != '0)) begin
      lc_mis_h_q[c8_hidx_i] <= lc_mis || (c8_pass_b_i && lc_mis_h_q[c8_hidx_i]);
    end
  end

  assign lc_valid_o = lc_rep_q;
  assign lc_info_o  = lc_info_q;

  // Mismatch of any pass of the beat, at its last pass (earlier ones from the
  // hold).
  assign beat_lc_o  = lc_mis || (c8_pass_b_i && c8_lc_i && lc_mis_h_q[c8_hidx_i]);

  // ---------------------------------------------------------------------------
  // Result summary of the diagnosed instruction: passes compared, first
  // mismatching pass (beat, lowest pair, pass number, results or flags)
  // ---------------------------------------------------------------------------
  ogv_safety_pkg::lc_res_t sum_q;
  logic                    sum_mis_q;  // a mismatching pass is recorded

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i || end_i) begin
      sum_q     <= '0;
      sum_mis_q <= 1'b0;
    end else if (lc_pass8) begin
      if (!(&sum_q.passes)) sum_q.passes <= sum_q.passes + 1'b1;
      sum_q.ppb <= ogv_issue_pkg::npass(c8_fmt_i, c8_widen_i, 1'b1);
      if (lc_mis && !sum_mis_q) begin
        sum_mis_q     <= 1'b1;
        sum_q.beat    <= bidx;
        sum_q.pair    <= mis_pair;
        sum_q.pass    <= c8_pnum_i;
        sum_q.res_mis <= |(pair_rmis & pair_mis & ~(pair_mis - 1'b1));
        sum_q.flg_mis <= |(pair_fmis & pair_mis & ~(pair_mis - 1'b1));
      end
    end
  end

  assign lc_res_o = sum_q;

endmodule
