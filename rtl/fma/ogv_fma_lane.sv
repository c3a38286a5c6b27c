// ogv_fma_lane: one 64-bit lane of an FMA pipe (fused multiply-add datapath).
// Function : res = round((neg_prod ? -1 : 1) * a * b + (neg_add ? -1 : 1) * c)
//            with one rounding (the addend absent with no_add), per element:
//            one FP64 element or two 32-bit-format elements in the halves;
//            with dot_i.en each 32-bit half computes one FDOT4 (four FP8
//            products and an FP32 addend, one rounding). Connects the stage
//            blocks (FMA lane chapter, Stage blocks): formatting and
//            alignment, multiplier and FDOT4 sum, add and normalize with the
//            32-bit rounders, FP64 round and pack, and the residue checkers
//            beside them; inj_i arms a one-shot residue flip.
// Latency  : out_valid_o 6 cycles after in_valid_i for every format;
//            early_valid_o (early_res_o equals the next cycle's res_o) 5
//            cycles after it for the 32-bit and 16-bit formats, never FP64;
//            res_err_o with res_o; chk_err_o one cycle after the checker's
//            compare stage (normalizer and 32-bit rounders compare in S6, the
//            FP64 rounder in S7). Valid
//            bits are reset; data registers load with valid.
// Handshake: none: one beat per cycle, never stalls.
module ogv_fma_lane (
    input logic clk,
    input logic rst_ni,
    // beat input (operands registered by the pipe's operand stage)
    input logic in_valid_i,
    input ogv_pkg::fma_op_t op_i,
    input ogv_pkg::fma_dot_t dot_i,  // FDOT4 beat and FP8 formats
    input logic [63:0] a_i,  // multiplicand
    input logic [63:0] b_i,  // multiplier
    input logic [63:0] c_i,  // addend
    // early result: 32-bit and 16-bit formats, 5 cycles after in_valid_i
    output logic early_valid_o,
    output logic [63:0] early_res_o,
    // result: 6 cycles after in_valid_i for every format
    output logic out_valid_o,
    output logic [63:0] res_o,
    output ogv_pkg::flags_t [1:0] flags_o,  // [0] FP64 or low element, [1] high element
    // residue checks: injection request, beat error with res_o, per checker
    input ogv_pkg::res_inj_t inj_i,
    output logic res_err_o,
    output logic [ogv_pkg::FMA_NCHK_LANE-1:0] chk_err_o
);

  import ogv_pkg::*;
  import ogv_fpu_pkg::*;
  import ogv_fma_lane_pkg::*;

  // Valid bits: vld[k] is a beat in stage S(k + 1) (each from its block).
  logic         [              6:1]      vld;

  // S1 taps of the formatter block
  logic                                  is_fp64_s1;
  fp_fmt_e                               fmt_n_s1;
  fp_fmt_e                               cfmt_w_s1;
  fp_fmt_e                               cfmt_n_s1;
  logic         [              5:0]      nsh_w_s1;
  logic         [              5:0]      nsh_n_s1;
  logic         [        SHW_W-1:0]      dsh_w;
  logic         [        SHW_N-1:0]      dsh_n;
  logic                                  dfar_w;
  logic                                  dfar_n;
  // S2
  logic                                  is_fp64_s2;
  logic                                  dot_s2;
  logic         [         MC_W-1:0]      mcand_s2;
  logic         [         NDIG-1:0]      bneg_s2;
  logic         [         NDIG-1:0]      bone_s2;
  logic         [         NDIG-1:0]      btwo_s2;
  logic         [      PW_PREC-1:0]      sig_c_w_s2;
  logic         [      PN_PREC-1:0]      sig_c_n_s2;
  // S3
  logic                                  is_fp64_s3;
  logic                                  dot_s3;
  dot_sum_ctl_t                          dsum_w_s3;
  dot_sum_ctl_t                          dsum_n_s3;
  logic         [ WF_W+PW_PREC-1:0]      coarse_w_s3;
  logic         [ WF_N+PN_PREC-1:0]      coarse_n_s3;
  logic         [      PW_PREC-1:0]      ext_w_s3;
  logic         [      PN_PREC-1:0]      ext_n_s3;
  logic         [              1:0]      fine_sh_w_s3;
  logic         [              1:0]      fine_sh_n_s3;
  logic                                  far_w_s3;
  logic                                  far_n_s3;
  logic         [              3:0][7:0] dprod_w_s3;
  logic         [              3:0][7:0] dprod_n_s3;
  // S4
  logic                                  is_fp64_s4;
  logic                                  dot_s4;
  path_ctl_t                             ctl_w_s4;
  path_ctl_t                             ctl_n_s4;
  logic         [         WF_W-1:0]      add_w_s4;
  logic         [         WF_N-1:0]      add_n_s4;
  logic                                  sticky_w_s4;
  logic                                  sticky_n_s4;
  dot_add_ctl_t                          dadd_w_s4;
  dot_add_ctl_t                          dadd_n_s4;
  logic         [    2*PW_PREC-1:0]      prod_w_s4;
  logic         [    2*PN_PREC-1:0]      prod_n_s4;
  logic         [          DRW-1:0]      dr1_w_s4;
  logic         [          DRW-1:0]      dr2_w_s4;
  logic         [          DRW-1:0]      dr1_n_s4;
  logic         [          DRW-1:0]      dr2_n_s4;
  // S5
  logic                                  is_fp64_s5;
  logic                                  dot_s5;
  path_ctl_t                             ctl_w_s5;
  path_ctl_t                             ctl_n_s5;
  logic         [         WF_W-1:0]      mag_w_s5;
  logic         [         WF_N-1:0]      mag_n_s5;
  logic                                  neg_w_s5;
  logic                                  neg_n_s5;
  logic                                  toward_w_s5;
  logic                                  toward_n_s5;
  logic                                  sticky_w_s5;
  logic                                  sticky_n_s5;
  logic         [              1:0]      nsh_w_s5;
  logic         [              1:0]      nsh_n_s5;
  logic                                  nlim_w_s5;
  logic                                  nlim_n_s5;
  logic                                  dpass_w_s5;
  logic                                  dpass_n_s5;
  logic         [         SW_W-1:0]      nsig_w;
  logic         [         SW_N-1:0]      nsig_n;
  logic         [           WF_W:0]      ndrop_w;
  logic         [           WF_N:0]      ndrop_n;
  // S6
  logic                                  is_fp64_s6;
  flags_t       [              1:0]      early_flags_s6;
  rnd_w_op_t                             rnd_w_s6;
  // residue checks: offered and taken flips per checker, rounder checks
  logic         [FMA_NCHK_LANE-1:0]      chk_inj;
  logic         [FMA_NCHK_LANE-1:0]      chk_taken;
  logic                                  rnd_lo_offer;
  logic                                  rnd_hi_offer;
  logic                                  rnd_w_offer;
  logic                                  rnd_lo_err;
  logic                                  rnd_hi_err;
  logic                                  rnd_w_err;
  logic                                  rnd_w_chk;
  logic                                  res_err_stages;  // beat error before the FP64 rounder's

  // ---------------------------------------------------------------------------
  // S1-S3: operand formatting and alignment
  // ---------------------------------------------------------------------------
  ogv_fma_lane_fmt u_fmt (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .in_valid_i    (in_valid_i),
      .op_i          (op_i),
      .dot_i         (dot_i),
      .a_i           (a_i),
      .b_i           (b_i),
      .c_i           (c_i),
      .is_fp64_s1_o  (is_fp64_s1),
      .fmt_n_s1_o    (fmt_n_s1),
      .cfmt_w_s1_o   (cfmt_w_s1),
      .cfmt_n_s1_o   (cfmt_n_s1),
      .nsh_w_s1_o    (nsh_w_s1),
      .nsh_n_s1_o    (nsh_n_s1),
      .dsh_w_o       (dsh_w),
      .dsh_n_o       (dsh_n),
      .dfar_w_o      (dfar_w),
      .dfar_n_o      (dfar_n),
      .vld_s2_o      (vld[1]),
      .is_fp64_s2_o  (is_fp64_s2),
      .dot_s2_o      (dot_s2),
      .mcand_s2_o    (mcand_s2),
      .bneg_s2_o     (bneg_s2),
      .bone_s2_o     (bone_s2),
      .btwo_s2_o     (btwo_s2),
      .sig_c_w_s2_o  (sig_c_w_s2),
      .sig_c_n_s2_o  (sig_c_n_s2),
      .vld_s3_o      (vld[2]),
      .is_fp64_s3_o  (is_fp64_s3),
      .dot_s3_o      (dot_s3),
      .dsum_w_s3_o   (dsum_w_s3),
      .dsum_n_s3_o   (dsum_n_s3),
      .coarse_w_s3_o (coarse_w_s3),
      .coarse_n_s3_o (coarse_n_s3),
      .ext_w_s3_o    (ext_w_s3),
      .ext_n_s3_o    (ext_n_s3),
      .fine_sh_w_s3_o(fine_sh_w_s3),
      .fine_sh_n_s3_o(fine_sh_n_s3),
      .far_w_s3_o    (far_w_s3),
      .far_n_s3_o    (far_n_s3),
      .vld_s4_o      (vld[3]),
      .is_fp64_s4_o  (is_fp64_s4),
      .dot_s4_o      (dot_s4),
      .ctl_w_s4_o    (ctl_w_s4),
      .ctl_n_s4_o    (ctl_n_s4),
      .add_w_s4_o    (add_w_s4),
      .add_n_s4_o    (add_n_s4),
      .sticky_w_s4_o (sticky_w_s4),
      .sticky_n_s4_o (sticky_n_s4),
      .dadd_w_s4_o   (dadd_w_s4),
      .dadd_n_s4_o   (dadd_n_s4)
  );

  // ---------------------------------------------------------------------------
  // S2-S3: split-mode multiplier and the FDOT4 product sums
  // ---------------------------------------------------------------------------
  ogv_fma_lane_mul u_mul (
      .clk         (clk),
      .vld_s2_i    (vld[1]),
      .is_fp64_s2_i(is_fp64_s2),
      .dot_s2_i    (dot_s2),
      .mcand_s2_i  (mcand_s2),
      .bneg_s2_i   (bneg_s2),
      .bone_s2_i   (bone_s2),
      .btwo_s2_i   (btwo_s2),
      .vld_s3_i    (vld[2]),
      .dsum_w_s3_i (dsum_w_s3),
      .dsum_n_s3_i (dsum_n_s3),
      .dprod_w_s3_o(dprod_w_s3),
      .dprod_n_s3_o(dprod_n_s3),
      .prod_w_s4_o (prod_w_s4),
      .prod_n_s4_o (prod_n_s4),
      .dr1_w_s4_o  (dr1_w_s4),
      .dr2_w_s4_o  (dr2_w_s4),
      .dr1_n_s4_o  (dr1_n_s4),
      .dr2_n_s4_o  (dr2_n_s4)
  );

  // ---------------------------------------------------------------------------
  // S4-S5: add, anticipate, normalize; 32-bit rounding (early result)
  // ---------------------------------------------------------------------------
  ogv_fma_lane_add u_add (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .vld_s4_i      (vld[3]),
      .is_fp64_s4_i  (is_fp64_s4),
      .dot_s4_i      (dot_s4),
      .ctl_w_s4_i    (ctl_w_s4),
      .ctl_n_s4_i    (ctl_n_s4),
      .prod_w_s4_i   (prod_w_s4),
      .prod_n_s4_i   (prod_n_s4),
      .add_w_s4_i    (add_w_s4),
      .add_n_s4_i    (add_n_s4),
      .sticky_w_s4_i (sticky_w_s4),
      .sticky_n_s4_i (sticky_n_s4),
      .dr1_w_s4_i    (dr1_w_s4),
      .dr2_w_s4_i    (dr2_w_s4),
      .dr1_n_s4_i    (dr1_n_s4),
      .dr2_n_s4_i    (dr2_n_s4),
      .dadd_w_s4_i   (dadd_w_s4),
      .dadd_n_s4_i   (dadd_n_s4),
      .vld_s5_o      (vld[4]),
      .is_fp64_s5_o  (is_fp64_s5),
      .dot_s5_o      (dot_s5),
      .ctl_w_s5_o    (ctl_w_s5),
      .ctl_n_s5_o    (ctl_n_s5),
      .mag_w_s5_o    (mag_w_s5),
      .mag_n_s5_o    (mag_n_s5),
      .neg_w_s5_o    (neg_w_s5),
      .neg_n_s5_o    (neg_n_s5),
      .toward_w_s5_o (toward_w_s5),
      .toward_n_s5_o (toward_n_s5),
      .sticky_w_s5_o (sticky_w_s5),
      .sticky_n_s5_o (sticky_n_s5),
      .nsh_w_s5_o    (nsh_w_s5),
      .nsh_n_s5_o    (nsh_n_s5),
      .nlim_w_s5_o   (nlim_w_s5),
      .nlim_n_s5_o   (nlim_n_s5),
      .dpass_w_s5_o  (dpass_w_s5),
      .dpass_n_s5_o  (dpass_n_s5),
      .nsig_w_o      (nsig_w),
      .nsig_n_o      (nsig_n),
      .ndrop_w_o     (ndrop_w),
      .ndrop_n_o     (ndrop_n),
      .rnd_lo_offer_i(rnd_lo_offer),
      .rnd_hi_offer_i(rnd_hi_offer),
      .rnd_lo_err_o  (rnd_lo_err),
      .rnd_hi_err_o  (rnd_hi_err),
      .early_valid_o (early_valid_o),
      .early_res_o   (early_res_o),
      .vld_s6_o      (vld[5]),
      .is_fp64_s6_o  (is_fp64_s6),
      .early_flags_o (early_flags_s6),
      .rnd_w_s6_o    (rnd_w_s6)
  );

  // ---------------------------------------------------------------------------
  // S6: FP64 round and pack, result register
  // ---------------------------------------------------------------------------
  ogv_fma_lane_rnd u_rnd (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .vld_s6_i     (vld[5]),
      .is_fp64_s6_i (is_fp64_s6),
      .early_res_i  (early_res_o),
      .early_flags_i(early_flags_s6),
      .rnd_w_s6_i   (rnd_w_s6),
      .rnd_w_offer_i(rnd_w_offer),
      .rnd_w_chk_o  (rnd_w_chk),
      .rnd_w_err_o  (rnd_w_err),
      .res_err_i    (res_err_stages),
      .res_err_o    (res_err_o),
      .out_valid_o  (vld[6]),
      .res_o        (res_o),
      .flags_o      (flags_o)
  );

  assign out_valid_o = vld[6];

  // ---------------------------------------------------------------------------
  // Residue checkers beside the stage blocks
  // ---------------------------------------------------------------------------
  ogv_fma_lane_res u_res (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .in_valid_i    (in_valid_i),
      .fmt_i         (op_i.fmt),
      .no_add_i      (op_i.no_add),
      .dot_i         (dot_i),
      .a_i           (a_i),
      .b_i           (b_i),
      .c_i           (c_i),
      .is_fp64_s1_i  (is_fp64_s1),
      .fmt_n_s1_i    (fmt_n_s1),
      .cfmt_w_s1_i   (cfmt_w_s1),
      .cfmt_n_s1_i   (cfmt_n_s1),
      .nsh_w_s1_i    (nsh_w_s1),
      .nsh_n_s1_i    (nsh_n_s1),
      .vld_s2_i      (vld[1]),
      .is_fp64_s2_i  (is_fp64_s2),
      .dot_s2_i      (dot_s2),
      .mcand_s2_i    (mcand_s2),
      .bneg_s2_i     (bneg_s2),
      .bone_s2_i     (bone_s2),
      .btwo_s2_i     (btwo_s2),
      .sig_c_w_s2_i  (sig_c_w_s2),
      .sig_c_n_s2_i  (sig_c_n_s2),
      .vld_s3_i      (vld[2]),
      .is_fp64_s3_i  (is_fp64_s3),
      .dot_s3_i      (dot_s3),
      .coarse_w_s3_i (coarse_w_s3),
      .coarse_n_s3_i (coarse_n_s3),
      .ext_w_s3_i    (ext_w_s3),
      .ext_n_s3_i    (ext_n_s3),
      .fine_sh_w_s3_i(fine_sh_w_s3),
      .fine_sh_n_s3_i(fine_sh_n_s3),
      .far_w_s3_i    (far_w_s3),
      .far_n_s3_i    (far_n_s3),
      .dsum_w_s3_i   (dsum_w_s3),
      .dsum_n_s3_i   (dsum_n_s3),
      .dprod_w_s3_i  (dprod_w_s3),
      .dprod_n_s3_i  (dprod_n_s3),
      .vld_s4_i      (vld[3]),
      .is_fp64_s4_i  (is_fp64_s4),
      .dot_s4_i      (dot_s4),
      .eff_sub_w_s4_i(ctl_w_s4.eff_sub),
      .eff_sub_n_s4_i(ctl_n_s4.eff_sub),
      .prod_w_s4_i   (prod_w_s4),
      .prod_n_s4_i   (prod_n_s4),
      .add_w_s4_i    (add_w_s4),
      .add_n_s4_i    (add_n_s4),
      .dr1_w_s4_i    (dr1_w_s4),
      .dr2_w_s4_i    (dr2_w_s4),
      .dr1_n_s4_i    (dr1_n_s4),
      .dr2_n_s4_i    (dr2_n_s4),
      .dnneg_w_s4_i  (dadd_w_s4.nneg),
      .dnneg_n_s4_i  (dadd_n_s4.nneg),
      .vld_s5_i      (vld[4]),
      .is_fp64_s5_i  (is_fp64_s5),
      .dot_s5_i      (dot_s5),
      .ctl_w_s5_i    (ctl_w_s5),
      .ctl_n_s5_i    (ctl_n_s5),
      .mag_w_s5_i    (mag_w_s5),
      .mag_n_s5_i    (mag_n_s5),
      .neg_w_s5_i    (neg_w_s5),
      .neg_n_s5_i    (neg_n_s5),
      .toward_w_s5_i (toward_w_s5),
      .toward_n_s5_i (toward_n_s5),
      .sticky_w_s5_i (sticky_w_s5),
      .sticky_n_s5_i (sticky_n_s5),
      .nsh_w_s5_i    (nsh_w_s5),
      .nsh_n_s5_i    (nsh_n_s5),
      .nlim_w_s5_i   (nlim_w_s5),
      .nlim_n_s5_i   (nlim_n_s5),
      .nsig_w_i      (nsig_w),
      .nsig_n_i      (nsig_n),
      .ndrop_w_i     (ndrop_w),
      .ndrop_n_i     (ndrop_n),
      .vld_s6_i      (vld[5]),
      .is_fp64_s6_i  (is_fp64_s6),
      .rnd_w_chk_i   (rnd_w_chk),
      .rnd_lo_offer_o(rnd_lo_offer),
      .rnd_hi_offer_o(rnd_hi_offer),
      .rnd_w_offer_o (rnd_w_offer),
      .rnd_lo_err_i  (rnd_lo_err),
      .rnd_hi_err_i  (rnd_hi_err),
      .rnd_w_err_i   (rnd_w_err),
      .inj_i         (inj_i),
      .chk_inj_o     (chk_inj),
      .chk_taken_o   (chk_taken),
      .res_err_o     (res_err_stages),
      .chk_err_o     (chk_err_o)
  );

  // Read by the checkers bound to the lane (FDOT4 shifts and pass, offered
  // and taken residue flips).
  logic unused_taps;
  assign unused_taps = ^{dsh_w, dsh_n, dfar_w, dfar_n, dpass_w_s5, dpass_n_s5, chk_inj, chk_taken};

endmodule
