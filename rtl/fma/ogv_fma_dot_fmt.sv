// ogv_fma_dot_fmt: FDOT4 formatter of one 32-bit sub-datapath (stage S1).
// Function : unpacks the four FP8 bytes of a (fmt_a_i) and of b (fmt_b_i):
//            4-bit significands M (E4M3 {h, m2, m1, m0}, E5M2 {h, m1, m0, 0};
//            zero for infinities and NaNs) for the multiplier fields (element
//            m at bit 6m), the product signs and the product positions
//            e = qa + qb + 34 in the 2^-34 fixed-point frame; the number of
//            negative products; the addend's alignment in the WF-bit field
//            (top bit 2^59): shift 59 - ec, at the top for an addend at or
//            above 2^59 or four zero products; below, CLAMP 1 clamps the
//            shift at WF - 24 (clamp_o) and CLAMP 0 lets the aligner's sticky
//            bit take the bits below the field (far from WF on); the top
//            exponent and the normalizer limit (FP32 emin, pad PAD); the
//            special result of the programming model's FDOT4 table.
//            The addend (FP32) is decoded by the lane's FMA formatter.
// Latency  : combinational.
// Handshake: none.
module ogv_fma_dot_fmt #(
    parameter int unsigned WF    = 161,   // adder field of the path
    parameter int unsigned PAD   = 56,    // the path's normalizer pad
    parameter bit          CLAMP = 1'b1,  // keep the addend in the field
    parameter int unsigned SHW   = 8
) (
    // operation
    input  ogv_pkg::fp8_fmt_e                     fmt_a_i,
    input  ogv_pkg::fp8_fmt_e                     fmt_b_i,
    input  ogv_pkg::rm_e                          rm_i,
    // four FP8 bytes each (byte k is element k)
    input  logic                   [   31:0]      a_i,
    input  logic                   [   31:0]      b_i,
    // addend, decoded as FP32 by the FMA formatter
    input  logic                                  sign_c_i,
    input  ogv_fpu_pkg::exp_t                     exp_c_i,
    input  ogv_fpu_pkg::fp_class_t                cls_c_i,
    // multiplier fields of this half (element m at bits [6m+3:6m])
    output logic                   [   23:0]      mcand_o,
    output logic                   [   23:0]      mplier_o,
    // fixed-point sum control (S3, S4)
    output logic                   [    3:0][5:0] pos_o,        // e of product k
    output logic                   [    3:0]      neg_o,        // product k negative
    output logic                   [    2:0]      nneg_o,       // number of negative products
    // addend alignment and normalization
    output logic                   [SHW-1:0]      align_sh_o,
    output logic                                  align_far_o,
    output logic                                  clamp_o,
    output ogv_fpu_pkg::exp_t                     exp_top_o,
    output logic                   [SHW-1:0]      norm_lim_o,
    output logic                                  eff_sub_o,
    // special result
    output ogv_fpu_pkg::spec_e                    spec_o,
    output logic                                  spec_sign_o,
    output ogv_pkg::flags_t                       spec_flags_o
);

  import ogv_pkg::*;
  import ogv_fpu_pkg::*;

  localparam int unsigned TOP_EXP = 59;  // weight of the field's top bit
  localparam int unsigned SH_MAX = WF - 24;  // clamped: the addend's 24 bits at [23:0]
  localparam int unsigned LIM_MAX = WF + PAD;  // field width plus normalizer pad
  localparam int unsigned LIM_OFS = PAD + 126;  // pad minus FP32 emin (-126)
  localparam int unsigned SH_SPAN = TOP_EXP + 149;  // largest shift (FP32 minimum 2^-149)

  if (WF < 24 + 71 || LIM_MAX >= (1 << SHW) || SH_SPAN >= (1 << SHW)) begin : g_chk
    $fatal(1, "ogv_fma_dot_fmt: field or shift width out of range");
  end

  // Per-operand decode: significand, biased exponent E' = max(E, 1), class.
  typedef struct packed {
    logic           sign;
    logic [3:0]     sig;
    logic [4:0]     expb;
    logic           zero;
    logic infinite;
    logic           nan;
    logic           snan;
  } fp8_t;

  function automatic fp8_t unpack8(logic [7:0] x, fp8_fmt_e f);
    fp8_t u;
    u.sign = x[7];
    if (f == FP8_E4M3) begin
      u.zero     = (x[6:0] == 7'h00);
      u.infinite = 1'b0;
      u.nan      = (x[6:0] == 7'h7F);
      u.snan     = 1'b0;
      u.sig      = u.nan ? 4'h0 : {x[6:3] != 4'h0, x[2:0]};
      u.expb     = (x[6:3] == 4'h0) ? 5'd1 : {1'b0, x[6:3]};
    end else begin
      u.zero     = (x[6:0] == 7'h00);
      u.infinite = (x[6:0] == 7'h7C);
      u.nan      = (x[6:2] == 5'h1F) && (x[1:0] != 2'b00);
      u.snan     = (x[6:2] == 5'h1F) && (x[1:0] == 2'b01);
      u.sig      = (x[6:2] == 5'h1F) ? 4'h0 : {x[6:2] != 5'h00, x[1:0], 1'b0};
      u.expb     = (x[6:2] == 5'h00) ? 5'd1 : x[6:2];
    end
    return u;
  endfunction

  fp8_t [3:0] ua;
  fp8_t [3:0] ub;
  logic [5:0] pos_ofs;  // 34 - bias offsets of a and b (two's complement, 6 bits)

  always_comb begin
    for (int unsigned k = 0; k < 4; k++) begin
      ua[k] = unpack8(a_i[8*k+:8], fmt_a_i);
      ub[k] = unpack8(b_i[8*k+:8], fmt_b_i);
    end
    // e = E'a + E'b + 34 - off_a - off_b, off 10 (E4M3) or 18 (E5M2).
    case ({
      fmt_a_i, fmt_b_i
    })
      {FP8_E4M3, FP8_E4M3} : pos_ofs = 6'd14;
      {FP8_E5M2, FP8_E5M2} : pos_ofs = 6'h3E;  // -2
      default:               pos_ofs = 6'd6;
    endcase
  end

  // Multiplier fields, product positions and signs.
  always_comb begin
    mcand_o  = '0;
    mplier_o = '0;
    for (int unsigned k = 0; k < 4; k++) begin
      mcand_o[6*k+:4]  = ua[k].sig;
      mplier_o[6*k+:4] = ub[k].sig;
      pos_o[k]         = 6'({1'b0, ua[k].expb} + {1'b0, ub[k].expb}) + pos_ofs;
      neg_o[k]         = ua[k].sign ^ ub[k].sign;
    end
    nneg_o = 3'(neg_o[0]) + 3'(neg_o[1]) + 3'(neg_o[2]) + 3'(neg_o[3]);
  end

  // Classes folded for the special cases.
  logic [3:0] prod_zero;
  logic [3:0] prod_inf;
  logic [3:0] prod_ixz;
  logic       nan_any;
  logic       snan_any;
  logic       ixz_any;
  logic       inf_pos;
  logic       inf_neg;
  logic       all_zero;
  logic       c_zero;
  logic       zero_pos;
  logic       zero_neg;

  always_comb begin
    nan_any  = cls_c_i.qnan | cls_c_i.snan;
    snan_any = cls_c_i.snan;
    for (int unsigned k = 0; k < 4; k++) begin
      prod_ixz[k]  = (ua[k].infinite && ub[k].zero) || (ua[k].zero && ub[k].infinite);
      prod_inf[k]  = (ua[k].infinite || ub[k].infinite) && !ua[k].nan && !ub[k].nan && !prod_ixz[k];
      prod_zero[k] = (ua[k].zero || ub[k].zero) && !ua[k].nan && !ub[k].nan && !prod_ixz[k];
      nan_any      = nan_any | ua[k].nan | ub[k].nan;
      snan_any     = snan_any | ua[k].snan | ub[k].snan;
    end
    ixz_any  = |prod_ixz;
    inf_pos  = (cls_c_i.infinite && !sign_c_i) || (|(prod_inf & ~neg_o));
    inf_neg  = (cls_c_i.infinite && sign_c_i) || (|(prod_inf & neg_o));
    all_zero = &prod_zero;
    c_zero   = cls_c_i.zero;
    // Signs among the five zero terms (only read when all of them are zeros).
    zero_pos = !sign_c_i || !(&neg_o);
    zero_neg = sign_c_i || (|neg_o);
  end

  logic unused_sub;
  assign unused_sub = cls_c_i.sub;  // a subnormal addend is a number like any other

  always_comb begin
    spec_o                = SPEC_NONE;
    spec_sign_o           = 1'b0;
    spec_flags_o          = '0;
    spec_flags_o[FLAG_NV] = snan_any | ixz_any | (inf_pos & inf_neg);
    if (nan_any || ixz_any || (inf_pos && inf_neg)) begin
      spec_o = SPEC_QNAN;
    end else if (inf_pos || inf_neg) begin
      spec_o      = SPEC_INF;
      spec_sign_o = inf_neg;
    end else if (all_zero && c_zero) begin
      // Every term a zero: their common sign, else +0 (-0 when rounding down).
      spec_o = SPEC_ZERO;
      if (zero_pos != zero_neg) spec_sign_o = zero_neg;
      else spec_sign_o = (rm_i == RM_RDN);
    end
  end

  // Addend alignment: shift 59 - ec; at the top (shift 0, top exponent ec)
  // when the addend is at or above 2^59 or the products are all zero.
  // CLAMP: clamped at WF - 24 so that its 24 bits stay in the field; else a
  // shift from WF on leaves only the aligner's sticky bit (far).
  logic at_top;
  logic beyond;
  exp_t sh_raw;
  exp_t lim_top;

  always_comb begin
    at_top      = !c_zero && (all_zero || (exp_c_i >= exp_t'(TOP_EXP)));
    sh_raw      = exp_t'(TOP_EXP) - exp_c_i;
    beyond      = !c_zero && !at_top && (sh_raw > exp_t'(CLAMP ? SH_MAX : WF - 1));
    clamp_o     = CLAMP && beyond;
    align_far_o = c_zero || (!CLAMP && beyond);
    if (c_zero || at_top || (!CLAMP && beyond)) begin
      align_sh_o = '0;
    end else if (clamp_o) begin
      align_sh_o = SHW'(SH_MAX);
    end else begin
      align_sh_o = sh_raw[SHW-1:0];
    end
    exp_top_o = at_top ? exp_c_i : exp_t'(TOP_EXP);
    lim_top   = exp_c_i + exp_t'(LIM_OFS);
    if (!at_top || (lim_top >= exp_t'(LIM_MAX))) begin
      norm_lim_o = SHW'(LIM_MAX);
    end else if (lim_top[EXP_W-1]) begin
      norm_lim_o = '0;
    end else begin
      norm_lim_o = lim_top[SHW-1:0];
    end
    eff_sub_o = sign_c_i;
  end

endmodule
