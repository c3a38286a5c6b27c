// ogv_fma_lane_pkg: geometry of the FMA lane's wide and narrow paths.
// Function : widths shared by the lane and its stage blocks. The wide path
//            (FP64, or the low 32-bit element) has the FP64 field of
//            3 * 53 + 2 bits; the narrow path (the high 32-bit element) has
//            24-bit significands in a field sized for the larger of the FP32
//            FMA field (3 * 24 + 2 = 74 bits) and the FDOT4 field: the FP32
//            addend at the top (24 bits, 2^59 the top bit's weight), one guard
//            bit, the 69-bit exact FP8 sum (unit 2^-34 at bit DOT_LSB_N) and 25
//            bits down to 2^-59, the round bit of the smallest FDOT4 result
//            with a non-zero sum; addend bits below reach the aligner's sticky
//            bit (FMA lane chapter, Narrow path).
// Latency  : none (constants).
// Handshake: none.
package ogv_fma_lane_pkg;

  localparam int unsigned PW_PREC = 53;  // wide path significand
  localparam int unsigned PN_PREC = 24;  // narrow path significand (32-bit formats)
  localparam int unsigned DOT_TOP = 24 + 1 + 69;  // FDOT4 bits above 2^-34: addend, guard, sum
  localparam int unsigned DOT_LSB_N = 25;  // narrow FDOT4 field: 2^-34 at bit 25, 2^-59 at 0
  localparam int unsigned DOT_LSB_W = 67;  // wide FDOT4 field: 2^-34 at bit 67
  localparam int unsigned WF_W = 3 * PW_PREC + 2;  // 161-bit wide field
  localparam int unsigned WF_N_FMA = 3 * PN_PREC + 2;  // 74-bit FP32 FMA field
  localparam int unsigned WF_N_DOT = DOT_TOP + DOT_LSB_N;  // 119-bit FDOT4 field
  localparam int unsigned WF_N = (WF_N_DOT > WF_N_FMA) ? WF_N_DOT : WF_N_FMA;
  localparam int unsigned PAD_W = PW_PREC + 3;  // normalizer pads (output width + 1)
  localparam int unsigned PAD_N = PN_PREC + 3;
  // shift and limit widths: the normalizer limit reaches WF + PAD
  localparam int unsigned SHW_W = $clog2(WF_W + PAD_W + 1);
  localparam int unsigned SHW_N = $clog2(WF_N + PAD_N + 1);
  localparam int unsigned SW_W = PW_PREC + 2;  // normalizer outputs, rounder inputs
  localparam int unsigned SW_N = PN_PREC + 2;
  localparam int unsigned NDIG = 29;  // Booth digits of the 58-bit multiplier field
  localparam int unsigned MC_W = 56;  // multiplicand field
  localparam int unsigned MP_W = 2 * NDIG;  // multiplier field
  localparam int unsigned PROD_W = 116;  // multiplier output
  localparam int unsigned SPLIT_ALIGN = PW_PREC - PN_PREC;  // 29: 32-bit in the wide frame
  localparam int unsigned DRW = 68;  // FDOT4 carry-save sum rows

  // Per-path control carried down the pipeline (S1 to S5).
  typedef struct packed {
    ogv_pkg::fp_fmt_e   res_fmt;
    ogv_pkg::rm_e       rm;
    logic               sign_prod;
    logic               sign_add;
    logic               eff_sub;
    logic               prod_zero;
    ogv_fpu_pkg::exp_t  exp_top;
    logic [SHW_W-1:0]   norm_lim;
    ogv_fpu_pkg::spec_e spec;
    logic               spec_sign;
    ogv_pkg::flags_t    spec_flags;
  } path_ctl_t;

  // FDOT4 control of one half: product positions and signs (to S3).
  typedef struct packed {
    logic [3:0][5:0] pos;
    logic [3:0]      neg;
  } dot_sum_ctl_t;

  // FDOT4 control of one half: negative products, addend clamp and the raw
  // addend for the exact-zero pass (to S4).
  typedef struct packed {
    logic [2:0]  nneg;
    logic        clamp;
    logic [31:0] craw;
  } dot_add_ctl_t;

  // S6 operands of the FP64 rounder (wide path).
  typedef struct packed {
    ogv_pkg::fp_fmt_e   res_fmt;
    ogv_pkg::rm_e       rm;
    ogv_fpu_pkg::spec_e spec;
    logic               spec_sign;
    ogv_pkg::flags_t    spec_flags;
    logic [SW_W-1:0]    sig;
    logic               sticky;
    ogv_fpu_pkg::exp_t  exp;
    logic               sign;
  } rnd_w_op_t;

endpackage
