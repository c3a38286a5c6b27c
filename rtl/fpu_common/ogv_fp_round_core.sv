// ogv_fp_round_core: rounding datapath of the single-rounding rounder.
// Function : rounds (-1)^sign_i * (sig_i + sticky) * 2^(exp_i - (SW - 1)) once to
//            the run-time format fmt_i in mode rm_i and packs it into the low
//            bits of res_o (zeros above). sig_i has its leading one at the top
//            bit, or one place lower (the top bit is the correction indication:
//            the rounding position moves one place down), or anywhere below
//            2^emin. Values below 2^emin are denormalized before rounding by
//            one right shift that also applies the correction; shifted-out bits
//            collapse into the sticky bit. Tininess after rounding; UF is tiny
//            and inexact; overflow gives infinity or the largest finite number
//            per mode with OF and NX. spec_i overrides the result (signed zero,
//            signed infinity, canonical quiet NaN) with spec_flags_i. PREC (53
//            or 24) is the widest format; DENORM = 0 when the caller
//            denormalizes (the shift only applies the correction). FP8 = 1
//            adds the FP8 formats (f8_i.en: E4M3 without infinity, E5M2, the
//            saturation of f8_i.sat); with FP8 = 0 f8_i is unused. chk_*_o are
//            the residue check's operands (ogv_fp_round_rchk).
// Latency  : combinational.
// Handshake: none.
module ogv_fp_round_core #(
    parameter  int unsigned PREC   = 53,
    parameter  bit          DENORM = 1'b1,
    parameter  bit          FP8    = 1'b0,
    localparam int unsigned SW     = PREC + 2,
    localparam int unsigned XW     = SW + 1
) (
    // format and rounding mode; FP8 result instead of fmt_i (FP8 = 1 only)
    input  ogv_pkg::fp_fmt_e               fmt_i,
    input  ogv_fpu_pkg::fp8_rnd_t          f8_i,
    input  ogv_pkg::rm_e                   rm_i,
    // unrounded value
    input  logic                           sign_i,
    input  ogv_fpu_pkg::exp_t              exp_i,
    input  logic                  [SW-1:0] sig_i,
    input  logic                           sticky_i,
    // special result override
    input  ogv_fpu_pkg::spec_e             spec_i,
    input  logic                           spec_sign_i,
    input  ogv_pkg::flags_t                spec_flags_i,
    // packed result and flags
    output logic                  [  63:0] res_o,
    output ogv_pkg::flags_t                flags_o,
    // residue check operands
    output logic                  [XW-1:0] chk_rounded_o,    // rounded significand
    output logic                  [SW-1:0] chk_dropped_o,    // bits dropped by the rounding
    output logic                  [XW-1:0] chk_low_o,        // bits dropped by the shift
    output logic                           chk_inc_o,        // increment at the format LSB
    output logic                  [   1:0] chk_rshift_lo_o,  // right shift, mod 4
    output logic                  [   1:0] chk_pos_lo_o      // LSB position + XW, mod 4
);

  import ogv_pkg::*;
  import ogv_fpu_pkg::*;

  localparam int unsigned RS_W = $clog2(XW + 1);

  if (PREC != 53 && PREC != 24) begin : g_chk
    $fatal(1, "ogv_fp_round_core: PREC must be 53 or 24");
  end

  function automatic logic round_up(rm_e rm, logic sign, logic lsb, logic guard, logic sticky);
    unique case (rm)
      RM_RNE:  return guard & (sticky | lsb);
      RM_RDN:  return sign & (guard | sticky);
      RM_RUP:  return !sign & (guard | sticky);
      RM_RMM:  return guard;
      default: return 1'b0;  // RM_RTZ
    endcase
  endfunction

  // Position of the result LSB in the SW-bit aligned significand.
  function automatic int unsigned lsb_pos(fp_fmt_e f);
    return SW - fmt_prec(f);
  endfunction

  exp_t                   emin;
  exp_t                   emax;
  exp_t                   bias;
  logic                   f8;  // FP8 result (constant zero without FP8)
  logic                   e4m3;  // ... in E4M3
  logic                   f8sat;  // ... saturating
  int unsigned            pos;  // LSB position of the result in the aligned significand
  logic                   corr;  // leading one one place below the top
  exp_t                   dist0;  // emin - exp_i (no correction)
  exp_t                   dist1;  // emin - (exp_i - 1) (correction)
  exp_t                   efin0;  // exponent of the aligned top bit, no correction
  exp_t                   efin1;  // same with the correction
  logic        [2*XW-1:0] shifted;
  logic        [     1:0] rshift_lo;  // right shift of the denormalization, mod 4
  logic        [  SW-1:0] aligned;  // top bit weighs 2^exp_fin
  logic                   sticky_shift;
  exp_t                   exp_fin;

  // The FP8 formats replace the run-time format's constants; without FP8 the
  // select is a constant and only fmt_i's logic remains.
  if (FP8) begin : g_f8
    assign f8    = f8_i.en;
    assign e4m3  = f8_i.en && (f8_i.fmt == FP8_E4M3);
    assign f8sat = f8_i.en && f8_i.sat;
  end else begin : g_no_f8
    logic unused_f8;
    assign unused_f8 = ^f8_i;
    assign f8        = 1'b0;
    assign e4m3      = 1'b0;
    assign f8sat     = 1'b0;
  end

  assign emin = f8 ? fp8_emin(f8_i.fmt) : fmt_emin(fmt_i);
  assign emax = f8 ? fp8_emax(f8_i.fmt) : fmt_emax(fmt_i);
  assign bias = f8 ? fp8_bias(f8_i.fmt) : fmt_bias(fmt_i);
  assign pos  = f8 ? SW - fp8_prec(f8_i.fmt) : lsb_pos(fmt_i);

  // Denormalize before rounding, merged with the one-place correction: the
  // significand is extended by one bit and shifted right once by
  // (1 - corr) + max(0, emin - (exp_i - corr)), limited to XW (all bits
  // out). Both values of corr are prepared from exp_i alone, so the late top
  // bit of sig_i only drives multiplexers.
  always_comb begin
    dist0 = emin - exp_i;
    dist1 = dist0 + exp_t'(1);
    efin0 = (dist0 > 0) ? emin : exp_i;
    efin1 = (dist1 > 0) ? emin : exp_i - exp_t'(1);
  end

  assign corr    = !sig_i[SW-1];
  assign exp_fin = corr ? efin1 : efin0;

  if (DENORM) begin : g_denorm
    logic [RS_W-1:0] rs0;
    logic [RS_W-1:0] rs1;
    logic [RS_W-1:0] rshift;
    always_comb begin
      if (dist0 <= 0) begin
        rs0 = RS_W'(1);
      end else if (dist0 >= exp_t'(XW - 1)) begin
        rs0 = RS_W'(XW);
      end else begin
        rs0 = RS_W'(dist0) + RS_W'(1);
      end
      if (dist1 <= 0) begin
        rs1 = '0;
      end else if (dist1 >= exp_t'(XW)) begin
        rs1 = RS_W'(XW);
      end else begin
        rs1 = RS_W'(dist1);
      end
    end
    assign rshift    = corr ? rs1 : rs0;
    assign shifted   = {sig_i, 1'b0, {XW{1'b0}}} >> rshift;
    assign rshift_lo = rshift[1:0];
  end else begin : g_corr_only
    // The caller has denormalized (exp_i >= emin): the shift is 0 or 1.
    logic shift_one;
    assign shift_one = !corr || (exp_i == emin);
    assign shifted = shift_one ? {1'b0, sig_i, 1'b0, {(XW - 1) {1'b0}}} : {sig_i, 1'b0, {XW{1'b0}}};
    assign rshift_lo = {1'b0, shift_one};
  end
  assign aligned      = shifted[XW+SW-1:XW];
  assign sticky_shift = |shifted[XW-1:0];

  // Rounding position per format.
  logic [SW-1:0] keep_mask;
  logic          lsb;
  logic          guard;
  logic          round_bit;
  logic          sticky_low;
  logic          sticky_all;
  logic          inc;

  always_comb begin
    keep_mask  = {SW{1'b1}} << pos;
    lsb        = aligned[pos];
    guard      = aligned[pos-1];
    round_bit  = aligned[pos-2];
    sticky_low = |(aligned & ~({SW{1'b1}} << (pos - 2)));
  end

  assign sticky_all = sticky_low | sticky_shift | sticky_i;
  assign inc        = round_up(rm_i, sign_i, lsb, guard, round_bit | sticky_all);

  // Increment at the format LSB: the bits below it are filled with ones so
  // that +1 carries into the LSB.
  logic [XW-1:0] inc_sum;
  logic [XW-1:0] inc_sum_unused;
  logic          inc_cout_unused;
  logic [XW-1:0] rounded;

  ogv_fp_add_pp #(
      .WIDTH(XW)
  ) u_inc (
      .a_i      ({1'b0, aligned | ~keep_mask}),
      .b_i      ('0),
      .kill_i   ('0),
      .sum_o    (inc_sum_unused),
      .sum_inc_o(inc_sum),
      .cout_o   (inc_cout_unused)
  );

  assign rounded         = inc ? inc_sum : {1'b0, aligned & keep_mask};

  // Residue check operands (the identity is written in ogv_fp_round).
  assign chk_rounded_o   = rounded;
  assign chk_dropped_o   = aligned & ~keep_mask;
  assign chk_low_o       = shifted[XW-1:0];
  assign chk_inc_o       = inc;
  assign chk_rshift_lo_o = rshift_lo;
  assign chk_pos_lo_o    = 2'(pos + XW);

  // Exponent candidates ahead of the rounding carry.
  exp_t exp_fin_p1;
  exp_t exp_bias;
  exp_t exp_bias_p1;
  logic ovf_p0;
  logic ovf_p1;

  always_comb begin
    exp_fin_p1  = exp_fin + exp_t'(1);
    exp_bias    = exp_fin + bias;
    exp_bias_p1 = exp_fin_p1 + bias;
    ovf_p0      = (exp_fin > emax);
    ovf_p1      = (exp_fin >= emax);
  end

  // Post-normalization, exponent, tininess after rounding, overflow.
  logic carry;
  logic is_normal;
  exp_t exp_biased;
  logic inexact;
  logic overflow;
  logic tiny;
  logic ovf_to_inf;
  logic f8_top;  // E4M3: the rounded value is 1.111 x 2^emax (the NaN code)

  always_comb begin
    carry = rounded[SW];
    is_normal = carry | rounded[SW-1];
    exp_biased = !is_normal ? '0 : (carry ? exp_bias_p1 : exp_bias);
    inexact = guard | round_bit | sticky_all;
    // E4M3 uses S.1111.111 for its NaN: 1.111 x 2^emax overflows (448 is
    // the largest finite value).
    f8_top = e4m3 && !carry && (exp_fin == emax) && (&rounded[SW-2-:3]);
    overflow = is_normal && ((carry ? ovf_p1 : ovf_p0) || f8_top);
    // Below 2^emin before rounding, and not lifted to 2^emin by a rounding
    // at full precision with unbounded exponent (one place lower).
    tiny = !aligned[SW-1] &&
        !(rounded[SW-1] && guard && round_up(rm_i, sign_i, 1'b1, round_bit, sticky_all));
    ovf_to_inf = (rm_i == RM_RNE) || (rm_i == RM_RMM) ||
        ((rm_i == RM_RUP) && !sign_i) || ((rm_i == RM_RDN) && sign_i);
  end

  // Packing.
  logic [63:0] res_num;
  logic [63:0] res_spec;
  logic [51:0] frac64;
  logic [ 7:0] res_f8;  // FP8 number
  logic [ 6:0] max_f8;  // largest finite FP8 magnitude
  logic [ 7:0] inf_f8;  // E5M2 infinity, E4M3 NaN (no infinity)

  // FP8: an overflow that IEEE 754 makes infinite gives the E5M2 infinity or
  // the E4M3 NaN, unless f8_i.sat; every other overflow the largest finite.
  always_comb begin
    max_f8 = e4m3 ? 7'h7E : 7'h7B;
    inf_f8 = e4m3 ? QNAN_E4M3 : {sign_i, 7'h7C};
    if (e4m3) res_f8 = {sign_i, exp_biased[3:0], rounded[SW-2-:3]};
    else res_f8 = {sign_i, exp_biased[4:0], rounded[SW-2-:2]};
    if (overflow) res_f8 = (ovf_to_inf && !f8sat) ? inf_f8 : {sign_i, max_f8};
  end

  if (PREC == 53) begin : g_frac64
    assign frac64 = rounded[SW-2-:52];
  end else begin : g_no_fp64
    assign frac64 = '0;  // FP64 is not supported by a 32-bit rounder
  end

  always_comb begin
    res_num = '0;
    unique case (fmt_i)
      FMT_FP64: begin
        res_num[63]    = sign_i;
        res_num[62:52] = exp_biased[10:0];
        res_num[51:0]  = frac64;
        if (overflow) begin
          res_num[62:52] = ovf_to_inf ? 11'h7FF : 11'h7FE;
          res_num[51:0]  = ovf_to_inf ? '0 : '1;
        end
      end
      FMT_FP32: begin
        res_num[31]    = sign_i;
        res_num[30:23] = exp_biased[7:0];
        res_num[22:0]  = rounded[SW-2-:23];
        if (overflow) begin
          res_num[30:23] = ovf_to_inf ? 8'hFF : 8'hFE;
          res_num[22:0]  = ovf_to_inf ? '0 : '1;
        end
      end
      FMT_FP16: begin
        res_num[15]    = sign_i;
        res_num[14:10] = exp_biased[4:0];
        res_num[9:0]   = rounded[SW-2-:10];
        if (overflow) begin
          res_num[14:10] = ovf_to_inf ? 5'h1F : 5'h1E;
          res_num[9:0]   = ovf_to_inf ? '0 : '1;
        end
      end
      default: begin  // FMT_BF16
        res_num[15]   = sign_i;
        res_num[14:7] = exp_biased[7:0];
        res_num[6:0]  = rounded[SW-2-:7];
        if (overflow) begin
          res_num[14:7] = ovf_to_inf ? 8'hFF : 8'hFE;
          res_num[6:0]  = ovf_to_inf ? '0 : '1;
        end
      end
    endcase
    if (f8) res_num = 64'(res_f8);
  end

  // FP8 special results: an infinity saturates with f8_i.sat, and is the
  // E4M3 NaN otherwise (the caller raises NV for it).
  logic [7:0] spec_f8;

  always_comb begin
    unique case (spec_i)
      SPEC_QNAN: spec_f8 = e4m3 ? QNAN_E4M3 : QNAN_E5M2;
      SPEC_INF: begin
        if (f8sat) spec_f8 = {spec_sign_i, max_f8};
        else spec_f8 = e4m3 ? QNAN_E4M3 : {spec_sign_i, 7'h7C};
      end
      default:   spec_f8 = {spec_sign_i, 7'h00};
    endcase
  end

  always_comb begin
    res_spec = '0;
    unique case (fmt_i)
      FMT_FP64: begin
        res_spec[63]    = spec_sign_i;
        res_spec[62:52] = (spec_i == SPEC_INF) ? 11'h7FF : 11'h000;
        if (spec_i == SPEC_QNAN) res_spec = QNAN_FP64;
      end
      FMT_FP32: begin
        res_spec[31]    = spec_sign_i;
        res_spec[30:23] = (spec_i == SPEC_INF) ? 8'hFF : 8'h00;
        if (spec_i == SPEC_QNAN) res_spec = {32'b0, QNAN_FP32};
      end
      FMT_FP16: begin
        res_spec[15]    = spec_sign_i;
        res_spec[14:10] = (spec_i == SPEC_INF) ? 5'h1F : 5'h00;
        if (spec_i == SPEC_QNAN) res_spec = {48'b0, QNAN_FP16};
      end
      default: begin  // FMT_BF16
        res_spec[15]   = spec_sign_i;
        res_spec[14:7] = (spec_i == SPEC_INF) ? 8'hFF : 8'h00;
        if (spec_i == SPEC_QNAN) res_spec = {48'b0, QNAN_BF16};
      end
    endcase
    if (f8) res_spec = 64'(spec_f8);
  end

  always_comb begin
    if (spec_i != SPEC_NONE) begin
      res_o   = res_spec;
      flags_o = spec_flags_i;
    end else begin
      res_o            = res_num;
      flags_o          = '0;
      flags_o[FLAG_NX] = inexact | overflow;
      flags_o[FLAG_OF] = overflow;
      flags_o[FLAG_UF] = tiny & inexact;
    end
  end

endmodule
