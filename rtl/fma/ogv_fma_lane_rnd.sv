// ogv_fma_lane_rnd: S5-S6 stage group of an FMA lane (both paths).
// Function : S5 normalizers of the wide and narrow paths, result sign, the
//            two 32-bit rounders (low and high element, early result); the
//            S5/S6 register; S6 FP64 rounder and the result register (FP64
//            rounded result, or the early result for the 32-bit formats).
//            The normalizer outputs go back to the lane's residue checkers;
//            each rounder's residue mismatch is returned unregistered: the
//            32-bit rounders register their check operands at the end of S5
//            and compare them in S6 (REG_CHK 1), the FP64 rounder compares in
//            S6, its own stage (REG_CHK 0: clock unused, chk_en_i tied low).
//            pass_*_i (FDOT4 whose products sum to zero after a clamped
//            addend alignment) replaces that element's early result by the
//            raw FP32 addend, with no flags.
// Latency  : early_res_o and is_fp64_s6_o registered at the end of S5
//            (en_s5_i), res_o and flags_o at the end of S6 (en_s6_i).
// Handshake: none: stage enables from the lane's valid pipeline.
module ogv_fma_lane_rnd #(
    localparam int unsigned PW_PREC = ogv_fma_lane_pkg::PW_PREC,
    localparam int unsigned PN_PREC = ogv_fma_lane_pkg::PN_PREC,
    localparam int unsigned WF_W    = ogv_fma_lane_pkg::WF_W,
    localparam int unsigned WF_N    = ogv_fma_lane_pkg::WF_N,
    localparam int unsigned SHW_W   = ogv_fma_lane_pkg::SHW_W,
    localparam int unsigned SHW_N   = ogv_fma_lane_pkg::SHW_N,
    localparam int unsigned SW_W    = ogv_fma_lane_pkg::SW_W,     // normalizer output widths
    localparam int unsigned SW_N    = ogv_fma_lane_pkg::SW_N,
    localparam int unsigned SW_R    = PN_PREC + 2                 // PREC 24 rounder input
) (
    input  logic                           clk,
    // stage enables: S5 (lane vld[4]) and S6 (lane vld[5])
    input  logic                           en_s5_i,
    input  logic                           en_s6_i,
    // S5 inputs (S4/S5 register of the lane)
    input  logic                           is_fp64_i,
    input  logic               [ WF_W-1:0] mag_w_i,
    input  logic               [ WF_N-1:0] mag_n_i,
    input  logic                           neg_w_i,
    input  logic                           neg_n_i,
    input  logic               [SHW_W-1:0] nsh_w_i,
    input  logic               [SHW_N-1:0] nsh_n_i,
    input  ogv_fpu_pkg::exp_t              nexp_w_i,
    input  ogv_fpu_pkg::exp_t              nexp_n_i,
    input  logic                           sticky_w_i,
    input  logic                           sticky_n_i,
    // S5 path control, wide path
    input  ogv_pkg::fp_fmt_e               res_fmt_w_i,
    input  ogv_pkg::rm_e                   rm_w_i,
    input  logic                           sign_prod_w_i,
    input  logic                           sign_add_w_i,
    input  logic                           prod_zero_w_i,
    input  ogv_fpu_pkg::spec_e             spec_w_i,
    input  logic                           spec_sign_w_i,
    input  ogv_pkg::flags_t                spec_flags_w_i,
    // S5 path control, narrow path
    input  ogv_pkg::fp_fmt_e               res_fmt_n_i,
    input  ogv_pkg::rm_e                   rm_n_i,
    input  logic                           sign_prod_n_i,
    input  logic                           sign_add_n_i,
    input  logic                           prod_zero_n_i,
    input  ogv_fpu_pkg::spec_e             spec_n_i,
    input  logic                           spec_sign_n_i,
    input  ogv_pkg::flags_t                spec_flags_n_i,
    // normalizer outputs for the residue checkers (S5)
    output logic               [ SW_W-1:0] nsig_w_o,
    output logic               [ SW_N-1:0] nsig_n_o,
    output logic               [   WF_W:0] ndrop_w_o,
    output logic               [   WF_N:0] ndrop_n_o,
    // rounder residue checks: injection, unregistered mismatch, all in S6
    // (32-bit rounders: of the S5 rounding captured at the end of S5)
    input  logic                           rnd_lo_inj_i,
    input  logic                           rnd_hi_inj_i,
    input  logic                           rnd_w_inj_i,
    output logic                           rnd_lo_mis_o,
    output logic                           rnd_hi_mis_o,
    output logic                           rnd_w_mis_o,
    // S5: FDOT4 exact-zero sum of products: the element is the raw addend
    input  logic                           pass_w_i,
    input  logic                           pass_n_i,
    input  logic               [     31:0] pass_val_w_i,
    input  logic               [     31:0] pass_val_n_i,
    // S5/S6 register: format of the beat, early result
    output logic                           is_fp64_s6_o,
    output logic               [     63:0] early_res_o,
    // result register (end of S6)
    output logic               [     63:0] res_o,
    output ogv_pkg::flags_t    [      1:0] flags_o
);

  import ogv_pkg::*;
  import ogv_fpu_pkg::*;

  // ---------------------------------------------------------------------------
  // S5: normalizers; 32-bit formats also round here (early result)
  // ---------------------------------------------------------------------------
  logic [SW_W-1:0] nsig_w;
  logic [SW_N-1:0] nsig_n;
  logic            nsticky_w;
  logic            nsticky_n;
  logic            nzero_w;
  logic            nzero_n;
  logic [  WF_W:0] ndrop_w;
  logic [  WF_N:0] ndrop_n;
  logic            sign_w_s5;
  logic            sign_n_s5;

  ogv_fma_norm #(
      .WF (WF_W),
      .SWO(SW_W)
  ) u_norm_w (
      .mag_i   (mag_w_i),
      .sticky_i(sticky_w_i),
      .shift_i (nsh_w_i),
      .sig_o   (nsig_w),
      .sticky_o(nsticky_w),
      .zero_o  (nzero_w),
      .drop_o  (ndrop_w)
  );

  ogv_fma_norm #(
      .WF (WF_N),
      .SWO(SW_N)
  ) u_norm_n (
      .mag_i   (mag_n_i),
      .sticky_i(sticky_n_i),
      .shift_i (nsh_n_i),
      .sig_o   (nsig_n),
      .sticky_o(nsticky_n),
      .zero_o  (nzero_n),
      .drop_o  (ndrop_n)
  );

  // Result sign: the addend's when it was the larger or the product is zero;
  // an exact zero from cancellation is +0, or -0 when rounding down.
  always_comb begin
    sign_w_s5 = (neg_w_i || prod_zero_w_i) ? sign_add_w_i : sign_prod_w_i;
    sign_n_s5 = (neg_n_i || prod_zero_n_i) ? sign_add_n_i : sign_prod_n_i;
    if (nzero_w) sign_w_s5 = (rm_w_i == RM_RDN);
    if (nzero_n) sign_n_s5 = (rm_n_i == RM_RDN);
  end

  // Both elements: the top SW_R bits of their normalizer, the rest as sticky.
  logic   [63:0] res_lo_s5;
  logic   [63:0] res_hi_s5;
  flags_t        flags_lo_s5;
  flags_t        flags_hi_s5;
  logic          sticky_lo_s5;
  logic          sticky_hi_s5;

  assign sticky_lo_s5 = nsticky_w | (|nsig_w[SW_W-SW_R-1:0]);
  assign sticky_hi_s5 = nsticky_n;

  ogv_fp_round #(
      .PREC   (PN_PREC),
      .DENORM (1'b0),
      .REG_CHK(1'b1)
  ) u_round_lo (
      .clk         (clk),
      .chk_en_i    (en_s5_i),
      .fmt_i       (res_fmt_w_i),
      .rm_i        (rm_w_i),
      .sign_i      (sign_w_s5),
      .exp_i       (nexp_w_i),
      .sig_i       (nsig_w[SW_W-1-:SW_R]),
      .sticky_i    (sticky_lo_s5),
      .spec_i      (spec_w_i),
      .spec_sign_i (spec_sign_w_i),
      .spec_flags_i(spec_flags_w_i),
      .res_o       (res_lo_s5),
      .flags_o     (flags_lo_s5),
      .res_inj_i   (rnd_lo_inj_i),
      .res_err_o   (rnd_lo_mis_o)
  );

  ogv_fp_round #(
      .PREC   (PN_PREC),
      .DENORM (1'b0),
      .REG_CHK(1'b1)
  ) u_round_hi (
      .clk         (clk),
      .chk_en_i    (en_s5_i),
      .fmt_i       (res_fmt_n_i),
      .rm_i        (rm_n_i),
      .sign_i      (sign_n_s5),
      .exp_i       (nexp_n_i),
      .sig_i       (nsig_n),
      .sticky_i    (sticky_hi_s5),
      .spec_i      (spec_n_i),
      .spec_sign_i (spec_sign_n_i),
      .spec_flags_i(spec_flags_n_i),
      .res_o       (res_hi_s5),
      .flags_o     (flags_hi_s5),
      .res_inj_i   (rnd_hi_inj_i),
      .res_err_o   (rnd_hi_mis_o)
  );

  // S5/S6 register: early result and the FP64 rounder inputs.
  logic    [    63:0] early_res_q;
  flags_t  [     1:0] early_flags_q;
  fp_fmt_e            res_fmt_w_s6;
  rm_e                rm_w_s6;
  spec_e              spec_w_s6;
  logic               spec_sign_w_s6;
  flags_t             spec_flags_w_s6;
  logic    [SW_W-1:0] nsig_w_s6;
  logic               nsticky_w_s6;
  exp_t               nexp_w_s6;
  logic               sign_w_s6;

  always_ff @(posedge clk) begin
    if (en_s5_i) begin
      is_fp64_s6_o       <= is_fp64_i;
      early_res_q[31:0]  <= pass_w_i ? pass_val_w_i : res_lo_s5[31:0];
      early_res_q[63:32] <= pass_n_i ? pass_val_n_i : res_hi_s5[31:0];
      early_flags_q[0]   <= pass_w_i ? flags_t'('0) : flags_lo_s5;
      early_flags_q[1]   <= pass_n_i ? flags_t'('0) : flags_hi_s5;
      res_fmt_w_s6       <= res_fmt_w_i;
      rm_w_s6            <= rm_w_i;
      spec_w_s6          <= spec_w_i;
      spec_sign_w_s6     <= spec_sign_w_i;
      spec_flags_w_s6    <= spec_flags_w_i;
      nsig_w_s6          <= nsig_w;
      nsticky_w_s6       <= nsticky_w;
      nexp_w_s6          <= nexp_w_i;
      sign_w_s6          <= sign_w_s5;
    end
  end

  assign early_res_o = early_res_q;
  assign nsig_w_o    = nsig_w;
  assign nsig_n_o    = nsig_n;
  assign ndrop_w_o   = ndrop_w;
  assign ndrop_n_o   = ndrop_n;

  // ---------------------------------------------------------------------------
  // S6: FP64 rounder; 32-bit formats pass the early result
  // ---------------------------------------------------------------------------
  logic   [63:0] res_w_s6;
  flags_t        flags_w_s6;

  ogv_fp_round #(
      .PREC   (PW_PREC),
      .DENORM (1'b0),
      .REG_CHK(1'b0)
  ) u_round_w (
      .clk         (clk),
      .chk_en_i    (1'b0),
      .fmt_i       (res_fmt_w_s6),
      .rm_i        (rm_w_s6),
      .sign_i      (sign_w_s6),
      .exp_i       (nexp_w_s6),
      .sig_i       (nsig_w_s6),
      .sticky_i    (nsticky_w_s6),
      .spec_i      (spec_w_s6),
      .spec_sign_i (spec_sign_w_s6),
      .spec_flags_i(spec_flags_w_s6),
      .res_o       (res_w_s6),
      .flags_o     (flags_w_s6),
      .res_inj_i   (rnd_w_inj_i),
      .res_err_o   (rnd_w_mis_o)
  );

  always_ff @(posedge clk) begin
    if (en_s6_i) begin
      res_o   <= is_fp64_s6_o ? res_w_s6 : early_res_q;
      flags_o <= is_fp64_s6_o ? {flags_t'('0), flags_w_s6} : early_flags_q;
    end
  end


endmodule
