// ogv_fma_lane: one 64-bit lane of an FMA pipe (fused multiply-add datapath).
// Function : res = round((neg_prod ? -1 : 1) * a * b + (neg_add ? -1 : 1) * c)
//            with one rounding (the addend absent with no_add), per element:
//            one FP64 element or two 32-bit-format elements in the halves.
//            One split-mode Booth array; a wide and a narrow path, each with
//            mod-15 residue checkers on every base block; inj_i arms a
//            one-shot residue flip. Stage map: FMA lane chapter. With
//            dot_i.en each 32-bit half computes one FDOT4 (four FP8 products
//            and an FP32 addend, one rounding; FMA lane chapter, Four-way FP8
//            dot product) with the latencies of FP32.
// Latency  : out_valid_o 6 cycles after in_valid_i for every format;
//            early_valid_o (early_res_o equals the next cycle's res_o) 5
//            cycles after it for the 32-bit and 16-bit formats, never FP64;
//            res_err_o with res_o; chk_err_o one cycle after the checker's
//            compare stage (normalizer and rounders compare in S6). Valid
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

  localparam int unsigned NC = FMA_NCHK_SUB;  // checkers per sub-datapath
  localparam int unsigned RND = NC - 1;  // rounder: last checker of a sub-datapath
  localparam int unsigned MULC = 3;  // multiplier: checker of the FDOT4 products and sum

  // Per-path control carried down the pipeline.
  typedef struct packed {
    fp_fmt_e          res_fmt;
    rm_e              rm;
    logic             sign_prod;
    logic             sign_add;
    logic             eff_sub;
    logic             prod_zero;
    exp_t             exp_top;
    logic [SHW_W-1:0] norm_lim;
    spec_e            spec;
    logic             spec_sign;
    flags_t           spec_flags;
  } path_ctl_t;

  // Residue checks: injection per checker (index sub * NC + checker), the
  // rounders' unregistered mismatches (all compared in S6).
  logic [2*NC-1:0] chk_inj;
  logic [2*NC-1:0] chk_taken;
  logic            rnd_lo_inj;
  logic            rnd_hi_inj;
  logic            rnd_w_inj;
  logic            rnd_lo_mis;
  logic            rnd_hi_mis;
  logic            rnd_w_mis;

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------
  logic [     6:1] vld;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      vld <= '0;
    end else begin
      vld <= {vld[5:1], in_valid_i};
    end
  end

  // ---------------------------------------------------------------------------
  // S1: formatters and Booth recoding
  // ---------------------------------------------------------------------------
  logic                    is_fp64_s1;
  fp_fmt_e                 fmt_n_s1;
  path_ctl_t               ctl_w_s1;
  path_ctl_t               ctl_n_s1;
  logic      [PW_PREC-1:0] sig_a_w;
  logic      [PW_PREC-1:0] sig_b_w;
  logic      [PW_PREC-1:0] sig_c_w;
  logic      [PN_PREC-1:0] sig_a_n;
  logic      [PN_PREC-1:0] sig_b_n;
  logic      [PN_PREC-1:0] sig_c_n;
  logic      [  SHW_W-1:0] sh_w;
  logic      [  SHW_N-1:0] sh_n;
  logic                    far_w;
  logic                    far_n;
  logic      [        1:0] nsh_a_w;
  logic      [        1:0] nsh_b_w;
  logic      [        1:0] nsh_c_w;
  logic      [        1:0] nsh_a_n;
  logic      [        1:0] nsh_b_n;
  logic      [        1:0] nsh_c_n;
  // FMA formatter outputs (before the FDOT4 selection)
  path_ctl_t               ctl_fw_s1;
  path_ctl_t               ctl_fn_s1;
  logic      [  SHW_W-1:0] sh_fw;
  logic      [  SHW_N-1:0] sh_fn;
  logic      [  SHW_N-1:0] lim_fn;
  logic                    far_fw;
  logic                    far_fn;
  exp_t                    exp_c_w;
  exp_t                    exp_c_n;
  fp_class_t               cls_c_w;
  fp_class_t               cls_c_n;
  logic                    dot_s1;

  assign is_fp64_s1 = (op_i.fmt == FMT_FP64);
  assign dot_s1     = dot_i.en;

  // The narrow path is idle for FP64; it never sees that format.
  assign fmt_n_s1   = is_fp64_s1 ? FMT_FP32 : op_i.fmt;

  ogv_fma_format #(
      .PREC(PW_PREC)
  ) u_format_w (
      .fmt_i       (op_i.fmt),
      .widen_i     (op_i.widen),
      .rm_i        (op_i.rm),
      .neg_prod_i  (op_i.neg_prod),
      .neg_add_i   (op_i.neg_add),
      .no_add_i    (op_i.no_add),
      .a_i         (a_i),
      .b_i         (b_i),
      .c_i         (c_i),
      .sig_a_o     (sig_a_w),
      .sig_b_o     (sig_b_w),
      .sig_c_o     (sig_c_w),
      .nsh_a_o     (nsh_a_w),
      .nsh_b_o     (nsh_b_w),
      .nsh_c_o     (nsh_c_w),
      .align_sh_o  (sh_fw),
      .align_far_o (far_fw),
      .exp_top_o   (ctl_fw_s1.exp_top),
      .norm_lim_o  (ctl_fw_s1.norm_lim),
      .sign_prod_o (ctl_fw_s1.sign_prod),
      .sign_add_o  (ctl_fw_s1.sign_add),
      .eff_sub_o   (ctl_fw_s1.eff_sub),
      .prod_zero_o (ctl_fw_s1.prod_zero),
      .res_fmt_o   (ctl_fw_s1.res_fmt),
      .spec_o      (ctl_fw_s1.spec),
      .spec_sign_o (ctl_fw_s1.spec_sign),
      .spec_flags_o(ctl_fw_s1.spec_flags),
      .exp_c_o     (exp_c_w),
      .cls_c_o     (cls_c_w)
  );

  ogv_fma_format #(
      .PREC(PN_PREC),
      .WF  (WF_N)
  ) u_format_n (
      .fmt_i       (fmt_n_s1),
      .widen_i     (op_i.widen),
      .rm_i        (op_i.rm),
      .neg_prod_i  (op_i.neg_prod),
      .neg_add_i   (op_i.neg_add),
      .no_add_i    (op_i.no_add),
      .a_i         ({32'b0, a_i[63:32]}),
      .b_i         ({32'b0, b_i[63:32]}),
      .c_i         ({32'b0, c_i[63:32]}),
      .sig_a_o     (sig_a_n),
      .sig_b_o     (sig_b_n),
      .sig_c_o     (sig_c_n),
      .nsh_a_o     (nsh_a_n),
      .nsh_b_o     (nsh_b_n),
      .nsh_c_o     (nsh_c_n),
      .align_sh_o  (sh_fn),
      .align_far_o (far_fn),
      .exp_top_o   (ctl_fn_s1.exp_top),
      .norm_lim_o  (lim_fn),
      .sign_prod_o (ctl_fn_s1.sign_prod),
      .sign_add_o  (ctl_fn_s1.sign_add),
      .eff_sub_o   (ctl_fn_s1.eff_sub),
      .prod_zero_o (ctl_fn_s1.prod_zero),
      .res_fmt_o   (ctl_fn_s1.res_fmt),
      .spec_o      (ctl_fn_s1.spec),
      .spec_sign_o (ctl_fn_s1.spec_sign),
      .spec_flags_o(ctl_fn_s1.spec_flags),
      .exp_c_o     (exp_c_n),
      .cls_c_o     (cls_c_n)
  );

  assign ctl_fw_s1.rm       = op_i.rm;
  assign ctl_fn_s1.rm       = op_i.rm;
  assign ctl_fn_s1.norm_lim = SHW_W'(lim_fn);

  // FDOT4 blocks of each 32-bit half (ogv_fma_dot_path, instantiated with
  // the residue checks below): their S1 control replaces the FMA formatter's
  // for FDOT4 beats (the FMA formatter decodes the addend as FP32).
  logic      [      23:0] dmc_w;
  logic      [      23:0] dmc_n;
  logic      [      23:0] dmp_w;
  logic      [      23:0] dmp_n;
  logic      [ SHW_W-1:0] dsh_w;
  logic      [ SHW_W-1:0] dsh_n;
  logic                   dfar_w;
  logic                   dfar_n;
  path_ctl_t              ctl_dw_s1;
  path_ctl_t              ctl_dn_s1;
  logic      [   DRW-1:0] dr1_w_s4;
  logic      [   DRW-1:0] dr2_w_s4;
  logic      [   DRW-1:0] dr1_n_s4;
  logic      [   DRW-1:0] dr2_n_s4;
  logic      [       2:0] dnneg_w_s4;
  logic      [       2:0] dnneg_n_s4;
  logic                   dzero_w_s4;
  logic                   dzero_n_s4;
  logic                   dpass_w_s5;
  logic                   dpass_n_s5;
  logic      [      31:0] dcraw_w_s5;
  logic      [      31:0] dcraw_n_s5;
  res_t                   dpred_a_w;
  res_t                   dpred_b_w;
  res_t                   dpred_a_n;
  res_t                   dpred_b_n;
  res_t                   dx_res_w;
  res_t                   dx_res_n;
  logic                   dtaken_w;
  logic                   dtaken_n;
  logic                   derr_w;
  logic                   derr_n;
  logic      [PROD_W-1:0] mul_rows_s3[2];

  // FDOT4 path control: FP32 result; the sum carries its own sign, so the
  // result sign is the adder's (sign_prod 0, sign_add 1, no zero product).
  assign ctl_dw_s1.res_fmt   = FMT_FP32;
  assign ctl_dn_s1.res_fmt   = FMT_FP32;
  assign ctl_dw_s1.rm        = op_i.rm;
  assign ctl_dn_s1.rm        = op_i.rm;
  assign ctl_dw_s1.sign_prod = 1'b0;
  assign ctl_dn_s1.sign_prod = 1'b0;
  assign ctl_dw_s1.sign_add  = 1'b1;
  assign ctl_dn_s1.sign_add  = 1'b1;
  assign ctl_dw_s1.prod_zero = 1'b0;
  assign ctl_dn_s1.prod_zero = 1'b0;

  assign ctl_w_s1            = dot_s1 ? ctl_dw_s1 : ctl_fw_s1;
  assign ctl_n_s1            = dot_s1 ? ctl_dn_s1 : ctl_fn_s1;
  assign sh_w                = dot_s1 ? dsh_w : sh_fw;
  assign sh_n                = dot_s1 ? dsh_n : sh_fn;
  assign far_w               = dot_s1 ? dfar_w : far_fw;
  assign far_n               = dot_s1 ? dfar_n : far_fn;

  // Multiplier operand fields: FP64 right-aligned; split mode low element in
  // [23:0] and high element from bit 32 (the 32-bit significand sits in the
  // top 24 bits of the wide path's 53-bit significand).
  logic [MC_W-1:0] mcand_s1;
  logic [MP_W-1:0] mplier_s1;
  logic [NDIG-1:0] bneg_s1;
  logic [NDIG-1:0] bone_s1;
  logic [NDIG-1:0] btwo_s1;

  always_comb begin
    if (is_fp64_s1) begin
      mcand_s1  = MC_W'(sig_a_w);
      mplier_s1 = MP_W'(sig_b_w);
    end else if (dot_s1) begin
      mcand_s1  = {dmc_n, 8'b0, dmc_w};
      mplier_s1 = {2'b0, dmp_n, 8'b0, dmp_w};
    end else begin
      mcand_s1  = {sig_a_n, 8'b0, sig_a_w[PW_PREC-1-:PN_PREC]};
      mplier_s1 = {2'b0, sig_b_n, 8'b0, sig_b_w[PW_PREC-1-:PN_PREC]};
    end
  end

  ogv_fma_booth_enc #(
      .NDIG(NDIG)
  ) u_booth (
      .mplier_i(mplier_s1),
      .neg_o   (bneg_s1),
      .one_o   (bone_s1),
      .two_o   (btwo_s1)
  );

  // S1/S2 register.
  logic                    is_fp64_s2;
  path_ctl_t               ctl_w_s2;
  path_ctl_t               ctl_n_s2;
  logic      [   MC_W-1:0] mcand_s2;
  logic      [   NDIG-1:0] bneg_s2;
  logic      [   NDIG-1:0] bone_s2;
  logic      [   NDIG-1:0] btwo_s2;
  logic      [PW_PREC-1:0] sig_c_w_s2;
  logic      [PN_PREC-1:0] sig_c_n_s2;
  logic      [  SHW_W-1:0] sh_w_s2;
  logic      [  SHW_N-1:0] sh_n_s2;
  logic                    far_w_s2;
  logic                    far_n_s2;

  logic                    dot_s2;

  always_ff @(posedge clk) begin
    if (in_valid_i) begin
      dot_s2     <= dot_s1;
      is_fp64_s2 <= is_fp64_s1;
      ctl_w_s2   <= ctl_w_s1;
      ctl_n_s2   <= ctl_n_s1;
      mcand_s2   <= mcand_s1;
      bneg_s2    <= bneg_s1;
      bone_s2    <= bone_s1;
      btwo_s2    <= btwo_s1;
      sig_c_w_s2 <= sig_c_w;
      sig_c_n_s2 <= sig_c_n;
      sh_w_s2    <= sh_w;
      sh_n_s2    <= sh_n;
      far_w_s2   <= far_w;
      far_n_s2   <= far_n;
    end
  end

  // ---------------------------------------------------------------------------
  // S2-S3: multiplier and aligners (internal S2/S3 registers)
  // ---------------------------------------------------------------------------
  logic [      PROD_W-1:0] prod_s3;
  logic [        WF_W-1:0] add_w_s3;
  logic [        WF_N-1:0] add_n_s3;
  logic                    sticky_w_s3;
  logic                    sticky_n_s3;
  // aligner residue-check taps
  logic [WF_W+PW_PREC-1:0] coarse_w_s3;
  logic [WF_N+PN_PREC-1:0] coarse_n_s3;
  logic [     PW_PREC-1:0] ext_w_s3;
  logic [     PN_PREC-1:0] ext_n_s3;
  logic [             1:0] fine_sh_w_s3;
  logic [             1:0] fine_sh_n_s3;
  logic                    far_w_s3;
  logic                    far_n_s3;

  ogv_fma_mul #(
      .NDIG(NDIG),
      .MC_W(MC_W)
  ) u_mul (
      .clk    (clk),
      .en_i   (vld[1]),
      .mcand_i(mcand_s2),
      .neg_i  (bneg_s2),
      .one_i  (bone_s2),
      .two_i  (btwo_s2),
      .split_i(!is_fp64_s2),
      .dot_i  (dot_s2),
      .prod_o (prod_s3),
      .rows_o (mul_rows_s3)
  );

  ogv_fma_align #(
      .PREC(PW_PREC),
      .WF  (WF_W),
      .SHW (SHW_W)
  ) u_align_w (
      .clk      (clk),
      .en_i     (vld[1]),
      .sig_c_i  (sig_c_w_s2),
      .sh_i     (sh_w_s2),
      .far_i    (far_w_s2),
      .add_o    (add_w_s3),
      .sticky_o (sticky_w_s3),
      .coarse_o (coarse_w_s3),
      .ext_o    (ext_w_s3),
      .fine_sh_o(fine_sh_w_s3),
      .far_o    (far_w_s3)
  );

  ogv_fma_align #(
      .PREC(PN_PREC),
      .WF  (WF_N),
      .SHW (SHW_N)
  ) u_align_n (
      .clk      (clk),
      .en_i     (vld[1]),
      .sig_c_i  (sig_c_n_s2),
      .sh_i     (sh_n_s2),
      .far_i    (far_n_s2),
      .add_o    (add_n_s3),
      .sticky_o (sticky_n_s3),
      .coarse_o (coarse_n_s3),
      .ext_o    (ext_n_s3),
      .fine_sh_o(fine_sh_n_s3),
      .far_o    (far_n_s3)
  );

  // Control registers at the S2/S3 boundary, beside the multiplier's.
  logic      is_fp64_s3;
  path_ctl_t ctl_w_s3;
  path_ctl_t ctl_n_s3;

  logic      dot_s3;

  always_ff @(posedge clk) begin
    if (vld[1]) begin
      is_fp64_s3 <= is_fp64_s2;
      ctl_w_s3   <= ctl_w_s2;
      ctl_n_s3   <= ctl_n_s2;
      dot_s3     <= dot_s2;
    end
  end

  // Product per path: FP64 in [105:0]; the low 32-bit product moves to the
  // top of the wide path's 106-bit product field; the high product is the
  // narrow path's 48-bit product.
  logic [2*PW_PREC-1:0] prod_w_s3;
  logic [2*PN_PREC-1:0] prod_n_s3;

  assign prod_w_s3 = is_fp64_s3 ? prod_s3[2*PW_PREC-1:0] :
      {prod_s3[2*PN_PREC-1:0], {(2 * SPLIT_ALIGN) {1'b0}}};
  assign prod_n_s3 = prod_s3[64+:2*PN_PREC];

  // S3/S4 register.
  logic                      is_fp64_s4;
  path_ctl_t                 ctl_w_s4;
  path_ctl_t                 ctl_n_s4;
  logic      [2*PW_PREC-1:0] prod_w_s4;
  logic      [2*PN_PREC-1:0] prod_n_s4;
  logic      [     WF_W-1:0] add_w_s4;
  logic      [     WF_N-1:0] add_n_s4;
  logic                      sticky_w_s4;
  logic                      sticky_n_s4;

  logic                      dot_s4;

  always_ff @(posedge clk) begin
    if (vld[2]) begin
      dot_s4      <= dot_s3;
      is_fp64_s4  <= is_fp64_s3;
      ctl_w_s4    <= ctl_w_s3;
      ctl_n_s4    <= ctl_n_s3;
      prod_w_s4   <= prod_w_s3;
      prod_n_s4   <= prod_n_s3;
      add_w_s4    <= add_w_s3;
      add_n_s4    <= add_n_s3;
      sticky_w_s4 <= sticky_w_s3;
      sticky_n_s4 <= sticky_n_s3;
    end
  end

  // ---------------------------------------------------------------------------
  // S4: adders with leading-zero anticipation
  // ---------------------------------------------------------------------------
  logic [ WF_W-1:0] mag_w_s4;
  logic [ WF_N-1:0] mag_n_s4;
  logic             neg_w_s4;
  logic             neg_n_s4;
  logic             toward_w_s4;
  logic             toward_n_s4;
  logic [SHW_W-1:0] lza_w_s4;
  logic [SHW_N-1:0] lza_n_s4;

  ogv_fma_add #(
      .PREC   (PW_PREC),
      .WF     (WF_W),
      .SHW    (SHW_W),
      .DOT_LSB(DOT_LSB_W)
  ) u_add_w (
      .prod_i    (prod_w_s4),
      .add_i     (add_w_s4),
      .sticky_i  (sticky_w_s4),
      .eff_sub_i (ctl_w_s4.eff_sub),
      .dot_i     (dot_s4),
      .dot_r1_i  (dr1_w_s4),
      .dot_r2_i  (dr2_w_s4),
      .dot_nneg_i(dnneg_w_s4),
      .dot_zero_i(dzero_w_s4),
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
      .prod_i    (prod_n_s4),
      .add_i     (add_n_s4),
      .sticky_i  (sticky_n_s4),
      .eff_sub_i (ctl_n_s4.eff_sub),
      .dot_i     (dot_s4),
      .dot_r1_i  (dr1_n_s4),
      .dot_r2_i  (dr2_n_s4),
      .dot_nneg_i(dnneg_n_s4),
      .dot_zero_i(dzero_n_s4),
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
      .lim_i    (ctl_w_s4.norm_lim),
      .exp_i    (ctl_w_s4.exp_top),
      .shift_o  (nsh_w_s4),
      .exp_o    (nexp_w_s4),
      .limited_o(nlim_w_s4)
  );

  ogv_fma_norm_amt #(
      .SHW(SHW_N),
      .PAD(PAD_N)
  ) u_norm_amt_n (
      .lza_i    (lza_n_s4),
      .lim_i    (ctl_n_s4.norm_lim[SHW_N-1:0]),
      .exp_i    (ctl_n_s4.exp_top),
      .shift_o  (nsh_n_s4),
      .exp_o    (nexp_n_s4),
      .limited_o(nlim_n_s4)
  );

  // S4/S5 register.
  logic                  is_fp64_s5;
  path_ctl_t             ctl_w_s5;
  path_ctl_t             ctl_n_s5;
  logic      [ WF_W-1:0] mag_w_s5;
  logic      [ WF_N-1:0] mag_n_s5;
  logic                  neg_w_s5;
  logic                  neg_n_s5;
  logic                  toward_w_s5;
  logic                  toward_n_s5;
  logic      [SHW_W-1:0] nsh_w_s5;
  logic      [SHW_N-1:0] nsh_n_s5;
  exp_t                  nexp_w;
  exp_t                  nexp_n;
  logic                  sticky_w_s5;
  logic                  sticky_n_s5;
  logic                  nlim_w_s5;
  logic                  nlim_n_s5;

  logic                  dot_s5;

  always_ff @(posedge clk) begin
    if (vld[3]) begin
      dot_s5      <= dot_s4;
      nlim_w_s5   <= nlim_w_s4;
      nlim_n_s5   <= nlim_n_s4;
      is_fp64_s5  <= is_fp64_s4;
      ctl_w_s5    <= ctl_w_s4;
      ctl_n_s5    <= ctl_n_s4;
      mag_w_s5    <= mag_w_s4;
      mag_n_s5    <= mag_n_s4;
      neg_w_s5    <= neg_w_s4;
      neg_n_s5    <= neg_n_s4;
      toward_w_s5 <= toward_w_s4;
      toward_n_s5 <= toward_n_s4;
      nsh_w_s5    <= nsh_w_s4;
      nsh_n_s5    <= nsh_n_s4;
      nexp_w      <= nexp_w_s4;
      nexp_n      <= nexp_n_s4;
      sticky_w_s5 <= sticky_w_s4;
      sticky_n_s5 <= sticky_n_s4;
    end
  end

  // ---------------------------------------------------------------------------
  // S5-S6: normalizers, rounders, early result and result register
  // ---------------------------------------------------------------------------
  logic [SW_W-1:0] nsig_w;
  logic [SW_N-1:0] nsig_n;
  logic [  WF_W:0] ndrop_w;
  logic [  WF_N:0] ndrop_n;
  logic            is_fp64_s6;

  ogv_fma_lane_rnd u_rnd (
      .clk           (clk),
      .en_s5_i       (vld[4]),
      .en_s6_i       (vld[5]),
      .is_fp64_i     (is_fp64_s5),
      .mag_w_i       (mag_w_s5),
      .mag_n_i       (mag_n_s5),
      .neg_w_i       (neg_w_s5),
      .neg_n_i       (neg_n_s5),
      .nsh_w_i       (nsh_w_s5),
      .nsh_n_i       (nsh_n_s5),
      .nexp_w_i      (nexp_w),
      .nexp_n_i      (nexp_n),
      .sticky_w_i    (sticky_w_s5),
      .sticky_n_i    (sticky_n_s5),
      .res_fmt_w_i   (ctl_w_s5.res_fmt),
      .rm_w_i        (ctl_w_s5.rm),
      .sign_prod_w_i (ctl_w_s5.sign_prod),
      .sign_add_w_i  (ctl_w_s5.sign_add),
      .prod_zero_w_i (ctl_w_s5.prod_zero),
      .spec_w_i      (ctl_w_s5.spec),
      .spec_sign_w_i (ctl_w_s5.spec_sign),
      .spec_flags_w_i(ctl_w_s5.spec_flags),
      .res_fmt_n_i   (ctl_n_s5.res_fmt),
      .rm_n_i        (ctl_n_s5.rm),
      .sign_prod_n_i (ctl_n_s5.sign_prod),
      .sign_add_n_i  (ctl_n_s5.sign_add),
      .prod_zero_n_i (ctl_n_s5.prod_zero),
      .spec_n_i      (ctl_n_s5.spec),
      .spec_sign_n_i (ctl_n_s5.spec_sign),
      .spec_flags_n_i(ctl_n_s5.spec_flags),
      .nsig_w_o      (nsig_w),
      .nsig_n_o      (nsig_n),
      .ndrop_w_o     (ndrop_w),
      .ndrop_n_o     (ndrop_n),
      .rnd_lo_inj_i  (rnd_lo_inj),
      .rnd_hi_inj_i  (rnd_hi_inj),
      .rnd_w_inj_i   (rnd_w_inj),
      .rnd_lo_mis_o  (rnd_lo_mis),
      .rnd_hi_mis_o  (rnd_hi_mis),
      .rnd_w_mis_o   (rnd_w_mis),
      .pass_w_i      (dpass_w_s5),
      .pass_n_i      (dpass_n_s5),
      .pass_val_w_i  (dcraw_w_s5),
      .pass_val_n_i  (dcraw_n_s5),
      .is_fp64_s6_o  (is_fp64_s6),
      .early_res_o   (early_res_o),
      .res_o         (res_o),
      .flags_o       (flags_o)
  );

  assign early_valid_o = vld[5] && !is_fp64_s6;
  assign out_valid_o   = vld[6];

  // ---------------------------------------------------------------------------
  // Residue checks: multiplier operand residues (S2), one checker set per
  // path, the rounders' checkers, injection and the beat error
  // ---------------------------------------------------------------------------
  ogv_fpu_pkg::res_t            mcand_res_w;
  ogv_fpu_pkg::res_t            mcand_res_n;
  ogv_fpu_pkg::res_t            mplier_res_w;
  ogv_fpu_pkg::res_t            mplier_res_n;
  logic              [     5:1] split_stg;
  logic              [     5:1] en_w;
  logic              [     5:1] en_n;
  logic              [  NC-1:0] path_err_w;
  logic              [  NC-1:0] path_err_n;
  logic              [  NC-1:0] path_taken_w;
  logic              [  NC-1:0] path_taken_n;
  logic                         rnd_lo_err_q;
  logic                         rnd_hi_err_q;
  logic                         rnd_w_err_q;
  logic              [2*NC-1:0] beat_err;
  logic              [     5:1] dot_stg;

  ogv_fma_res_mulop #(
      .NDIG(NDIG),
      .MC_W(MC_W)
  ) u_res_mulop (
      .mcand_i   (mcand_s2),
      .neg_i     (bneg_s2),
      .one_i     (bone_s2),
      .two_i     (btwo_s2),
      .split_i   (!is_fp64_s2),
      .mcand_w_o (mcand_res_w),
      .mcand_n_o (mcand_res_n),
      .mplier_w_o(mplier_res_w),
      .mplier_n_o(mplier_res_n)
  );

  // The narrow path is idle (not checked) for FP64.
  assign split_stg = {!is_fp64_s5, !is_fp64_s4, !is_fp64_s3, !is_fp64_s2, !is_fp64_s1};
  assign en_w      = {vld[4:1], in_valid_i};
  assign en_n      = en_w & split_stg;
  assign dot_stg   = {dot_s5, dot_s4, dot_s3, dot_s2, dot_s1};

  // FDOT4 blocks of the two halves: formatter (its S1 outputs are used
  // above), control to S5, products and exact sum, zero test and pass,
  // residue checks.
  ogv_fma_dot_path #(
      .HALF   (0),
      .NDIG   (NDIG),
      .MC_W   (MC_W),
      .PROD_W (PROD_W),
      .WF     (WF_W),
      .PAD    (PAD_W),
      .CLAMP  (1'b1),
      .DOT_LSB(DOT_LSB_W)
  ) u_dot_w (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .ld_i         ({vld[3:1], in_valid_i}),
      .res_en_i     (en_w[4:2] & dot_stg[4:2]),
      .dot_i        (dot_i),
      .rm_i         (op_i.rm),
      .a_i          (a_i[31:0]),
      .b_i          (b_i[31:0]),
      .c_i          (c_i[31:0]),
      .sign_c_i     (ctl_fw_s1.sign_add),
      .exp_c_i      (exp_c_w),
      .cls_c_i      (cls_c_w),
      .mcand_o      (dmc_w),
      .mplier_o     (dmp_w),
      .align_sh_o   (dsh_w),
      .align_far_o  (dfar_w),
      .exp_top_o    (ctl_dw_s1.exp_top),
      .norm_lim_o   (ctl_dw_s1.norm_lim),
      .eff_sub_o    (ctl_dw_s1.eff_sub),
      .spec_o       (ctl_dw_s1.spec),
      .spec_sign_o  (ctl_dw_s1.spec_sign),
      .spec_flags_o (ctl_dw_s1.spec_flags),
      .pred_a_o     (dpred_a_w),
      .pred_b_o     (dpred_b_w),
      .mcand_s2_i   (mcand_s2),
      .bneg_s2_i    (bneg_s2),
      .bone_s2_i    (bone_s2),
      .btwo_s2_i    (btwo_s2),
      .rows_s3_i    (mul_rows_s3),
      .r1_s4_o      (dr1_w_s4),
      .r2_s4_o      (dr2_w_s4),
      .nneg_s4_o    (dnneg_w_s4),
      .zero_s4_o    (dzero_w_s4),
      .dot_s4_i     (dot_s4),
      .spec_s4_i    (ctl_w_s4.spec),
      .sticky_s4_i  (sticky_w_s4),
      .eff_sub_s4_i (ctl_w_s4.eff_sub),
      .pass_s5_o    (dpass_w_s5),
      .pass_val_s5_o(dcraw_w_s5),
      .x_res_s5_o   (dx_res_w),
      .inj_i        (chk_inj[MULC]),
      .inj_taken_o  (dtaken_w),
      .err_o        (derr_w)
  );

  ogv_fma_dot_path #(
      .HALF   (1),
      .NDIG   (NDIG),
      .MC_W   (MC_W),
      .PROD_W (PROD_W),
      .WF     (WF_N),
      .PAD    (PAD_N),
      .CLAMP  (1'b0),
      .DOT_LSB(DOT_LSB_N)
  ) u_dot_n (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .ld_i         ({vld[3:1], in_valid_i}),
      .res_en_i     (en_n[4:2] & dot_stg[4:2]),
      .dot_i        (dot_i),
      .rm_i         (op_i.rm),
      .a_i          (a_i[63:32]),
      .b_i          (b_i[63:32]),
      .c_i          (c_i[63:32]),
      .sign_c_i     (ctl_fn_s1.sign_add),
      .exp_c_i      (exp_c_n),
      .cls_c_i      (cls_c_n),
      .mcand_o      (dmc_n),
      .mplier_o     (dmp_n),
      .align_sh_o   (dsh_n),
      .align_far_o  (dfar_n),
      .exp_top_o    (ctl_dn_s1.exp_top),
      .norm_lim_o   (ctl_dn_s1.norm_lim),
      .eff_sub_o    (ctl_dn_s1.eff_sub),
      .spec_o       (ctl_dn_s1.spec),
      .spec_sign_o  (ctl_dn_s1.spec_sign),
      .spec_flags_o (ctl_dn_s1.spec_flags),
      .pred_a_o     (dpred_a_n),
      .pred_b_o     (dpred_b_n),
      .mcand_s2_i   (mcand_s2),
      .bneg_s2_i    (bneg_s2),
      .bone_s2_i    (bone_s2),
      .btwo_s2_i    (btwo_s2),
      .rows_s3_i    (mul_rows_s3),
      .r1_s4_o      (dr1_n_s4),
      .r2_s4_o      (dr2_n_s4),
      .nneg_s4_o    (dnneg_n_s4),
      .zero_s4_o    (dzero_n_s4),
      .dot_s4_i     (dot_s4),
      .spec_s4_i    (ctl_n_s4.spec),
      .sticky_s4_i  (sticky_n_s4),
      .eff_sub_s4_i (ctl_n_s4.eff_sub),
      .pass_s5_o    (dpass_n_s5),
      .pass_val_s5_o(dcraw_n_s5),
      .x_res_s5_o   (dx_res_n),
      .inj_i        (chk_inj[NC+MULC]),
      .inj_taken_o  (dtaken_n),
      .err_o        (derr_n)
  );

  ogv_fma_res_path #(
      .PREC(PW_PREC)
  ) u_res_w (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .en_i        (en_w),
      .split_i     (split_stg),
      .dot_i       (dot_stg),
      .dot_pred_a_i(dpred_a_w),
      .dot_pred_b_i(dpred_b_w),
      .dot_x_res_i (dx_res_w),
      .fmt_i       (op_i.fmt),
      .cfmt_i      (ctl_w_s1.res_fmt),
      .no_add_i    (op_i.no_add),
      .a_i         (a_i),
      .b_i         (b_i),
      .c_i         (c_i),
      .nsh_a_i     (nsh_a_w),
      .nsh_b_i     (nsh_b_w),
      .nsh_c_i     (nsh_c_w),
      .mcand_res_i (mcand_res_w),
      .mplier_res_i(mplier_res_w),
      .sig_c_i     (sig_c_w_s2),
      .coarse_i    (coarse_w_s3),
      .ext_i       (ext_w_s3),
      .fine_sh_i   (fine_sh_w_s3),
      .far_i       (far_w_s3),
      .prod_i      (prod_w_s4),
      .add_i       (add_w_s4),
      .mag_i       (mag_w_s5),
      .neg_i       (neg_w_s5),
      .sticky_i    (sticky_w_s5),
      .eff_sub_i   (ctl_w_s5.eff_sub),
      .toward_i    (toward_w_s5),
      .numeric_i   (ctl_w_s5.spec == SPEC_NONE),
      .nsh_i       (nsh_w_s5[1:0]),
      .limited_i   (nlim_w_s5),
      .nsig_i      (nsig_w),
      .drop_i      (ndrop_w),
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
      .fmt_i       (fmt_n_s1),
      .cfmt_i      (ctl_n_s1.res_fmt),
      .no_add_i    (op_i.no_add),
      .a_i         ({32'b0, a_i[63:32]}),
      .b_i         ({32'b0, b_i[63:32]}),
      .c_i         ({32'b0, c_i[63:32]}),
      .nsh_a_i     (nsh_a_n),
      .nsh_b_i     (nsh_b_n),
      .nsh_c_i     (nsh_c_n),
      .mcand_res_i (mcand_res_n),
      .mplier_res_i(mplier_res_n),
      .sig_c_i     (sig_c_n_s2),
      .coarse_i    (coarse_n_s3),
      .ext_i       (ext_n_s3),
      .fine_sh_i   (fine_sh_n_s3),
      .far_i       (far_n_s3),
      .prod_i      (prod_n_s4),
      .add_i       (add_n_s4),
      .mag_i       (mag_n_s5),
      .neg_i       (neg_n_s5),
      .sticky_i    (sticky_n_s5),
      .eff_sub_i   (ctl_n_s5.eff_sub),
      .toward_i    (toward_n_s5),
      .numeric_i   (ctl_n_s5.spec == SPEC_NONE),
      .nsh_i       (nsh_n_s5[1:0]),
      .limited_i   (nlim_n_s5),
      .nsig_i      (nsig_n),
      .drop_i      (ndrop_n),
      .inj_i       (chk_inj[2*NC-1:NC]),
      .inj_taken_o (path_taken_n),
      .err_o       (path_err_n)
  );

  // Rounders: every check compares in S6, the 32-bit ones on the operands of
  // their S5 rounding registered at the end of S5 (a 32-bit or 16-bit beat in
  // S6), the FP64 one on its own S6 rounding (an FP64 beat in S6); exactly
  // one of the wide path's two rounders is checked in a cycle, and its
  // injection goes to that one.
  logic rnd_lo_en;
  logic rnd_hi_en;
  logic rnd_w_en;

  assign rnd_lo_en  = vld[5] && !is_fp64_s6;
  assign rnd_hi_en  = vld[5] && !is_fp64_s6;
  assign rnd_w_en   = vld[5] && is_fp64_s6;
  assign rnd_lo_inj = rnd_lo_en && chk_inj[RND];
  assign rnd_hi_inj = rnd_hi_en && chk_inj[NC+RND];
  assign rnd_w_inj  = rnd_w_en && chk_inj[RND];

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      rnd_lo_err_q <= 1'b0;
      rnd_hi_err_q <= 1'b0;
      rnd_w_err_q  <= 1'b0;
    end else begin
      rnd_lo_err_q <= rnd_lo_en && rnd_lo_mis;
      rnd_hi_err_q <= rnd_hi_en && rnd_hi_mis;
      rnd_w_err_q  <= rnd_w_en && rnd_w_mis;
    end
  end

  always_comb begin
    chk_taken          = {path_taken_n, path_taken_w};
    chk_taken[RND]     = rnd_lo_inj || rnd_w_inj;
    chk_taken[NC+RND]  = rnd_hi_inj;
    // FDOT4 beats: the product and sum checks in the multiplier's slot.
    chk_taken[MULC]    = path_taken_w[MULC] || dtaken_w;
    chk_taken[NC+MULC] = path_taken_n[MULC] || dtaken_n;
    beat_err           = {path_err_n, path_err_w};
    beat_err[RND]      = rnd_lo_err_q || rnd_w_err_q;
    beat_err[NC+RND]   = rnd_hi_err_q;
    beat_err[MULC]     = path_err_w[MULC] || derr_w;
    beat_err[NC+MULC]  = path_err_n[MULC] || derr_n;
    chk_err_o          = beat_err;
  end

  ogv_fma_res_ctl u_res_ctl (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .vld_i      (vld[5:2]),
      .inj_i      (inj_i),
      .inj_taken_i(chk_taken),
      .inj_o      (chk_inj),
      .err_i      (beat_err),
      .res_err_o  (res_err_o)
  );

endmodule
