// ogv_fma_lcmp: lane-compare diagnostic of an FMA pipe at C8.
// Function : a lane-data injection (inject_i for this pipe, INJ_LANE_DATA)
//            arms a one-shot flip of one result bit of one lane, applied to
//            the next pass of a diagnosed instruction at C8; compares the
//            copies of each lane pair (2k, 2k+1; one lane: its two halves),
//            results and flags; keeps a first pass's mismatch per hold index
//            and reports a mismatch, registered, whatever the beat's fate.
// Latency  : ln_res_o and beat_lc_o combinational at C8; the report
//            (lc_valid_o, lc_info_o) one cycle after the mismatching pass.
// Handshake: none: one pass per cycle, report valid for one cycle.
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
    // the safety manager's injection request
    input  ogv_safety_pkg::inject_t                                 inject_i,
    // C8 step: valid, lane-compare mark, pass, hold index, format, first element
    input  logic                                                    c8_valid_i,
    input  logic                                                    c8_lc_i,
    input  logic                                                    c8_pass_a_i,
    input  logic                                                    c8_pass_b_i,
    input  logic                                                    c8_hidx_i,
    input  ogv_pkg::fp_fmt_e                                        c8_fmt_i,
    input  logic                    [ogv_pkg::ELEM_IDX_W-1:0]       c8_elem_base_i,
    // lane results and flags at C8
    input  logic                    [                 NL-1:0][63:0] ln_res_i,
    input  ogv_pkg::flags_t         [                 NL-1:0][ 1:0] ln_flags_i,
    // lane results after the injection; mismatch on this beat (either pass)
    output logic                    [                 NL-1:0][63:0] ln_res_o,
    output logic                                                    beat_lc_o,
    // mismatch report
    output logic                                                    lc_valid_o,
    output ogv_pkg::fault_info_t                                    lc_info_o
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
  logic        [NPAIR-1:0] pair_mis;  // the pair's copies differ (result or flags)
  logic                    lc_mis;  // a diagnosed pass at C8 mismatches
  logic        [      1:0] lc_mis_a_q;  // first pass mismatched, per hold index
  logic                    lc_rep_q;
  fault_info_t             lc_info_q;
  fault_info_t             lc_info;

  always_comb begin
    for (int k = 0; k < NPAIR; k++) begin
      if (NL == 1) begin
        pair_mis[k] = (ln_res_o[0][31:0] != ln_res_o[0][63:32]) ||
            (ln_flags_i[0][0] != ln_flags_i[0][1]);
      end else begin
        pair_mis[k] = (ln_res_o[2*k] != ln_res_o[2*k+1]) || (ln_flags_i[2*k] != ln_flags_i[2*k+1]);
      end
    end
  end

  assign lc_mis = lc_pass8 && (|pair_mis);

  always_comb begin
    logic [3:0] bidx;  // destination beat index, mod 16
    bidx         = 4'(c8_elem_base_i >> (LOG_NL + ((c8_fmt_i == FMT_FP64) ? 0 : 1)));
    lc_info.src  = FSRC_LANE_CMP;
    lc_info.pipe = 2'(PIPE);
    lc_info.lane = '0;
    for (int k = NPAIR - 1; k >= 0; k--) begin
      if (pair_mis[k]) lc_info.lane = 3'(2 * k);
    end
    lc_info.block = res_block_e'(bidx);
    lc_info.sub   = c8_pass_b_i;
  end

  // The report does not depend on the beat's fate (a flush in this cycle).
  always_ff @(posedge clk) begin
    if (!rst_ni) lc_rep_q <= 1'b0;
    else lc_rep_q <= lc_mis;
  end

  always_ff @(posedge clk) begin
    if (lc_mis) lc_info_q <= lc_info;
    if (c8_valid_i && c8_pass_a_i) lc_mis_a_q[c8_hidx_i] <= lc_mis;
  end

  assign lc_valid_o = lc_rep_q;
  assign lc_info_o  = lc_info_q;

  // Mismatch of either pass of the beat at C8 (the first pass's from its hold).
  assign beat_lc_o  = lc_mis || (c8_pass_b_i && c8_lc_i && lc_mis_a_q[c8_hidx_i]);

endmodule
