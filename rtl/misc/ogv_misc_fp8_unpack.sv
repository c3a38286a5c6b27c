// ogv_misc_fp8_unpack: unpack, classify and normalize one FP8 element.
// Function : takes an OCP OFP8 element (E4M3: bias 7, no infinity, NaN only at
//            S.1111.111, which is quiet; E5M2: bias 15, IEEE 754 infinities
//            and NaNs, S.11111.01 signaling) and returns, as ogv_fp_unpack
//            does, its sign, class, unbiased exponent of the leading
//            significand bit and the significand with its leading one at
//            sig_o[PREC-1], zeros below. Subnormals are normalized (a
//            leading-zero count of at most three fraction bits). Zero,
//            infinity and NaN give sig_o = 0.
// Latency  : combinational.
// Handshake: none.
module ogv_misc_fp8_unpack #(
    parameter int unsigned PREC = 53
) (
    // element
    input  logic                   [     7:0] raw_i,
    input  ogv_pkg::fp8_fmt_e                 fmt_i,
    // unpacked element
    output logic                              sign_o,
    output ogv_fpu_pkg::exp_t                 exp_o,
    output logic                   [PREC-1:0] sig_o,
    output ogv_fpu_pkg::fp_class_t            cls_o
);

  import ogv_pkg::*;
  import ogv_fpu_pkg::*;

  localparam int unsigned FRAC_W = 3;  // fraction field of E4M3 (E5M2: 2, left-aligned)

  if (PREC < FRAC_W + 1) begin : g_chk
    $fatal(1, "ogv_misc_fp8_unpack: PREC below the FP8 precision");
  end

  logic              e5m2;
  logic [       4:0] exp_field;  // biased exponent, right-aligned
  logic              exp_zero;
  logic              exp_ones;
  logic [FRAC_W-1:0] frac;  // fraction left-aligned in three bits
  logic              frac_zero;
  logic [       1:0] frac_lz;  // leading zeros of a non-zero fraction
  logic [FRAC_W-1:0] frac_sub;  // a subnormal's fraction below its leading one

  assign e5m2      = (fmt_i == FP8_E5M2);
  assign sign_o    = raw_i[7];
  assign exp_field = e5m2 ? raw_i[6:2] : {1'b0, raw_i[6:3]};
  assign frac      = e5m2 ? {raw_i[1:0], 1'b0} : raw_i[2:0];
  assign exp_zero  = (exp_field == '0);
  assign exp_ones  = e5m2 ? (raw_i[6:2] == '1) : (raw_i[6:3] == '1);
  assign frac_zero = (frac == '0);

  always_comb begin
    if (frac[2]) frac_lz = 2'd0;
    else if (frac[1]) frac_lz = 2'd1;
    else frac_lz = 2'd2;
  end

  assign frac_sub = frac << (frac_lz + 2'd1);

  // E4M3: only the all-ones code is a NaN (quiet); every other all-ones
  // exponent is a normal number. E5M2: IEEE 754, the fraction's top bit
  // marks a quiet NaN.
  always_comb begin
    cls_o.zero     = exp_zero && frac_zero;
    cls_o.sub      = exp_zero && !frac_zero;
    cls_o.infinite = e5m2 && exp_ones && frac_zero;
    cls_o.qnan     = exp_ones && (e5m2 ? frac[2] : (frac == '1));
    cls_o.snan     = e5m2 && exp_ones && !frac_zero && !frac[2];
  end

  always_comb begin
    sig_o = '0;
    exp_o = '0;
    if (cls_o.sub) begin
      sig_o = {1'b1, frac_sub, {(PREC - FRAC_W - 1) {1'b0}}};
      exp_o = exp_t'(1) - fp8_bias(fmt_i) - exp_t'(frac_lz) - exp_t'(1);
    end else if (!exp_zero && !cls_o.infinite && !cls_o.qnan && !cls_o.snan) begin
      sig_o = {1'b1, frac, {(PREC - FRAC_W - 1) {1'b0}}};
      exp_o = exp_t'(exp_field) - fp8_bias(fmt_i);
    end
  end

endmodule
