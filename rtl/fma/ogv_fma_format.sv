// ogv_fma_format: FMA formatter of one element path (stage S1).
// Function : unpacks and classifies a (multiplicand), b (multiplier) and c
//            (addend) in the source format (the addend in FP32 when widening),
//            normalizes subnormal significands, forms the product and addend
//            signs and the effective operation,
//            the exponent of the top bit of the adder field, the addend
//            alignment shift with the shift-limiting circuit (a shift at or
//            past the field width only leaves a sticky bit), the normalizer's
//            shift limit down to emin, and the special result (NaN, infinity,
//            signed zero) with its invalid flag, and for the residue check
//            the subnormal normalization shift of each significand mod 4.
//            Adder field (WF >= 3*PREC + 2 bits): product in [2*PREC-1:0],
//            the unshifted addend in [WF-1:WF-PREC]; a zero product passes
//            the addend through unshifted; an absent or zero addend is far.
//            PREC = 53 (wide path: FP64 or the low 32-bit element, narrower
//            formats left-aligned) or 24 (narrow path: the high element).
// Latency  : combinational.
// Handshake: none.
module ogv_fma_format #(
    parameter  int unsigned PREC     = 53,
    parameter  int unsigned WF       = 3 * PREC + 2,
    localparam int unsigned NORM_PAD = PREC + 3,
    localparam int unsigned SHW      = $clog2(WF + NORM_PAD + 1),
    localparam int unsigned TOP_OFS  = WF - 2 * PREC + 1           // field top over a + b
) (
    // operation
    input  ogv_pkg::fp_fmt_e                  fmt_i,
    input  logic                              widen_i,
    input  ogv_pkg::rm_e                      rm_i,
    input  logic                              neg_prod_i,
    input  logic                              neg_add_i,
    input  logic                              no_add_i,
    // operands, element in the low bits
    input  logic                   [    63:0] a_i,
    input  logic                   [    63:0] b_i,
    input  logic                   [    63:0] c_i,
    // normalized significands
    output logic                   [PREC-1:0] sig_a_o,
    output logic                   [PREC-1:0] sig_b_o,
    output logic                   [PREC-1:0] sig_c_o,
    // subnormal normalization shift mod 4 (0 for other classes)
    output logic                   [     1:0] nsh_a_o,
    output logic                   [     1:0] nsh_b_o,
    output logic                   [     1:0] nsh_c_o,
    // alignment and normalization control
    output logic                   [ SHW-1:0] align_sh_o,
    output logic                              align_far_o,
    output ogv_fpu_pkg::exp_t                 exp_top_o,
    output logic                   [ SHW-1:0] norm_lim_o,
    // signs and operation
    output logic                              sign_prod_o,
    output logic                              sign_add_o,
    output logic                              eff_sub_o,
    output logic                              prod_zero_o,
    output ogv_pkg::fp_fmt_e                  res_fmt_o,
    // special result
    output ogv_fpu_pkg::spec_e                spec_o,
    output logic                              spec_sign_o,
    output ogv_pkg::flags_t                   spec_flags_o,
    // the addend's exponent and class (for the FDOT4 formatter)
    output ogv_fpu_pkg::exp_t                 exp_c_o,
    output ogv_fpu_pkg::fp_class_t            cls_c_o
);

  import ogv_pkg::*;
  import ogv_fpu_pkg::*;

  if (PREC != 53 && PREC != 24 || WF < 3 * PREC + 2) begin : g_chk
    $fatal(1, "ogv_fma_format: PREC must be 53 or 24, WF at least 3 * PREC + 2");
  end

  logic                 sign_a;
  logic                 sign_b;
  logic                 sign_c;
  exp_t                 exp_a;
  exp_t                 exp_b;
  exp_t                 exp_c;
  fp_class_t            cls_a;
  fp_class_t            cls_b;
  fp_class_t            cls_c;
  logic      [PREC-1:0] sig_c;
  fp_fmt_e              fmt_c;

  // Addend format: a widening operation's addend is FP32 (the result format).
  assign fmt_c   = res_fmt_o;
  assign exp_c_o = exp_c;
  assign cls_c_o = cls_c;

  ogv_fp_unpack #(
      .PREC(PREC)
  ) u_unpack_a (
      .raw_i (a_i),
      .fmt_i (fmt_i),
      .sign_o(sign_a),
      .exp_o (exp_a),
      .sig_o (sig_a_o),
      .cls_o (cls_a)
  );

  ogv_fp_unpack #(
      .PREC(PREC)
  ) u_unpack_b (
      .raw_i (b_i),
      .fmt_i (fmt_i),
      .sign_o(sign_b),
      .exp_o (exp_b),
      .sig_o (sig_b_o),
      .cls_o (cls_b)
  );

  ogv_fp_unpack #(
      .PREC(PREC)
  ) u_unpack_c (
      .raw_i (c_i),
      .fmt_i (fmt_c),
      .sign_o(sign_c),
      .exp_o (exp_c),
      .sig_o (sig_c),
      .cls_o (cls_c)
  );

  // Subnormal normalization shift: the unpacker gives exponent
  // emin - shift, so the shift mod 4 is (emin - exp) mod 4.
  logic [1:0] emin_ab;
  logic [1:0] emin_c;

  always_comb begin
    emin_ab = 2'(fmt_emin(fmt_i));
    emin_c  = 2'(fmt_emin(fmt_c));
    nsh_a_o = cls_a.sub ? (emin_ab - exp_a[1:0]) : 2'd0;
    nsh_b_o = cls_b.sub ? (emin_ab - exp_b[1:0]) : 2'd0;
    nsh_c_o = cls_c.sub ? (emin_c - exp_c[1:0]) : 2'd0;
  end

  // Result format: widening 16-bit sources give FP32.
  always_comb begin
    res_fmt_o = fmt_i;
    if (widen_i && (fmt_i == FMT_FP16 || fmt_i == FMT_BF16)) res_fmt_o = FMT_FP32;
  end

  // Operand classes folded for the special cases.
  logic nan_a;
  logic nan_b;
  logic nan_c;
  logic snan_any;
  logic inf_times_zero;
  logic prod_inf;
  logic add_inf;
  logic add_zero;
  logic add_absent;
  logic inf_minus_inf;

  always_comb begin
    nan_a          = cls_a.qnan | cls_a.snan;
    nan_b          = cls_b.qnan | cls_b.snan;
    nan_c          = !no_add_i && (cls_c.qnan | cls_c.snan);
    snan_any       = cls_a.snan | cls_b.snan | (!no_add_i && cls_c.snan);
    inf_times_zero = (cls_a.infinite && cls_b.zero) || (cls_a.zero && cls_b.infinite);
    prod_inf       = (cls_a.infinite || cls_b.infinite) && !nan_a && !nan_b && !inf_times_zero;
    add_inf        = !no_add_i && cls_c.infinite;
    add_zero       = !no_add_i && cls_c.zero;
    add_absent     = no_add_i || cls_c.zero;
    prod_zero_o    = (cls_a.zero || cls_b.zero) && !nan_a && !nan_b && !inf_times_zero;
    sign_prod_o    = sign_a ^ sign_b ^ neg_prod_i;
    sign_add_o     = sign_c ^ neg_add_i;
    inf_minus_inf  = prod_inf && add_inf && (sign_prod_o != sign_add_o);
  end

  // Special result.
  always_comb begin
    spec_o                = SPEC_NONE;
    spec_sign_o           = 1'b0;
    spec_flags_o          = '0;
    spec_flags_o[FLAG_NV] = snan_any | inf_times_zero | inf_minus_inf;
    if (nan_a || nan_b || nan_c || inf_times_zero || inf_minus_inf) begin
      spec_o = SPEC_QNAN;
    end else if (prod_inf) begin
      spec_o      = SPEC_INF;
      spec_sign_o = sign_prod_o;
    end else if (add_inf) begin
      spec_o      = SPEC_INF;
      spec_sign_o = sign_add_o;
    end else if (prod_zero_o && add_absent) begin
      // Exact zero: a zero product alone keeps its sign; the sum of two
      // zeros keeps a common sign, else +0 (-0 when rounding down).
      spec_o = SPEC_ZERO;
      if (!add_zero || (sign_prod_o == sign_add_o)) begin
        spec_sign_o = sign_prod_o;
      end else begin
        spec_sign_o = (rm_i == RM_RDN);
      end
    end
  end

  // Alignment: shift = exponent of the field top minus the addend exponent;
  // a shift that is zero or negative keeps the addend at the top (the product
  // then lies at least two bits below the addend's LSB and only acts as
  // sticky and borrow); the LIMIT circuit forces all-ones when any bit above
  // the shift width is set, and any shift from WF on is far out.
  exp_t           exp_prod_top;
  exp_t           shift_raw;
  logic [SHW-1:0] shift_lim;
  logic           add_at_top;
  exp_t           lim_raw;

  // The exponent sums are formed with carry-save adders and one parallel-
  // prefix adder each (two's complement, modulo 2^EXP_W like exp_t), so that
  // the shift's sign, which selects the top exponent and the normalizer
  // limit below, does not wait for two carry-propagate adders in a row:
  // exp_prod_top = a + b + TOP_OFS; shift_raw = a + b + ~c + (TOP_OFS + 1).
  function automatic logic [2*EXP_W-1:0] csa(exp_t x, exp_t y, exp_t z);
    exp_t sum;
    exp_t carry;
    sum   = x ^ y ^ z;
    carry = exp_t'(((x & y) | (x & z) | (y & z)) << 1);
    return {sum, carry};
  endfunction

  logic [2*EXP_W-1:0] ptop_cs;  // exp_prod_top in carry-save form
  logic [2*EXP_W-1:0] sh_cs1;  // shift_raw: first 3:2 level
  logic [2*EXP_W-1:0] sh_cs2;  // shift_raw in carry-save form
  logic [  EXP_W-1:0] ptop_sum;
  logic [  EXP_W-1:0] sh_sum;
  logic [  EXP_W-1:0] unused_ptop_inc;
  logic [  EXP_W-1:0] unused_sh_inc;
  logic               unused_ptop_cout;
  logic               unused_sh_cout;

  assign ptop_cs = csa(exp_a, exp_b, exp_t'(TOP_OFS));
  assign sh_cs1  = csa(exp_a, exp_b, ~exp_c);
  assign sh_cs2  = csa(sh_cs1[2*EXP_W-1:EXP_W], sh_cs1[EXP_W-1:0], exp_t'(TOP_OFS + 1));

  ogv_fp_add_pp #(
      .WIDTH(EXP_W)
  ) u_add_ptop (
      .a_i      (ptop_cs[2*EXP_W-1:EXP_W]),
      .b_i      (ptop_cs[EXP_W-1:0]),
      .kill_i   ('0),
      .sum_o    (ptop_sum),
      .sum_inc_o(unused_ptop_inc),
      .cout_o   (unused_ptop_cout)
  );

  ogv_fp_add_pp #(
      .WIDTH(EXP_W)
  ) u_add_shift (
      .a_i      (sh_cs2[2*EXP_W-1:EXP_W]),
      .b_i      (sh_cs2[EXP_W-1:0]),
      .kill_i   ('0),
      .sum_o    (sh_sum),
      .sum_inc_o(unused_sh_inc),
      .cout_o   (unused_sh_cout)
  );

  always_comb begin
    exp_prod_top = exp_t'(ptop_sum);
    shift_raw    = exp_t'(sh_sum);
    shift_lim    = (|shift_raw[EXP_W-2:SHW]) ? '1 : shift_raw[SHW-1:0];
    add_at_top   = !add_absent && (prod_zero_o || shift_raw[EXP_W-1] || (shift_raw == '0));
    if (add_absent) begin
      align_sh_o  = '0;
      align_far_o = 1'b1;
    end else if (add_at_top) begin
      align_sh_o  = '0;
      align_far_o = 1'b0;
    end else begin
      align_sh_o  = shift_lim;
      align_far_o = (shift_lim >= SHW'(WF));
    end
    exp_top_o = add_at_top ? exp_c : exp_prod_top;
    eff_sub_o = !add_absent && !prod_zero_o && (sign_prod_o != sign_add_o);
    sig_c_o   = add_absent ? '0 : sig_c;
  end

  // Normalizer limit: PAD plus the distance of the field's top exponent to
  // emin, clamped to [0, WF + PAD]; the normalizer's left shift of its input
  // (padded with PAD zeros above) never takes the exponent below emin, and
  // shifts right (below PAD) when the field's top is already below emin.
  // Both candidates are formed beside the exponent sums (not after the
  // selection of the top exponent) to keep the subtraction off the S1 path.
  exp_t               lim_prod;
  exp_t               lim_add;
  logic [2*EXP_W-1:0] lim_cs;  // lim_prod in carry-save form
  logic [  EXP_W-1:0] lim_prod_sum;
  logic [  EXP_W-1:0] lim_add_sum;
  logic [  EXP_W-1:0] unused_lp_inc;
  logic [  EXP_W-1:0] unused_la_inc;
  logic               unused_lp_cout;
  logic               unused_la_cout;

  assign lim_cs = csa(exp_a, exp_b, exp_t'(TOP_OFS + NORM_PAD) - fmt_emin(res_fmt_o));

  ogv_fp_add_pp #(
      .WIDTH(EXP_W)
  ) u_add_lim_prod (
      .a_i      (lim_cs[2*EXP_W-1:EXP_W]),
      .b_i      (lim_cs[EXP_W-1:0]),
      .kill_i   ('0),
      .sum_o    (lim_prod_sum),
      .sum_inc_o(unused_lp_inc),
      .cout_o   (unused_lp_cout)
  );

  ogv_fp_add_pp #(
      .WIDTH(EXP_W)
  ) u_add_lim_add (
      .a_i      (exp_c),
      .b_i      (exp_t'(NORM_PAD) - fmt_emin(res_fmt_o)),
      .kill_i   ('0),
      .sum_o    (lim_add_sum),
      .sum_inc_o(unused_la_inc),
      .cout_o   (unused_la_cout)
  );

  always_comb begin
    lim_prod = exp_t'(lim_prod_sum);
    lim_add  = exp_t'(lim_add_sum);
    lim_raw  = add_at_top ? lim_add : lim_prod;
    if (lim_raw[EXP_W-1]) begin
      norm_lim_o = '0;
    end else if (lim_raw >= exp_t'(WF + NORM_PAD)) begin
      norm_lim_o = SHW'(WF + NORM_PAD);
    end else begin
      norm_lim_o = lim_raw[SHW-1:0];
    end
  end

endmodule
