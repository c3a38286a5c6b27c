// ogv_fma_red: reduction operand stage of an FMA pipe (C1) and its holds.
// Function : for a reduction step selects the first operand x (the seed
//            from the VRF, the source hold, this pipe's C7 or C8 result, or
//            the partial-result hold) and the second operand y (the same
//            sources but the VRF), passes y through the lane-crossing swap
//            network (lane l takes the word of lane l xor dl, 16-bit unit u of
//            the word takes unit u xor um: halves and quarters of a lane) and
//            replaces its inactive elements by the additive identity (-0;
//            +0 when rounding down), so that the lane's add returns the
//            other operand exactly. REDMAX and REDMIN: x and y are combined
//            here by maximumNumber or minimumNumber per element (an inactive y
//            leaves x) and the lane adds the identity to the result, so the
//            value leaves the lane unchanged; nv_o is the compare's invalid
//            flag (a signaling NaN among two active operands). A read step stores the corrected or
//            forwarded read data of the vs1 and vs2 ports in the source hold;
//            the last pass of a step with pw stores its C8 result in the
//            partial hold. Every operand word of a reduction step is defined:
//            a read step's x and y are zero (it reads no partial), and port
//            vd is zero unless the step accumulates (widening ordered add).
//            Operands of other steps pass unchanged.
// Latency  : combinational in C1; holds written at the end of C1 (source)
//            and C8 (partial).
// Handshake: none (the sequencer orders the writes and reads of the holds).
module ogv_fma_red #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NL  = CFG.nlanes,
    localparam int unsigned   BW  = ogv_pkg::beat_w(CFG),
    localparam int unsigned   NU  = 4 * NL,
    localparam int unsigned   NRD = ogv_issue_pkg::NRD
) (
    input logic clk,
    // C1 step (the effective record; pass_b: a later pass from the pass hold)
    input logic c1_valid_i,
    input logic c1_pass_b_i,
    input logic c1_hidx_i,
    input ogv_fma_red_pkg::red_step_t c1_red_i,
    input ogv_pkg::fp_fmt_e c1_fmt_i,
    input logic c1_widen_i,
    input logic [NU-1:0] c1_act16_i,  // active units of the step's result (x)
    input ogv_pkg::rm_e c1_rm_i,
    input logic [NRD-1:0] c1_rd_en_i,
    // operands after forwarding and the pass hold, their VRF error bits
    input logic [NRD-1:0][BW-1:0] opnd_i,
    // a later pass: the operands its first pass selected (the pass hold)
    input logic [NRD-1:0][BW-1:0] held_i,
    input logic [NRD-1:0] opnd_ue_i,
    // this pipe's C7 (early) and C8 (final) merged results
    input logic [BW-1:0] early_i,
    input logic [BW-1:0] final_i,
    // C8 step record (partial-hold write)
    input logic c8_valid_i,
    input ogv_fma_red_pkg::red_step_t c8_red_i,
    input logic [1:0] c8_prem_i,
    // operands into the function mapping, uncorrectable error of a held source
    output logic [NRD-1:0][BW-1:0] opnd_o,
    output logic ue_o,
    output logic nv_o
);

  import ogv_pkg::*;
  import ogv_issue_pkg::*;
  import ogv_fma_red_pkg::*;

  localparam int unsigned NPH = MAX_LMUL * ogv_pkg::bpr(CFG) / 2;  // partial-hold entries
  localparam int unsigned LOG_NL = (NL > 1) ? $clog2(NL) : 1;
  localparam int unsigned PHI_W = $clog2(NPH);

  if (NL > RED_MAX_NL || (1 << $clog2(NL)) != NL || NPH > (1 << RED_PH_W) || NPH < 2) begin : g_chk
    $fatal(1, "ogv_fma_red: unsupported lane count or group size");
  end

  red_step_t r;
  logic      act;  // a reduction step's first or single pass selects its operands

  assign r   = c1_red_i;
  assign act = r.red && !c1_pass_b_i;

  // ---------------------------------------------------------------------------
  // Source hold (two entries of x and y beats) and partial-result hold
  // ---------------------------------------------------------------------------
  logic [    1:0][BW-1:0] hx_q;
  logic [    1:0][BW-1:0] hy_q;
  logic [    1:0]         hx_ue_q;
  logic [    1:0]         hy_ue_q;
  logic [NPH-1:0][BW-1:0] ph_q;
  logic [    1:0][BW-1:0] mac_q;  // widening ordered add: c (the sum so far) per hold index

  always_ff @(posedge clk) begin
    if (c1_valid_i && act && r.rd && c1_rd_en_i[RD_VS1]) begin
      hx_q[r.he]    <= opnd_i[RD_VS1];
      hx_ue_q[r.he] <= opnd_ue_i[RD_VS1];
    end
    if (c1_valid_i && act && r.rd && c1_rd_en_i[RD_VS2]) begin
      hy_q[r.he]    <= opnd_i[RD_VS2];
      hy_ue_q[r.he] <= opnd_ue_i[RD_VS2];
    end
  end

  always_ff @(posedge clk) begin
    if (c8_valid_i && c8_red_i.red && c8_red_i.pw && (c8_prem_i == '0)) begin
      ph_q[c8_red_i.wi[PHI_W-1:0]] <= final_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Operand selection, swap network, identity of inactive elements
  // ---------------------------------------------------------------------------
  // A read step names the partial hold but takes no partial (the sequencer
  // does not wait for the entry): the entry may never have been written, so
  // the step takes zero instead.
  function automatic logic [BW-1:0] pick(red_src_e s, logic [RED_PH_W-1:0] i, logic he, logic rd,
                                         logic [BW-1:0] vrf);
    case (s)
      RSRC_HX:    return hx_q[he];
      RSRC_HY:    return hy_q[he];
      RSRC_EARLY: return early_i;
      RSRC_FINAL: return final_i;
      RSRC_PH:    return rd ? '0 : ph_q[i[PHI_W-1:0]];
      default:    return vrf;
    endcase
  endfunction

  logic [BW-1:0] x;
  logic [BW-1:0] y_pre;
  logic [BW-1:0] y_ln;  // after the lane exchange
  logic [BW-1:0] y_sw;  // after the exchange inside the word
  logic [BW-1:0] y;
  logic [BW-1:0] ident;  // the additive identity in every element
  logic [BW-1:0] y_out;  // y, or the VRF read of port vs2 unswapped (all active)
  logic [BW-1:0] one16;  // 1.0 in every 16-bit unit (widening ordered add)

  assign x     = pick(r.xsrc, r.xi, r.he, r.rd, opnd_i[RD_VS1]);
  assign y_pre = pick(r.ysrc, r.yi, r.he, r.rd, opnd_i[RD_VS2]);

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      logic [LOG_NL-1:0] src;
      src = LOG_NL'(l) ^ LOG_NL'(r.dl);
      if (NL == 1) src = '0;
      y_ln[64*l+:64] = y_pre[64*int'(src)+:64];
    end
  end

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      for (int n = 0; n < 4; n++) begin
        y_sw[64*l+16*n+:16] = y_ln[64*l+16*(n^int'(r.um))+:16];
      end
    end
  end

  // Additive identity: -0 of the format (its top unit 0x8000), +0 when the
  // rounding mode is RDN, where -0 + +0 = -0 would change a +0 operand.
  always_comb begin
    for (int n = 0; n < NU; n++) begin
      logic top;
      if (c1_widen_i) top = 1'b1;
      else if (c1_fmt_i == FMT_FP64) top = (n % 4 == 3);
      else if (c1_fmt_i == FMT_FP32) top = (n % 2 == 1);
      else top = 1'b1;
      ident[16*n+:16] = {top && (c1_rm_i != RM_RDN), 15'h0};
      y[16*n+:16]     = r.yact[n] ? y_sw[16*n+:16] : ident[16*n+:16];
      one16[16*n+:16] = (c1_fmt_i == FMT_BF16) ? 16'h3F80 : 16'h3C00;
    end
  end

  always_ff @(posedge clk) begin
    if (c1_valid_i && act && r.mac) mac_q[c1_hidx_i] <= x;
  end

  // The VRF read of port vs2 bypasses the swap network: the ordered sum's
  // first add takes element 0 in place.
  assign y_out = (r.ysrc == RSRC_VRF) ? opnd_i[RD_VS2] : y;

  // ---------------------------------------------------------------------------
  // REDMAX, REDMIN: maximumNumber / minimumNumber of x and y per element (the
  // misc pipe chapter's rules: a NaN loses to a number, two NaNs give the
  // canonical quiet NaN, -0 is below +0, NV for a signaling NaN operand). An
  // element whose y is inactive keeps x (no flag).
  // ---------------------------------------------------------------------------
  logic          mm;  // the step combines by maximum or minimum
  logic          is_max;
  logic [BW-1:0] mm_res;
  logic [NU-1:0] mm_nv;  // per element, at its lowest unit

  assign mm     = r.mm;
  assign is_max = r.mx;

  // One element of w bits, exponent width ew: returns {nv, result}.
  function automatic logic [64:0] minmax_elem(logic [63:0] a, logic [63:0] b, int unsigned w,
                                              int unsigned ew, logic mx, logic b_act);
    logic               sa;
    logic               sb;
    logic        [63:0] ma;  // magnitudes
    logic        [63:0] mb;
    logic               nan_a;
    logic               nan_b;
    logic               snan_a;
    logic               snan_b;
    logic               a_ge;  // a >= b as numbers (-0 below +0)
    logic        [63:0] qnan;
    logic        [63:0] res;
    int unsigned        mw;
    mw     = w - 1 - ew;
    sa     = a[w-1];
    sb     = b[w-1];
    ma     = a & ((64'(1) << (w - 1)) - 1);
    mb     = b & ((64'(1) << (w - 1)) - 1);
    nan_a  = ((ma >> mw) == ((64'(1) << ew) - 1)) && ((ma & ((64'(1) << mw) - 1)) != 0);
    nan_b  = ((mb >> mw) == ((64'(1) << ew) - 1)) && ((mb & ((64'(1) << mw) - 1)) != 0);
    snan_a = nan_a && !a[mw-1];
    snan_b = nan_b && !b[mw-1];
    if (sa != sb) a_ge = !sa;
    else if (!sa) a_ge = ma >= mb;
    else a_ge = ma <= mb;
    qnan = (((64'(1) << (ew + 1)) - 1) << (mw - 1)) & ((64'(1) << (w - 1)) - 1);
    if (!b_act) res = a;
    else if (nan_a && nan_b) res = qnan;
    else if (nan_a) res = b;
    else if (nan_b) res = a;
    else res = (a_ge == mx) ? a : b;
    return {b_act && (snan_a || snan_b), res};
  endfunction

  always_comb begin
    logic [64:0] e;
    mm_res = x;
    mm_nv  = '0;
    e      = '0;
    for (int n = 0; n < NU; n++) begin
      if (c1_fmt_i == FMT_FP64 && n % 4 == 0) begin
        e                = minmax_elem(x[16*n+:64], y_sw[16*n+:64], 64, 11, is_max, r.yact[n]);
        mm_res[16*n+:64] = e[63:0];
        mm_nv[n]         = e[64];
      end else if (c1_fmt_i == FMT_FP32 && n % 2 == 0) begin
        e = minmax_elem(64'(x[16*n+:32]), 64'(y_sw[16*n+:32]), 32, 8, is_max, r.yact[n]);
        mm_res[16*n+:32] = e[31:0];
        mm_nv[n] = e[64];
      end else if (c1_fmt_i == FMT_FP16 || c1_fmt_i == FMT_BF16) begin
        e = minmax_elem(
          64'(x[16*n+:16]),
          64'(y_sw[16*n+:16]),
          16,
          (c1_fmt_i == FMT_BF16) ? 8 : 5,
          is_max,
          r.yact[n]
        );
        mm_res[16*n+:16] = e[15:0];
        mm_nv[n] = e[64];
      end
    end
  end

  // Only the elements of the combines the step performs (active in x, so in
  // its result, and among its flag units) flag.
  logic [RED_MAX_NU-1:0] fen;

  assign fen  = flag_units(r);
  assign nv_o = act && mm && (|(mm_nv & c1_act16_i & fen[NU-1:0]));

  // Port vd of a step that does not accumulate is zero: the add form does not
  // take it, and only the last step reads the port (for the old value, taken
  // beside the lanes); elsewhere its read data and held copy were never
  // written.
  always_comb begin
    opnd_o = opnd_i;
    if (act && mm) begin
      // The lane adds the identity to the compare result.
      opnd_o[RD_VS1] = ident;
      opnd_o[RD_VS2] = mm_res;
      opnd_o[RD_VD]  = '0;
    end else if (act && !r.mac) begin
      opnd_o[RD_VS1] = x;
      opnd_o[RD_VS2] = y_out;
      opnd_o[RD_VD]  = '0;
    end else if (act) begin
      opnd_o[RD_VS1] = one16;
      opnd_o[RD_VS2] = y_out;
      opnd_o[RD_VD]  = x;
    end else if (r.red) begin
      // A later pass takes its first pass's selection, not a bus that shows
      // the slot of a port the step does not read.
      opnd_o[RD_VS1] = held_i[RD_VS1];
      opnd_o[RD_VS2] = held_i[RD_VS2];
      opnd_o[RD_VD]  = r.mac ? mac_q[c1_hidx_i] : '0;
    end
  end

  always_comb begin
    ue_o = 1'b0;
    if (act && !r.rd) begin
      if ((r.xsrc == RSRC_HX || r.ysrc == RSRC_HX) && hx_ue_q[r.he]) ue_o = 1'b1;
      if ((r.xsrc == RSRC_HY || r.ysrc == RSRC_HY) && hy_ue_q[r.he]) ue_o = 1'b1;
    end
  end

endmodule
