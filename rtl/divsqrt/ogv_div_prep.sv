// ogv_div_prep: operand preparation of one element of the divide unit.
// Function : unpacks and normalizes the dividend (radicand) x and the divisor
//            y of one element (ogv_fp_unpack: leading-zero count and shift of
//            subnormals), decides the special cases (NaN, infinity, zero,
//            division by zero, square root of a negative number: result and
//            flags, no iteration), the result sign and the exponent of the
//            weight-1 bit of the quotient (root), the radicand's exponent
//            parity, the square-root start value from the start table and the
//            mod-15 residue of the x significand. PREC 53 serves FP64 and the
//            32-bit formats, PREC 24 the 32-bit formats only.
// Latency  : combinational.
// Handshake: none.
module ogv_div_prep
  import ogv_pkg::*;
  import ogv_fpu_pkg::*;
  import ogv_div_tab_pkg::*;
#(
    parameter int unsigned PREC = 53
) (
    // operation
    input  fp_fmt_e                 fmt_i,
    input  logic                    sqrt_i,
    input  logic    [         63:0] x_i,
    input  logic    [         63:0] y_i,
    // normalized significands (leading one at the top bit)
    output logic    [     PREC-1:0] xsig_o,
    output logic    [     PREC-1:0] ysig_o,
    output logic                    odd_o,         // radicand exponent odd
    // result exponent, sign and special case
    output exp_t                    exp_o,
    output logic                    sign_o,
    output logic                    iter_o,        // needs the recurrence
    output spec_e                   spec_o,
    output logic                    spec_sign_o,
    output flags_t                  spec_flags_o,
    // square-root start: root S0 and -8 S0^2 mod 16
    output logic    [SQRT_S0_W-1:0] s0_o,
    output logic    [SQRT_SQ_W-1:0] negsq_o,
    // residue of xsig_o
    output logic    [          3:0] xres_o
);

  logic      x_sign;
  logic      y_sign;
  exp_t      x_exp;
  exp_t      y_exp;
  fp_class_t x_cls;
  fp_class_t y_cls;

  ogv_fp_unpack #(
      .PREC(PREC)
  ) u_unpack_x (
      .raw_i (x_i),
      .fmt_i (fmt_i),
      .sign_o(x_sign),
      .exp_o (x_exp),
      .sig_o (xsig_o),
      .cls_o (x_cls)
  );

  ogv_fp_unpack #(
      .PREC(PREC)
  ) u_unpack_y (
      .raw_i (y_i),
      .fmt_i (fmt_i),
      .sign_o(y_sign),
      .exp_o (y_exp),
      .sig_o (ysig_o),
      .cls_o (y_cls)
  );

  // Special cases of the division x / y.
  logic   div_nan;
  logic   div_inv;
  spec_e  div_spec;
  flags_t div_flags;
  logic   x_nan;
  logic   y_nan;

  assign x_nan   = x_cls.qnan || x_cls.snan;
  assign y_nan   = y_cls.qnan || y_cls.snan;
  assign div_nan = x_nan || y_nan;
  assign div_inv = (x_cls.infinite && y_cls.infinite) || (x_cls.zero && y_cls.zero);

  always_comb begin
    div_flags = '0;
    if (div_nan || div_inv) begin
      div_spec           = SPEC_QNAN;
      div_flags[FLAG_NV] = x_cls.snan || y_cls.snan || div_inv;
    end else if (x_cls.infinite) begin
      div_spec = SPEC_INF;
    end else if (y_cls.infinite) begin
      div_spec = SPEC_ZERO;
    end else if (y_cls.zero) begin
      div_spec           = SPEC_INF;
      div_flags[FLAG_DZ] = 1'b1;
    end else if (x_cls.zero) begin
      div_spec = SPEC_ZERO;
    end else begin
      div_spec = SPEC_NONE;
    end
  end

  // Special cases of the square root of x.
  spec_e  sqrt_spec;
  flags_t sqrt_flags;

  always_comb begin
    sqrt_flags = '0;
    if (x_nan) begin
      sqrt_spec           = SPEC_QNAN;
      sqrt_flags[FLAG_NV] = x_cls.snan;
    end else if (x_cls.zero) begin
      sqrt_spec = SPEC_ZERO;
    end else if (x_sign) begin
      sqrt_spec           = SPEC_QNAN;
      sqrt_flags[FLAG_NV] = 1'b1;
    end else if (x_cls.infinite) begin
      sqrt_spec = SPEC_INF;
    end else begin
      sqrt_spec = SPEC_NONE;
    end
  end

  assign spec_o       = sqrt_i ? sqrt_spec : div_spec;
  assign spec_flags_o = sqrt_i ? sqrt_flags : div_flags;
  assign spec_sign_o  = sqrt_i ? x_sign : (x_sign ^ y_sign);
  assign sign_o       = sqrt_i ? 1'b0 : (x_sign ^ y_sign);
  assign iter_o       = (spec_o == SPEC_NONE);

  // Exponent of the weight-1 bit: ex - ey, or floor(ex / 2) for the root of
  // x (ex even) or 2x (ex odd, exponent ex - 1).
  exp_t x_exp_even;

  assign odd_o      = x_exp[0];
  assign x_exp_even = x_exp - exp_t'(odd_o);
  assign exp_o      = sqrt_i ? (x_exp_even >>> 1) : (x_exp - y_exp);

  // Square-root start from the radicand's top bits (x or 2x, in [1, 4)).
  logic [SQRT_IDX_FRAC+1:0] start_idx;

  assign start_idx = odd_o ? xsig_o[PREC-1-:SQRT_IDX_FRAC+2] :
      {1'b0, xsig_o[PREC-1-:SQRT_IDX_FRAC+1]};
  assign {s0_o, negsq_o} = sqrt_start(start_idx);

  ogv_residue15 #(
      .WIDTH(PREC)
  ) u_xres (
      .data_i(xsig_o),
      .res_o (xres_o)
  );

endmodule
