// ogv_fpu_pkg: definitions shared by the floating-point datapaths.
// Function : internal exponent type, operand class record, special-result
//            kinds and the per-format constants (precision, bias, exponent
//            range) that the unpacker and the single-rounding rounder decode
//            from the run-time format, and those of the FP8 formats; mod-15
//            residue arithmetic of the residue checkers (4-bit residues, 4'hF
//            and 4'h0 both zero).
// Latency  : none (definitions only).
// Handshake: none.
package ogv_fpu_pkg;

  // Internal exponent: two's complement, unbiased, wide enough for the
  // product of two FP64 subnormals plus the datapath offsets.
  localparam int unsigned EXP_W = 14;
  typedef logic signed [EXP_W-1:0] exp_t;

  // Operand class, one bit each.
  typedef struct packed {
    logic           zero;  // +/-0
    logic           sub;   // subnormal
    logic infinite;        // +/-infinity
    logic           qnan;  // quiet NaN
    logic           snan;  // signaling NaN
  } fp_class_t;

  // Special result selected ahead of rounding.
  typedef enum logic [1:0] {
    SPEC_NONE = 2'd0,  // round the datapath value
    SPEC_ZERO = 2'd1,  // signed zero
    SPEC_INF  = 2'd2,  // signed infinity
    SPEC_QNAN = 2'd3   // canonical quiet NaN
  } spec_e;

  // Precision in bits, hidden bit included.
  function automatic int unsigned fmt_prec(ogv_pkg::fp_fmt_e f);
    return ogv_pkg::fmt_man_w(f) + 1;
  endfunction

  function automatic exp_t fmt_bias(ogv_pkg::fp_fmt_e f);
    return exp_t'((1 << (ogv_pkg::fmt_exp_w(f) - 1)) - 1);
  endfunction

  // Smallest normal exponent (unbiased).
  function automatic exp_t fmt_emin(ogv_pkg::fp_fmt_e f);
    return exp_t'(1) - fmt_bias(f);
  endfunction

  // Largest finite exponent (unbiased).
  function automatic exp_t fmt_emax(ogv_pkg::fp_fmt_e f);
    return fmt_bias(f);
  endfunction

  // FP8 result of the single-rounding rounder (OCP OFP8): with en set the
  // rounder rounds and packs to fmt instead of its fmt_i (instances built
  // with FP8 = 1 only).
  typedef struct packed {
    logic              en;   // round and pack to the FP8 format fmt
    ogv_pkg::fp8_fmt_e fmt;  // E4M3 or E5M2
    logic              sat;  // overflow and infinity give the largest finite value
  } fp8_rnd_t;

  // FP8 precision (hidden bit included), bias and exponent range. E4M3 uses
  // its all-ones exponent for finite values: its largest exponent is bias + 1.
  function automatic int unsigned fp8_prec(ogv_pkg::fp8_fmt_e f);
    return (f == ogv_pkg::FP8_E5M2) ? 3 : 4;
  endfunction

  function automatic exp_t fp8_bias(ogv_pkg::fp8_fmt_e f);
    return (f == ogv_pkg::FP8_E5M2) ? exp_t'(15) : exp_t'(7);
  endfunction

  function automatic exp_t fp8_emin(ogv_pkg::fp8_fmt_e f);
    return exp_t'(1) - fp8_bias(f);
  endfunction

  function automatic exp_t fp8_emax(ogv_pkg::fp8_fmt_e f);
    return (f == ogv_pkg::FP8_E5M2) ? exp_t'(15) : exp_t'(8);
  endfunction

  // Canonical FP8 NaNs (OFP8: E4M3 has only S.1111.111).
  localparam logic [7:0] QNAN_E4M3 = 8'h7F;
  localparam logic [7:0] QNAN_E5M2 = 8'h7E;

  // ---------------------------------------------------------------------------
  // Mod-15 residue arithmetic. A residue is 4 bits; 4'hF and 4'h0 both stand
  // for zero. Since 2^4 = 1 mod 15, multiplying by 2^k is a left rotation by
  // k mod 4, and the negation is the bitwise complement.
  // ---------------------------------------------------------------------------
  typedef logic [3:0] res_t;

  function automatic res_t res_add(res_t a, res_t b);
    logic [4:0] s;
    s = {1'b0, a} + {1'b0, b};
    return s[3:0] + {3'b000, s[4]};
  endfunction

  function automatic res_t res_neg(res_t a);
    return ~a;
  endfunction

  function automatic res_t res_sub(res_t a, res_t b);
    return res_add(a, ~b);
  endfunction

  // a * 2^k mod 15 (left rotation by k).
  function automatic res_t res_rot(res_t a, logic [1:0] k);
    case (k)
      2'd0:    return a;
      2'd1:    return {a[2:0], a[3]};
      2'd2:    return {a[1:0], a[3:2]};
      default: return {a[0], a[3:1]};
    endcase
  endfunction

  // a * 2^-k mod 15 (right rotation by k).
  function automatic res_t res_rotr(res_t a, logic [1:0] k);
    return res_rot(a, 2'(-k));
  endfunction

  // a * b mod 15: the sum of a * 2^i over the set bits i of b.
  function automatic res_t res_mul(res_t a, res_t b);
    res_t p01;
    res_t p23;
    p01 = res_add(b[0] ? a : 4'h0, b[1] ? res_rot(a, 2'd1) : 4'h0);
    p23 = res_add(b[2] ? res_rot(a, 2'd2) : 4'h0, b[3] ? res_rot(a, 2'd3) : 4'h0);
    return res_add(p01, p23);
  endfunction

  // Residues are equal mod 15 (4'hF equals 4'h0).
  function automatic logic res_eq(res_t a, res_t b);
    res_t an;
    res_t bn;
    an = (a == 4'hF) ? 4'h0 : a;
    bn = (b == 4'hF) ? 4'h0 : b;
    return an == bn;
  endfunction

endpackage
