// ogv_fma_lane_res: mod-15 residue checkers of an FMA lane, beside its stages.
// Function : the multiplier operand residues (S2), the checkers of each path
//            (formatter, aligner stages, multiplier, adder, anticipator,
//            normalizer), the FDOT4 checkers of each half (FP8 operands,
//            products, exact sum; they report in the multiplier's slot), the
//            flips offered to the three rounders' checks (their compares and
//            error registers sit beside the rounders), the one-shot injection
//            and the beat
//            error. Inputs are the stage blocks' registers and taps (FMA lane
//            chapter, Stage blocks and Residue checking).
// Latency  : chk_err_o[i] one cycle after checker i compares (normalizer and
//            32-bit rounders: compared in S6, error in S7; FP64 rounder:
//            compared in S7, error in S8); res_err_o with the beat's res_o
//            (S7), without the FP64 rounder's check (joined in the S6 block).
// Handshake: inj_i.valid is a one-cycle request (ogv_fma_res_ctl).
module ogv_fma_lane_res (
    input logic clk,
    input logic rst_ni,
    // S1: the beat and its raw operands
    input logic in_valid_i,
    input ogv_pkg::fp_fmt_e fmt_i,  // operation format (a, b)
    input logic no_add_i,
    input ogv_pkg::fma_dot_t dot_i,
    input logic [63:0] a_i,
    input logic [63:0] b_i,
    input logic [63:0] c_i,
    // S1 taps of the formatter block
    input logic is_fp64_s1_i,
    input ogv_pkg::fp_fmt_e fmt_n_s1_i,
    input ogv_pkg::fp_fmt_e cfmt_w_s1_i,
    input ogv_pkg::fp_fmt_e cfmt_n_s1_i,
    input logic [5:0] nsh_w_s1_i,
    input logic [5:0] nsh_n_s1_i,
    // S2: valid, beat, the array's operands, addend significands
    input logic vld_s2_i,
    input logic is_fp64_s2_i,
    input logic dot_s2_i,
    input logic [ogv_fma_lane_pkg::MC_W-1:0] mcand_s2_i,
    input logic [ogv_fma_lane_pkg::NDIG-1:0] bneg_s2_i,
    input logic [ogv_fma_lane_pkg::NDIG-1:0] bone_s2_i,
    input logic [ogv_fma_lane_pkg::NDIG-1:0] btwo_s2_i,
    input logic [ogv_fma_lane_pkg::PW_PREC-1:0] sig_c_w_s2_i,
    input logic [ogv_fma_lane_pkg::PN_PREC-1:0] sig_c_n_s2_i,
    // S3: valid, beat, aligner taps, FDOT4 products and their control
    input logic vld_s3_i,
    input logic is_fp64_s3_i,
    input logic dot_s3_i,
    input logic [ogv_fma_lane_pkg::WF_W+ogv_fma_lane_pkg::PW_PREC-1:0] coarse_w_s3_i,
    input logic [ogv_fma_lane_pkg::WF_N+ogv_fma_lane_pkg::PN_PREC-1:0] coarse_n_s3_i,
    input logic [ogv_fma_lane_pkg::PW_PREC-1:0] ext_w_s3_i,
    input logic [ogv_fma_lane_pkg::PN_PREC-1:0] ext_n_s3_i,
    input logic [1:0] fine_sh_w_s3_i,
    input logic [1:0] fine_sh_n_s3_i,
    input logic far_w_s3_i,
    input logic far_n_s3_i,
    input ogv_fma_lane_pkg::dot_sum_ctl_t dsum_w_s3_i,
    input ogv_fma_lane_pkg::dot_sum_ctl_t dsum_n_s3_i,
    input logic [3:0][7:0] dprod_w_s3_i,
    input logic [3:0][7:0] dprod_n_s3_i,
    // S4: valid, beat, adder operands, FDOT4 sums and adder control
    input logic vld_s4_i,
    input logic is_fp64_s4_i,
    input logic dot_s4_i,
    input logic eff_sub_w_s4_i,
    input logic eff_sub_n_s4_i,
    input logic [2*ogv_fma_lane_pkg::PW_PREC-1:0] prod_w_s4_i,
    input logic [2*ogv_fma_lane_pkg::PN_PREC-1:0] prod_n_s4_i,
    input logic [ogv_fma_lane_pkg::WF_W-1:0] add_w_s4_i,
    input logic [ogv_fma_lane_pkg::WF_N-1:0] add_n_s4_i,
    input logic [ogv_fma_lane_pkg::DRW-1:0] dr1_w_s4_i,
    input logic [ogv_fma_lane_pkg::DRW-1:0] dr2_w_s4_i,
    input logic [ogv_fma_lane_pkg::DRW-1:0] dr1_n_s4_i,
    input logic [ogv_fma_lane_pkg::DRW-1:0] dr2_n_s4_i,
    input logic [2:0] dnneg_w_s4_i,
    input logic [2:0] dnneg_n_s4_i,
    // S5: valid, beat, adder results and normalizer taps of both paths
    input logic vld_s5_i,
    input logic is_fp64_s5_i,
    input logic dot_s5_i,
    input ogv_fma_lane_pkg::path_ctl_t ctl_w_s5_i,
    input ogv_fma_lane_pkg::path_ctl_t ctl_n_s5_i,
    input logic [ogv_fma_lane_pkg::WF_W-1:0] mag_w_s5_i,
    input logic [ogv_fma_lane_pkg::WF_N-1:0] mag_n_s5_i,
    input logic neg_w_s5_i,
    input logic neg_n_s5_i,
    input logic toward_w_s5_i,
    input logic toward_n_s5_i,
    input logic sticky_w_s5_i,
    input logic sticky_n_s5_i,
    input logic [1:0] nsh_w_s5_i,
    input logic [1:0] nsh_n_s5_i,
    input logic nlim_w_s5_i,
    input logic nlim_n_s5_i,
    input logic [ogv_fma_lane_pkg::SW_W-1:0] nsig_w_i,
    input logic [ogv_fma_lane_pkg::SW_N-1:0] nsig_n_i,
    input logic [ogv_fma_lane_pkg::WF_W:0] ndrop_w_i,
    input logic [ogv_fma_lane_pkg::WF_N:0] ndrop_n_i,
    // S6: valid, format; rounder checks (flips offered, registered errors)
    input logic vld_s6_i,
    input logic is_fp64_s6_i,
    input logic rnd_w_chk_i,  // the FP64 rounder's check compares (S7)
    output logic rnd_lo_offer_o,
    output logic rnd_hi_offer_o,
    output logic rnd_w_offer_o,
    input logic rnd_lo_err_i,
    input logic rnd_hi_err_i,
    input logic rnd_w_err_i,
    // injection request; offered and taken flips (bound checker); errors
    input ogv_pkg::res_inj_t inj_i,
    output logic [ogv_pkg::FMA_NCHK_LANE-1:0] chk_inj_o,
    output logic [ogv_pkg::FMA_NCHK_LANE-1:0] chk_taken_o,
    output logic res_err_o,
    output logic [ogv_pkg::FMA_NCHK_LANE-1:0] chk_err_o
);

  import ogv_pkg::*;
  import ogv_fpu_pkg::*;
  import ogv_fma_lane_pkg::*;

  localparam int unsigned NC = FMA_NCHK_SUB;  // checkers per sub-datapath
  localparam int unsigned RND = NC - 1;  // rounder: last checker of a sub-datapath
  localparam int unsigned MULC = 3;  // multiplier: checker of the FDOT4 products and sum

  // ---------------------------------------------------------------------------
  // Stage enables: valid, the narrow path in use (not FP64), FDOT4 beat
  // ---------------------------------------------------------------------------
  logic [5:1] split_stg;
  logic [5:1] en_w;
  logic [5:1] en_n;
  logic [5:1] dot_stg;

  assign split_stg = {!is_fp64_s5_i, !is_fp64_s4_i, !is_fp64_s3_i, !is_fp64_s2_i, !is_fp64_s1_i};
  assign en_w      = {vld_s5_i, vld_s4_i, vld_s3_i, vld_s2_i, in_valid_i};
  assign en_n      = en_w & split_stg;
  assign dot_stg   = {dot_s5_i, dot_s4_i, dot_s3_i, dot_s2_i, dot_i.en};

  // ---------------------------------------------------------------------------
  // Multiplier operand residues (S2)
  // ---------------------------------------------------------------------------
  res_t mcand_res_w;
  res_t mcand_res_n;
  res_t mplier_res_w;
  res_t mplier_res_n;

  ogv_fma_res_mulop #(
      .NDIG(NDIG),
      .MC_W(MC_W)
  ) u_res_mulop (
      .mcand_i   (mcand_s2_i),
      .neg_i     (bneg_s2_i),
      .one_i     (bone_s2_i),
      .two_i     (btwo_s2_i),
      .split_i   (!is_fp64_s2_i),
      .mcand_w_o (mcand_res_w),
      .mcand_n_o (mcand_res_n),
      .mplier_w_o(mplier_res_w),
      .mplier_n_o(mplier_res_n)
  );

  // ---------------------------------------------------------------------------
  // FDOT4 checks of each half
  // ---------------------------------------------------------------------------
  logic [2*NC-1:0] chk_inj;
  res_t            dpred_a_w;
  res_t            dpred_b_w;
  res_t            dpred_a_n;
  res_t            dpred_b_n;
  res_t            dx_res_w;
  res_t            dx_res_n;
  logic            dtaken_w;
  logic            dtaken_n;
  logic            derr_w;
  logic            derr_n;

  ogv_fma_res_dot #(
      .HALF   (0),
      .DOT_LSB(DOT_LSB_W),
      .NDIG   (NDIG),
      .MC_W   (MC_W)
  ) u_res_dot_w (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (en_w[4:2] & dot_stg[4:2]),
      .fmt_a_i    (dot_i.fmt_a),
      .fmt_b_i    (dot_i.fmt_b),
      .a_i        (a_i[31:0]),
      .b_i        (b_i[31:0]),
      .pred_a_o   (dpred_a_w),
      .pred_b_o   (dpred_b_w),
      .mcand_i    (mcand_s2_i),
      .neg_i      (bneg_s2_i),
      .one_i      (bone_s2_i),
      .two_i      (btwo_s2_i),
      .prod_i     (dprod_w_s3_i),
      .pos_i      (dsum_w_s3_i.pos),
      .pneg_i     (dsum_w_s3_i.neg),
      .r1_i       (dr1_w_s4_i),
      .r2_i       (dr2_w_s4_i),
      .nneg_i     (dnneg_w_s4_i),
      .eff_sub_i  (eff_sub_w_s4_i),
      .x_res_o    (dx_res_w),
      .inj_i      (chk_inj[MULC]),
      .inj_taken_o(dtaken_w),
      .err_o      (derr_w)
  );

  ogv_fma_res_dot #(
      .HALF   (1),
      .DOT_LSB(DOT_LSB_N),
      .NDIG   (NDIG),
      .MC_W   (MC_W)
  ) u_res_dot_n (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (en_n[4:2] & dot_stg[4:2]),
      .fmt_a_i    (dot_i.fmt_a),
      .fmt_b_i    (dot_i.fmt_b),
      .a_i        (a_i[63:32]),
      .b_i        (b_i[63:32]),
      .pred_a_o   (dpred_a_n),
      .pred_b_o   (dpred_b_n),
      .mcand_i    (mcand_s2_i),
      .neg_i      (bneg_s2_i),
      .one_i      (bone_s2_i),
      .two_i      (btwo_s2_i),
      .prod_i     (dprod_n_s3_i),
      .pos_i      (dsum_n_s3_i.pos),
      .pneg_i     (dsum_n_s3_i.neg),
      .r1_i       (dr1_n_s4_i),
      .r2_i       (dr2_n_s4_i),
      .nneg_i     (dnneg_n_s4_i),
      .eff_sub_i  (eff_sub_n_s4_i),
      .x_res_o    (dx_res_n),
      .inj_i      (chk_inj[NC+MULC]),
      .inj_taken_o(dtaken_n),
      .err_o      (derr_n)
  );

  // ---------------------------------------------------------------------------
  // Checkers of each path
  // ---------------------------------------------------------------------------
  logic [NC-1:0] path_err_w;
  logic [NC-1:0] path_err_n;
  logic [NC-1:0] path_taken_w;
  logic [NC-1:0] path_taken_n;

  ogv_fma_res_path #(
      .PREC(PW_PREC),
      .WF  (WF_W)
  ) u_res_w (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .en_i        (en_w),
      .split_i     (split_stg),
      .dot_i       (dot_stg),
      .dot_pred_a_i(dpred_a_w),
      .dot_pred_b_i(dpred_b_w),
      .dot_x_res_i (dx_res_w),
      .fmt_i       (fmt_i),
      .cfmt_i      (cfmt_w_s1_i),
      .no_add_i    (no_add_i),
      .a_i         (a_i),
      .b_i         (b_i),
      .c_i         (c_i),
      .nsh_a_i     (nsh_w_s1_i[1:0]),
      .nsh_b_i     (nsh_w_s1_i[3:2]),
      .nsh_c_i     (nsh_w_s1_i[5:4]),
      .mcand_res_i (mcand_res_w),
      .mplier_res_i(mplier_res_w),
      .sig_c_i     (sig_c_w_s2_i),
      .coarse_i    (coarse_w_s3_i),
      .ext_i       (ext_w_s3_i),
      .fine_sh_i   (fine_sh_w_s3_i),
      .far_i       (far_w_s3_i),
      .prod_i      (prod_w_s4_i),
      .add_i       (add_w_s4_i),
      .mag_i       (mag_w_s5_i),
      .neg_i       (neg_w_s5_i),
      .sticky_i    (sticky_w_s5_i),
      .eff_sub_i   (ctl_w_s5_i.eff_sub),
      .toward_i    (toward_w_s5_i),
      .numeric_i   (ctl_w_s5_i.spec == SPEC_NONE),
      .nsh_i       (nsh_w_s5_i),
      .limited_i   (nlim_w_s5_i),
      .nsig_i      (nsig_w_i),
      .drop_i      (ndrop_w_i),
      .inj_i       (chk_inj[NC-1:0]),
      .inj_taken_o (path_taken_w),
      .err_o       (path_err_w)
  );

  ogv_fma_res_path #(
      .PREC(PN_PREC),
      .WF  (WF_N)
  ) u_res_n (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .en_i        (en_n),
      .split_i     (split_stg),
      .dot_i       (dot_stg),
      .dot_pred_a_i(dpred_a_n),
      .dot_pred_b_i(dpred_b_n),
      .dot_x_res_i (dx_res_n),
      .fmt_i       (fmt_n_s1_i),
      .cfmt_i      (cfmt_n_s1_i),
      .no_add_i    (no_add_i),
      .a_i         ({32'b0, a_i[63:32]}),
      .b_i         ({32'b0, b_i[63:32]}),
      .c_i         ({32'b0, c_i[63:32]}),
      .nsh_a_i     (nsh_n_s1_i[1:0]),
      .nsh_b_i     (nsh_n_s1_i[3:2]),
      .nsh_c_i     (nsh_n_s1_i[5:4]),
      .mcand_res_i (mcand_res_n),
      .mplier_res_i(mplier_res_n),
      .sig_c_i     (sig_c_n_s2_i),
      .coarse_i    (coarse_n_s3_i),
      .ext_i       (ext_n_s3_i),
      .fine_sh_i   (fine_sh_n_s3_i),
      .far_i       (far_n_s3_i),
      .prod_i      (prod_n_s4_i),
      .add_i       (add_n_s4_i),
      .mag_i       (mag_n_s5_i),
      .neg_i       (neg_n_s5_i),
      .sticky_i    (sticky_n_s5_i),
      .eff_sub_i   (ctl_n_s5_i.eff_sub),
      .toward_i    (toward_n_s5_i),
      .numeric_i   (ctl_n_s5_i.spec == SPEC_NONE),
      .nsh_i       (nsh_n_s5_i),
      .limited_i   (nlim_n_s5_i),
      .nsig_i      (nsig_n_i),
      .drop_i      (ndrop_n_i),
      .inj_i       (chk_inj[2*NC-1:NC]),
      .inj_taken_o (path_taken_n),
      .err_o       (path_err_n)
  );

  // ---------------------------------------------------------------------------
  // Rounders: the 32-bit checks compare in S6 on the operands of their S5
  // rounding registered at the end of S5 (a 32-bit or 16-bit beat in S6),
  // the FP64 check in S7 on the operands of its S6 rounding (an FP64 beat in
  // S7). Both can compare in one cycle (an FP64 beat followed by a 32-bit
  // one); the flip offered to the wide path's rounder slot then goes to the
  // FP64 check only, so that one flip gives one error.
  // ---------------------------------------------------------------------------
  logic rnd_lo_taken;
  logic rnd_hi_taken;
  logic rnd_w_taken;

  assign rnd_lo_offer_o = chk_inj[RND] && !rnd_w_chk_i;
  assign rnd_hi_offer_o = chk_inj[NC+RND];
  assign rnd_w_offer_o  = chk_inj[RND];
  assign rnd_lo_taken   = vld_s6_i && !is_fp64_s6_i && rnd_lo_offer_o;
  assign rnd_hi_taken   = vld_s6_i && !is_fp64_s6_i && chk_inj[NC+RND];
  assign rnd_w_taken    = rnd_w_chk_i && chk_inj[RND];

  // ---------------------------------------------------------------------------
  // Taken flips and errors per checker; injection and beat error
  // ---------------------------------------------------------------------------
  logic [2*NC-1:0] beat_err;
  logic [2*NC-1:0] stage_err;  // the errors that join the beat in the stages

  always_comb begin
    chk_taken_o          = {path_taken_n, path_taken_w};
    chk_taken_o[RND]     = rnd_lo_taken || rnd_w_taken;
    chk_taken_o[NC+RND]  = rnd_hi_taken;
    // FDOT4 beats: the product and sum checks in the multiplier's slot.
    chk_taken_o[MULC]    = path_taken_w[MULC] || dtaken_w;
    chk_taken_o[NC+MULC] = path_taken_n[MULC] || dtaken_n;
    beat_err             = {path_err_n, path_err_w};
    beat_err[RND]        = rnd_lo_err_i || rnd_w_err_i;
    beat_err[NC+RND]     = rnd_hi_err_i;
    beat_err[MULC]       = path_err_w[MULC] || derr_w;
    beat_err[NC+MULC]    = path_err_n[MULC] || derr_n;
    // The FP64 rounder's error is registered a cycle after its beat's
    // result: the S6 block joins its S7 compare to the beat instead.
    stage_err            = beat_err;
    stage_err[RND]       = rnd_lo_err_i;
  end

  assign chk_err_o = beat_err;
  assign chk_inj_o = chk_inj;

  ogv_fma_res_ctl u_res_ctl (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .vld_i      ({vld_s6_i, vld_s5_i, vld_s4_i, vld_s3_i}),
      .inj_i      (inj_i),
      .inj_taken_i(chk_taken_o),
      .inj_o      (chk_inj),
      .err_i      (stage_err),
      .res_err_o  (res_err_o)
  );

endmodule
