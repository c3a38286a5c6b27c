// ogv_div_pkg: definitions of the divide and square-root unit.
// Function : residual word geometry (one FP64 element over the whole word,
//            or two 32-bit-format elements in its halves), digits per format
//            and operation, and the lane's states.
// Latency  : none (definitions only).
// Handshake: none.
package ogv_div_pkg;

  // Residual, divisor and quotient words: 4 integer bits (sign included) and
  // 56 fraction bits for FP64; each 30-bit half 4 integer and 26 fraction bits.
  localparam int unsigned DW = 60;  // word width
  localparam int unsigned HW = 30;  // half width
  localparam int unsigned INT_W = 4;  // integer bits of a field
  localparam int unsigned FRAC64 = DW - INT_W;  // FP64 fraction bits
  localparam int unsigned FRAC32 = HW - INT_W;  // half fraction bits
  localparam int unsigned CNT_W = 5;  // iteration counter

  typedef logic [DW-1:0] word_t;

  // Quotient digits of a division: x / d to 4^(1-J) covers the format's
  // precision, one guard bit and the quotient range (1/2, 2).
  function automatic int unsigned div_digits(ogv_pkg::fp_fmt_e f);
    case (f)
      ogv_pkg::FMT_FP64: return 28;
      ogv_pkg::FMT_FP32: return 14;
      ogv_pkg::FMT_FP16: return 7;
      default:           return 6;  // BF16
    endcase
  endfunction

  // Root digits of a square root (root in [1, 2), precision plus guard).
  function automatic int unsigned sqrt_digits(ogv_pkg::fp_fmt_e f);
    case (f)
      ogv_pkg::FMT_FP64: return 27;
      ogv_pkg::FMT_FP32: return 12;
      ogv_pkg::FMT_FP16: return 6;
      default:           return 4;  // BF16
    endcase
  endfunction

  // Recurrence iterations: the square root's first SQRT_J0 digits come from
  // the start table.
  function automatic logic [CNT_W-1:0] iterations(ogv_pkg::fp_fmt_e f, logic sqrt);
    return sqrt ? CNT_W'(sqrt_digits(f) - ogv_div_tab_pkg::SQRT_J0) : CNT_W'(div_digits(f));
  endfunction

  // Lane states.
  typedef enum logic [2:0] {
    ST_IDLE = 3'd0,  // no operation
    ST_PREP = 3'd1,  // unpack, special cases, start values
    ST_ITER = 3'd2,  // one digit per cycle
    ST_REM  = 3'd3,  // residual carry-propagate addition
    ST_RND  = 3'd4,  // correction, rounding, residue check
    ST_OUT  = 3'd5   // result held until accepted
  } state_e;

endpackage
