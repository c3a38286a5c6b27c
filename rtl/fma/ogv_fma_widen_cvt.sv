// ogv_fma_widen_cvt: exact conversion of a 16-bit element to FP32 (widening addend).
// Function : res_o = elem_i converted to FP32 without rounding (every FP16 and
//            BF16 value is an FP32 value). FP16: the exponent is rebiased; a
//            subnormal is normalized with a leading-zero count (its exponent
//            is emin minus the shift); infinity and NaN keep their fraction in
//            the top fraction bits, so a signaling NaN stays signaling (quiet
//            bit clear, nonzero payload) and raises invalid in the lane. BF16:
//            the element is the upper half of the FP32 word. fmt_i other than
//            FMT_BF16 is taken as FP16 (widening has no other source format).
// Latency  : combinational (10-bit leading-zero count, shift, exponent add).
// Handshake: none.
module ogv_fma_widen_cvt (
    // source element
    input  ogv_pkg::fp_fmt_e        fmt_i,
    input  logic             [15:0] elem_i,
    // FP32 value
    output logic             [31:0] res_o
);

  import ogv_pkg::*;

  localparam int unsigned H_EXP_W = 5;  // FP16 exponent field
  localparam int unsigned H_FRAC_W = 10;  // FP16 fraction field
  localparam int unsigned S_EXP_W = 8;  // FP32 exponent field
  localparam int unsigned S_FRAC_W = 23;  // FP32 fraction field
  localparam int unsigned CNT_W = $clog2(H_FRAC_W + 1);
  localparam int unsigned FRAC_PAD = S_FRAC_W - H_FRAC_W;
  localparam int unsigned BF_PAD = 32 - 16;
  // FP32 bias minus FP16 bias: a normal FP16 biased exponent plus REBIAS is
  // the FP32 biased exponent; a subnormal's leading one at shift 0 is
  // 2^(emin - 1), biased REBIAS.
  localparam logic [S_EXP_W-1:0] REBIAS = S_EXP_W'(127 - 15);

  if (S_EXP_W + S_FRAC_W + 1 != 32 || H_EXP_W + H_FRAC_W + 1 != 16) begin : g_chk
    $fatal(1, "ogv_fma_widen_cvt: format field widths");
  end

  logic                sign;
  logic [ H_EXP_W-1:0] exp_h;
  logic [H_FRAC_W-1:0] frac_h;
  logic                exp_zero;
  logic                exp_ones;
  logic [   CNT_W-1:0] frac_lz;
  logic                frac_zero;
  logic [H_FRAC_W-1:0] frac_sub;  // subnormal fraction, hidden bit shifted out
  logic [ S_EXP_W-1:0] exp_s;
  logic [H_FRAC_W-1:0] frac_s;
  logic [        31:0] res_fp16;

  assign sign     = elem_i[15];
  assign exp_h    = elem_i[14-:H_EXP_W];
  assign frac_h   = elem_i[H_FRAC_W-1:0];
  assign exp_zero = (exp_h == '0);
  assign exp_ones = (exp_h == '1);

  ogv_lzc #(
      .WIDTH(H_FRAC_W)
  ) u_lzc (
      .data_i(frac_h),
      .cnt_o (frac_lz),
      .zero_o(frac_zero)
  );

  // The leading one moves one place past the top and drops out (hidden bit).
  assign frac_sub = (frac_h << frac_lz) << 1;

  always_comb begin
    if (exp_ones) begin
      exp_s  = '1;
      frac_s = frac_h;
    end else if (exp_zero && frac_zero) begin
      exp_s  = '0;
      frac_s = '0;
    end else if (exp_zero) begin
      exp_s  = REBIAS - S_EXP_W'(frac_lz);
      frac_s = frac_sub;
    end else begin
      exp_s  = S_EXP_W'(exp_h) + REBIAS;
      frac_s = frac_h;
    end
  end

  assign res_fp16 = {sign, exp_s, frac_s, {FRAC_PAD{1'b0}}};
  assign res_o    = (fmt_i == FMT_BF16) ? {elem_i, {BF_PAD{1'b0}}} : res_fp16;

endmodule
