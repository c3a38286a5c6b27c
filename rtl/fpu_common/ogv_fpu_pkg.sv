// ogv_fpu_pkg: definitions shared by the floating-point datapaths.
// Function : internal exponent type, operand class record, special-result
//            kinds and the per-format constants (precision, bias, exponent
//            range) that the unpacker and the single-rounding rounder decode
//            from the run-time format.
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

endpackage
