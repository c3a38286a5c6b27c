// ogv_fp_unpack: unpack, classify and normalize one floating-point operand.
// Function : takes the element in the low bits of raw_i in format fmt_i and
//            returns its sign, class, unbiased exponent of the leading
//            significand bit and the significand normalized (leading one at
//            sig_o[PREC-1]) and left-aligned, so that a narrower format sits in
//            the top bits of the PREC-bit field with zeros below. Subnormals
//            are normalized with a leading-zero count; their exponent is
//            emin minus the shift. Zero, infinity and NaN give sig_o = 0.
//            PREC is the widest precision the instance supports (53 or 24);
//            with PREC = 24 the FP64 format is not supported.
// Latency  : combinational (leading-zero count, shift, exponent add).
// Handshake: none.
module ogv_fp_unpack #(
    parameter int unsigned PREC = 53
) (
    // operand
    input  logic                   [    63:0] raw_i,
    input  ogv_pkg::fp_fmt_e                  fmt_i,
    // unpacked operand
    output logic                              sign_o,
    output ogv_fpu_pkg::exp_t                 exp_o,
    output logic                   [PREC-1:0] sig_o,
    output ogv_fpu_pkg::fp_class_t            cls_o
);

  import ogv_pkg::*;
  import ogv_fpu_pkg::*;

  localparam int unsigned FRAC_W = PREC - 1;
  localparam int unsigned CNT_W = $clog2(FRAC_W + 1);

  if (PREC != 53 && PREC != 24) begin : g_chk
    $fatal(1, "ogv_fp_unpack: PREC must be 53 or 24");
  end

  logic [      10:0] exp_field;  // biased exponent, right-aligned
  logic              exp_zero;
  logic              exp_ones;
  logic [FRAC_W-1:0] frac_top;  // fraction left-aligned in FRAC_W bits
  logic [ CNT_W-1:0] frac_lz;
  logic              frac_zero;
  logic [  PREC-1:0] sig_sub;

  // Field extraction per format.
  always_comb begin
    exp_field = '0;
    frac_top  = '0;
    sign_o    = 1'b0;
    exp_zero  = 1'b0;
    exp_ones  = 1'b0;
    unique case (fmt_i)
      FMT_FP64: begin
        sign_o    = raw_i[63];
        exp_field = raw_i[62:52];
        exp_zero  = (raw_i[62:52] == '0);
        exp_ones  = (raw_i[62:52] == '1);
        frac_top  = raw_i[51-:FRAC_W];  // truncated when PREC < 53 (unsupported)
      end
      FMT_FP32: begin
        sign_o    = raw_i[31];
        exp_field = {3'b0, raw_i[30:23]};
        exp_zero  = (raw_i[30:23] == '0);
        exp_ones  = (raw_i[30:23] == '1);
        frac_top  = {raw_i[22:0], {(FRAC_W - 23) {1'b0}}};
      end
      FMT_FP16: begin
        sign_o    = raw_i[15];
        exp_field = {6'b0, raw_i[14:10]};
        exp_zero  = (raw_i[14:10] == '0);
        exp_ones  = (raw_i[14:10] == '1);
        frac_top  = {raw_i[9:0], {(FRAC_W - 10) {1'b0}}};
      end
      default: begin  // FMT_BF16
        sign_o    = raw_i[15];
        exp_field = {3'b0, raw_i[14:7]};
        exp_zero  = (raw_i[14:7] == '0);
        exp_ones  = (raw_i[14:7] == '1);
        frac_top  = {raw_i[6:0], {(FRAC_W - 7) {1'b0}}};
      end
    endcase
  end

  ogv_lzc #(
      .WIDTH(FRAC_W)
  ) u_lzc (
      .data_i(frac_top),
      .cnt_o (frac_lz),
      .zero_o(frac_zero)
  );

  // Subnormal: the leading one of the fraction moves to the hidden position.
  assign sig_sub = {1'b0, frac_top} << (frac_lz + CNT_W'(1));

  always_comb begin
    cls_o.zero     = exp_zero && frac_zero;
    cls_o.sub      = exp_zero && !frac_zero;
    cls_o.infinite = exp_ones && frac_zero;
    cls_o.qnan     = exp_ones && !frac_zero && frac_top[FRAC_W-1];
    cls_o.snan     = exp_ones && !frac_zero && !frac_top[FRAC_W-1];
  end

  always_comb begin
    if (exp_zero) begin
      sig_o = frac_zero ? '0 : sig_sub;
      exp_o = fmt_emin(fmt_i) - exp_t'(frac_lz) - exp_t'(1);
    end else if (exp_ones) begin
      sig_o = '0;
      exp_o = '0;
    end else begin
      sig_o = {1'b1, frac_top};
      exp_o = exp_t'(exp_field) - fmt_bias(fmt_i);
    end
  end

endmodule
