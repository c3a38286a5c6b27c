// ogv_fma_lane_add: add, anticipate, normalize and 32-bit rounding of a lane.
// Function : S4 compound adders with two leading-zero anticipators per path
//            (FMA operands or the FDOT4 sum and addend), the normalization
//            shift and exponent, the FDOT4 exact-zero test (the raw addend
//            passes for a zero sum after an inexact alignment); the S4/S5
//            register; S5 normalizers limited at emin, result signs, the two
//            PREC 24 rounders (low and high element); the S5/S6 register with
//            the early result and the FP64 rounder's operands; the 32-bit
//            rounders' residue checks compare in S6 on operands registered
//            at the end of S5 (a flip offered is applied there), and their
//            errors are registered here.
// Latency  : S5 outputs registered at the end of S4; early_valid_o,
//            early_res_o and the S6 outputs registered at the end of S5;
//            rounder errors registered at the end of S6; the normalizer
//            outputs are combinational taps for the residue checks.
// Handshake: none: stage enables from the lane's valid bits.
module ogv_fma_lane_add (
    input logic clk,
    input logic rst_ni,
    // S4: valid, beat, adder operands (registered by the formatter and multiplier blocks)
    input logic vld_s4_i,
    input logic is_fp64_s4_i,
    input logic dot_s4_i,
    input ogv_fma_lane_pkg::path_ctl_t ctl_w_s4_i,
    input ogv_fma_lane_pkg::path_ctl_t ctl_n_s4_i,
    input logic [2*ogv_fma_lane_pkg::PW_PREC-1:0] prod_w_s4_i,
    input logic [2*ogv_fma_lane_pkg::PN_PREC-1:0] prod_n_s4_i,
    input logic [ogv_fma_lane_pkg::WF_W-1:0] add_w_s4_i,
    input logic [ogv_fma_lane_pkg::WF_N-1:0] add_n_s4_i,
    input logic sticky_w_s4_i,
    input logic sticky_n_s4_i,
    input logic [ogv_fma_lane_pkg::DRW-1:0] dr1_w_s4_i,
    input logic [ogv_fma_lane_pkg::DRW-1:0] dr2_w_s4_i,
    input logic [ogv_fma_lane_pkg::DRW-1:0] dr1_n_s4_i,
    input logic [ogv_fma_lane_pkg::DRW-1:0] dr2_n_s4_i,
    input ogv_fma_lane_pkg::dot_add_ctl_t dadd_w_s4_i,
    input ogv_fma_lane_pkg::dot_add_ctl_t dadd_n_s4_i,
    // S5 (registered): valid, beat, adder results for the residue checks
    output logic vld_s5_o,
    output logic is_fp64_s5_o,
    output logic dot_s5_o,
    output ogv_fma_lane_pkg::path_ctl_t ctl_w_s5_o,
    output ogv_fma_lane_pkg::path_ctl_t ctl_n_s5_o,
    output logic [ogv_fma_lane_pkg::WF_W-1:0] mag_w_s5_o,
    output logic [ogv_fma_lane_pkg::WF_N-1:0] mag_n_s5_o,
    output logic neg_w_s5_o,
    output logic neg_n_s5_o,
    output logic toward_w_s5_o,
    output logic toward_n_s5_o,
    output logic sticky_w_s5_o,
    output logic sticky_n_s5_o,
    output logic [1:0] nsh_w_s5_o,  // normalization shift mod 4
    output logic [1:0] nsh_n_s5_o,
    output logic nlim_w_s5_o,
    output logic nlim_n_s5_o,
    output logic dpass_w_s5_o,  // FDOT4: the raw addend is the result
    output logic dpass_n_s5_o,
    // S5 taps: normalizer outputs for the residue checks
    output logic [ogv_fma_lane_pkg::SW_W-1:0] nsig_w_o,
    output logic [ogv_fma_lane_pkg::SW_N-1:0] nsig_n_o,
    output logic [ogv_fma_lane_pkg::WF_W:0] ndrop_w_o,
    output logic [ogv_fma_lane_pkg::WF_N:0] ndrop_n_o,
    // 32-bit rounder checks: flip offered (applied in the S6 compare), error
    input logic rnd_lo_offer_i,
    input logic rnd_hi_offer_i,
    output logic rnd_lo_err_o,
    output logic rnd_hi_err_o,
    // S6 (registered): early result, the FP64 rounder's operands
    output logic early_valid_o,
    output logic [63:0] early_res_o,
    output logic vld_s6_o,
    output logic is_fp64_s6_o,
    output ogv_pkg::flags_t [1:0] early_flags_o,
    output ogv_fma_lane_pkg::rnd_w_op_t rnd_w_s6_o
);

  import ogv_pkg::*;
  import ogv_fpu_pkg::*;
  import ogv_fma_lane_pkg::*;

  localparam int unsigned SW_R = PN_PREC + 2;  // PREC 24 rounder input

  // ---------------------------------------------------------------------------
  // S4: FDOT4 exact-zero tests, adders with leading-zero anticipation
  // ---------------------------------------------------------------------------
  logic             dzero_w;
  logic             dzero_n;
  logic [ WF_W-1:0] mag_w_s4;
  logic [ WF_N-1:0] mag_n_s4;
  logic             neg_w_s4;
  logic             neg_n_s4;
  logic             toward_w_s4;
  logic             toward_n_s4;
  logic [SHW_W-1:0] lza_w_s4;
  logic [SHW_N-1:0] lza_n_s4;

  ogv_fma_dot_zero u_dot_zero_w (
      .r1_i  (dr1_w_s4_i),
      .r2_i  (dr2_w_s4_i),
      .nneg_i(dadd_w_s4_i.nneg),
      .zero_o(dzero_w)
  );

  ogv_fma_dot_zero u_dot_zero_n (
      .r1_i  (dr1_n_s4_i),
      .r2_i  (dr2_n_s4_i),
      .nneg_i(dadd_n_s4_i.nneg),
      .zero_o(dzero_n)
  );

  ogv_fma_add #(
      .PREC   (PW_PREC),
      .WF     (WF_W),
      .SHW    (SHW_W),
      .DOT_LSB(DOT_LSB_W)
  ) u_add_w (
      .prod_i    (prod_w_s4_i),
      .add_i     (add_w_s4_i),
      .sticky_i  (sticky_w_s4_i),
      .eff_sub_i (ctl_w_s4_i.eff_sub),
      .dot_i     (dot_s4_i),
      .dot_r1_i  (dr1_w_s4_i),
      .dot_r2_i  (dr2_w_s4_i),
      .dot_nneg_i(dadd_w_s4_i.nneg),
      .dot_zero_i(dzero_w),
      .mag_o     (mag_w_s4),
      .neg_o     (neg_w_s4),
      .toward_o  (toward_w_s4),
      .lza_o     (lza_w_s4)
  );

  ogv_fma_add #(
      .PREC   (PN_PREC),
      .WF     (WF_N),
      .SHW    (SHW_N),
      .DOT_LSB(DOT_LSB_N)
  ) u_add_n (
      .prod_i    (prod_n_s4_i),
      .add_i     (add_n_s4_i),
      .sticky_i  (sticky_n_s4_i),
      .eff_sub_i (ctl_n_s4_i.eff_sub),
      .dot_i     (dot_s4_i),
      .dot_r1_i  (dr1_n_s4_i),
      .dot_r2_i  (dr2_n_s4_i),
      .dot_nneg_i(dadd_n_s4_i.nneg),
      .dot_zero_i(dzero_n),
      .mag_o     (mag_n_s4),
      .neg_o     (neg_n_s4),
      .toward_o  (toward_n_s4),
      .lza_o     (lza_n_s4)
  );

  // Normalization shift and exponent, beside the adders.
  logic [SHW_W-1:0] nsh_w_s4;
  logic [SHW_N-1:0] nsh_n_s4;
  exp_t             nexp_w_s4;
  exp_t             nexp_n_s4;
  logic             nlim_w_s4;
  logic             nlim_n_s4;

  ogv_fma_norm_amt #(
      .SHW(SHW_W),
      .PAD(PAD_W)
  ) u_norm_amt_w (
      .lza_i    (lza_w_s4),
      .lim_i    (ctl_w_s4_i.norm_lim),
      .exp_i    (ctl_w_s4_i.exp_top),
      .shift_o  (nsh_w_s4),
      .exp_o    (nexp_w_s4),
      .limited_o(nlim_w_s4)
  );

  ogv_fma_norm_amt #(
      .SHW(SHW_N),
      .PAD(PAD_N)
  ) u_norm_amt_n (
      .lza_i    (lza_n_s4),
      .lim_i    (ctl_n_s4_i.norm_lim[SHW_N-1:0]),
      .exp_i    (ctl_n_s4_i.exp_top),
      .shift_o  (nsh_n_s4),
      .exp_o    (nexp_n_s4),
      .limited_o(nlim_n_s4)
  );

  // ---------------------------------------------------------------------------
  // S4/S5 register
  // ---------------------------------------------------------------------------
  logic [SHW_W-1:0] nsh_w_s5;
  logic [SHW_N-1:0] nsh_n_s5;
  exp_t             nexp_w_s5;
  exp_t             nexp_n_s5;
  logic [     31:0] craw_w_s5;
  logic [     31:0] craw_n_s5;

  always_ff @(posedge clk) begin
    if (!rst_ni) vld_s5_o <= 1'b0;
    else vld_s5_o <= vld_s4_i;
  end

  always_ff @(posedge clk) begin
    if (vld_s4_i) begin
      is_fp64_s5_o <= is_fp64_s4_i;
      dot_s5_o <= dot_s4_i;
      ctl_w_s5_o <= ctl_w_s4_i;
      ctl_n_s5_o <= ctl_n_s4_i;
      mag_w_s5_o <= mag_w_s4;
      mag_n_s5_o <= mag_n_s4;
      neg_w_s5_o <= neg_w_s4;
      neg_n_s5_o <= neg_n_s4;
      toward_w_s5_o <= toward_w_s4;
      toward_n_s5_o <= toward_n_s4;
      sticky_w_s5_o <= sticky_w_s4_i;
      sticky_n_s5_o <= sticky_n_s4_i;
      nsh_w_s5 <= nsh_w_s4;
      nsh_n_s5 <= nsh_n_s4;
      nexp_w_s5 <= nexp_w_s4;
      nexp_n_s5 <= nexp_n_s4;
      nlim_w_s5_o <= nlim_w_s4;
      nlim_n_s5_o <= nlim_n_s4;
      // FDOT4: a zero sum after an addend that the field does not hold
      // exactly (clamped, or with the sticky bit) gives the raw addend.
      dpass_w_s5_o  <= dot_s4_i && (ctl_w_s4_i.spec == SPEC_NONE) &&
          (dadd_w_s4_i.clamp || sticky_w_s4_i) && dzero_w;
      dpass_n_s5_o  <= dot_s4_i && (ctl_n_s4_i.spec == SPEC_NONE) &&
          (dadd_n_s4_i.clamp || sticky_n_s4_i) && dzero_n;
      craw_w_s5 <= dadd_w_s4_i.craw;
      craw_n_s5 <= dadd_n_s4_i.craw;
    end
  end

  assign nsh_w_s5_o = nsh_w_s5[1:0];
  assign nsh_n_s5_o = nsh_n_s5[1:0];

  // ---------------------------------------------------------------------------
  // S5: normalizers; 32-bit formats also round here (early result)
  // ---------------------------------------------------------------------------
  logic [SW_W-1:0] nsig_w;
  logic [SW_N-1:0] nsig_n;
  logic            nsticky_w;
  logic            nsticky_n;
  logic            nzero_w;
  logic            nzero_n;
  logic            sign_w_s5;
  logic            sign_n_s5;

  ogv_fma_norm #(
      .WF (WF_W),
      .SWO(SW_W)
  ) u_norm_w (
      .mag_i   (mag_w_s5_o),
      .sticky_i(sticky_w_s5_o),
      .shift_i (nsh_w_s5),
      .sig_o   (nsig_w),
      .sticky_o(nsticky_w),
      .zero_o  (nzero_w),
      .drop_o  (ndrop_w_o)
  );

  ogv_fma_norm #(
      .WF (WF_N),
      .SWO(SW_N)
  ) u_norm_n (
      .mag_i   (mag_n_s5_o),
      .sticky_i(sticky_n_s5_o),
      .shift_i (nsh_n_s5),
      .sig_o   (nsig_n),
      .sticky_o(nsticky_n),
      .zero_o  (nzero_n),
      .drop_o  (ndrop_n_o)
  );

  assign nsig_w_o = nsig_w;
  assign nsig_n_o = nsig_n;

  // Result sign: the addend's when it was the larger or the product is zero;
  // an exact zero from cancellation is +0, or -0 when rounding down.
  always_comb begin
    sign_w_s5 = (neg_w_s5_o || ctl_w_s5_o.prod_zero) ? ctl_w_s5_o.sign_add : ctl_w_s5_o.sign_prod;
    sign_n_s5 = (neg_n_s5_o || ctl_n_s5_o.prod_zero) ? ctl_n_s5_o.sign_add : ctl_n_s5_o.sign_prod;
    if (nzero_w) sign_w_s5 = (ctl_w_s5_o.rm == RM_RDN);
    if (nzero_n) sign_n_s5 = (ctl_n_s5_o.rm == RM_RDN);
  end

  // Low element: the top SW_R bits of the wide normalizer, the rest as
  // sticky; high element: the narrow normalizer's output.
  logic   [63:0] res_lo_s5;
  logic   [63:0] res_hi_s5;
  flags_t        flags_lo_s5;
  flags_t        flags_hi_s5;
  logic          sticky_lo_s5;
  logic          rnd_lo_inj;
  logic          rnd_hi_inj;
  logic          rnd_lo_mis;
  logic          rnd_hi_mis;

  assign sticky_lo_s5 = nsticky_w | (|nsig_w[SW_W-SW_R-1:0]);

  ogv_fp_round #(
      .PREC   (PN_PREC),
      .DENORM (1'b0),
      .REG_CHK(1'b1)
  ) u_round_lo (
      .clk         (clk),
      .chk_en_i    (vld_s5_o),
      .fmt_i       (ctl_w_s5_o.res_fmt),
      .rm_i        (ctl_w_s5_o.rm),
      .sign_i      (sign_w_s5),
      .exp_i       (nexp_w_s5),
      .sig_i       (nsig_w[SW_W-1-:SW_R]),
      .sticky_i    (sticky_lo_s5),
      .spec_i      (ctl_w_s5_o.spec),
      .spec_sign_i (ctl_w_s5_o.spec_sign),
      .spec_flags_i(ctl_w_s5_o.spec_flags),
      .res_o       (res_lo_s5),
      .flags_o     (flags_lo_s5),
      .res_inj_i   (rnd_lo_inj),
      .res_err_o   (rnd_lo_mis)
  );

  ogv_fp_round #(
      .PREC   (PN_PREC),
      .DENORM (1'b0),
      .REG_CHK(1'b1)
  ) u_round_hi (
      .clk         (clk),
      .chk_en_i    (vld_s5_o),
      .fmt_i       (ctl_n_s5_o.res_fmt),
      .rm_i        (ctl_n_s5_o.rm),
      .sign_i      (sign_n_s5),
      .exp_i       (nexp_n_s5),
      .sig_i       (nsig_n),
      .sticky_i    (nsticky_n),
      .spec_i      (ctl_n_s5_o.spec),
      .spec_sign_i (ctl_n_s5_o.spec_sign),
      .spec_flags_i(ctl_n_s5_o.spec_flags),
      .res_o       (res_hi_s5),
      .flags_o     (flags_hi_s5),
      .res_inj_i   (rnd_hi_inj),
      .res_err_o   (rnd_hi_mis)
  );

  // ---------------------------------------------------------------------------
  // S5/S6 register: early result and the FP64 rounder's operands
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      vld_s6_o      <= 1'b0;
      early_valid_o <= 1'b0;
    end else begin
      vld_s6_o      <= vld_s5_o;
      early_valid_o <= vld_s5_o && !is_fp64_s5_o;
    end
  end

  always_ff @(posedge clk) begin
    if (vld_s5_o) begin
      is_fp64_s6_o          <= is_fp64_s5_o;
      early_res_o[31:0]     <= dpass_w_s5_o ? craw_w_s5 : res_lo_s5[31:0];
      early_res_o[63:32]    <= dpass_n_s5_o ? craw_n_s5 : res_hi_s5[31:0];
      early_flags_o[0]      <= dpass_w_s5_o ? flags_t'('0) : flags_lo_s5;
      early_flags_o[1]      <= dpass_n_s5_o ? flags_t'('0) : flags_hi_s5;
      rnd_w_s6_o.res_fmt    <= ctl_w_s5_o.res_fmt;
      rnd_w_s6_o.rm         <= ctl_w_s5_o.rm;
      rnd_w_s6_o.spec       <= ctl_w_s5_o.spec;
      rnd_w_s6_o.spec_sign  <= ctl_w_s5_o.spec_sign;
      rnd_w_s6_o.spec_flags <= ctl_w_s5_o.spec_flags;
      rnd_w_s6_o.sig        <= nsig_w;
      rnd_w_s6_o.sticky     <= nsticky_w;
      rnd_w_s6_o.exp        <= nexp_w_s5;
      rnd_w_s6_o.sign       <= sign_w_s5;
    end
  end

  // ---------------------------------------------------------------------------
  // S6: the 32-bit rounders' checks (a 32-bit or 16-bit beat in S6, the
  // early result's valid bit) and their error registers
  // ---------------------------------------------------------------------------
  assign rnd_lo_inj = early_valid_o && rnd_lo_offer_i;
  assign rnd_hi_inj = early_valid_o && rnd_hi_offer_i;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      rnd_lo_err_o <= 1'b0;
      rnd_hi_err_o <= 1'b0;
    end else begin
      rnd_lo_err_o <= early_valid_o && rnd_lo_mis;
      rnd_hi_err_o <= early_valid_o && rnd_hi_mis;
    end
  end

endmodule
