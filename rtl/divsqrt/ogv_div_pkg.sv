// ogv_div_pkg: definitions of the divide and square-root unit.
// Function : residual word geometry (one FP64 element over the whole word,
//            or two 32-bit-format elements in its halves), digits per format
//            and operation, the lane pipeline's operation record, the
//            class decode of a raw element and the element geometry of a
//            destination beat.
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

  // Operation record of the lane pipeline: what the preparation decided per
  // element, carried from the prepare stage to the round stage beside the
  // recurrence words.
  typedef struct packed {
    ogv_pkg::fp_fmt_e         fmt;
    logic                     sqrt;
    ogv_pkg::rm_e             rm;
    logic [1:0]               act;         // active elements (FP64: element 0 only)
    logic [1:0]               odd;         // radicand exponent odd
    ogv_fpu_pkg::exp_t [1:0]  exp;
    logic [1:0]               sign;
    logic [1:0]               iter;        // active elements that iterate
    ogv_fpu_pkg::spec_e [1:0] spec;
    logic [1:0]               spec_sign;
    ogv_pkg::flags_t [1:0]    spec_flags;
    logic [1:0][3:0]          xres;        // residues of the x significands
  } div_rec_t;

  // Class decode of one raw element (in the low bits of x and y): true when
  // the element iterates, that is when it is no special case of the
  // preparation (division: both operands finite and non-zero; square root:
  // the radicand finite, non-zero and positive). Exponent and fraction tests
  // only, no normalization; the divisor's sign plays no part.
  function automatic logic elem_iterates(ogv_pkg::fp_fmt_e f, logic sqrt, logic [63:0] x,
                                         logic [62:0] y);
    logic x_ones;
    logic x_zero;
    logic y_ones;
    logic y_zero;
    logic x_sign;
    unique case (f)
      ogv_pkg::FMT_FP64: begin
        x_ones = &x[62:52];
        x_zero = (x[62:0] == '0);
        y_ones = &y[62:52];
        y_zero = (y[62:0] == '0);
        x_sign = x[63];
      end
      ogv_pkg::FMT_FP32: begin
        x_ones = &x[30:23];
        x_zero = (x[30:0] == '0);
        y_ones = &y[30:23];
        y_zero = (y[30:0] == '0);
        x_sign = x[31];
      end
      ogv_pkg::FMT_FP16: begin
        x_ones = &x[14:10];
        x_zero = (x[14:0] == '0);
        y_ones = &y[14:10];
        y_zero = (y[14:0] == '0);
        x_sign = x[15];
      end
      default: begin  // FMT_BF16
        x_ones = &x[14:7];
        x_zero = (x[14:0] == '0);
        y_ones = &y[14:7];
        y_zero = (y[14:0] == '0);
        x_sign = x[15];
      end
    endcase
    if (sqrt) return !x_ones && !x_zero && !x_sign;
    return !x_ones && !x_zero && !y_ones && !y_zero;
  endfunction

  // Element geometry of a destination beat j with nl lanes: the element of
  // lane l, 16-bit chunk c (0..3) of its lane word.
  function automatic logic [ogv_pkg::ELEM_IDX_W-1:0] chunk_elem(
      ogv_pkg::fp_fmt_e f, logic [ogv_pkg::GRP_BEAT_W-1:0] j, int unsigned nl, int unsigned l,
      int unsigned c);
    unique case (f)
      ogv_pkg::FMT_FP64: return ogv_pkg::ELEM_IDX_W'(int'(j) * nl + l);
      ogv_pkg::FMT_FP32: return ogv_pkg::ELEM_IDX_W'(int'(j) * 2 * nl + 2 * l + (c >> 1));
      default:           return ogv_pkg::ELEM_IDX_W'(int'(j) * 4 * nl + 4 * l + c);
    endcase
  endfunction

  // FP16 and BF16 beats take two lane passes (the low, then the high 16-bit
  // element of every 32-bit half).
  function automatic logic is_two_pass(ogv_pkg::fp_fmt_e f);
    return (f == ogv_pkg::FMT_FP16) || (f == ogv_pkg::FMT_BF16);
  endfunction

  // Element computed by half h of lane l in pass p.
  function automatic logic [ogv_pkg::ELEM_IDX_W-1:0] lane_elem(
      ogv_pkg::fp_fmt_e f, logic [ogv_pkg::GRP_BEAT_W-1:0] j, int unsigned nl, int unsigned l,
      int unsigned h, logic p);
    return chunk_elem(f, j, nl, l, 2 * h + (is_two_pass(f) ? int'(p) : 0));
  endfunction

endpackage
