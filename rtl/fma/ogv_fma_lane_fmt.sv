// ogv_fma_lane_fmt: operand formatting and addend alignment of an FMA lane.
// Function : S1 FMA formatters of the wide and narrow paths, the FDOT4
//            formatters of both halves (their control replaces the FMA
//            formatters' for an FDOT4 beat), the multiplier operand fields and
//            Booth recoding; the S1/S2 register; the two-stage aligners of both
//            paths (S2 coarse, S3 fine, internal S2/S3 register) and the S3/S4
//            register of the aligned addends, sticky bits and path control.
//            S1 outputs for the residue checks and the bound FDOT4 checker are
//            combinational taps (FMA lane chapter, Stage blocks).
// Latency  : multiplier operands and valid at S2 (registered at the end of
//            S1); FDOT4 sum control at S3; aligned addends, control and valid
//            at S4 (registered at the end of S3). Valid bits are reset, data
//            registers load with their stage's valid bit.
// Handshake: none: one beat per cycle, never stalls.
module ogv_fma_lane_fmt (
    input logic clk,
    input logic rst_ni,
    // S1 beat (operands registered by the pipe's operand stage)
    input logic in_valid_i,
    input ogv_pkg::fma_op_t op_i,
    input ogv_pkg::fma_dot_t dot_i,
    input logic [63:0] a_i,
    input logic [63:0] b_i,
    input logic [63:0] c_i,
    // S1 taps: residue predictions and the bound FDOT4 checker
    output logic is_fp64_s1_o,
    output ogv_pkg::fp_fmt_e fmt_n_s1_o,
    output ogv_pkg::fp_fmt_e cfmt_w_s1_o,
    output ogv_pkg::fp_fmt_e cfmt_n_s1_o,
    output logic [5:0] nsh_w_s1_o,  // {c, b, a} subnormal shifts mod 4, wide path
    output logic [5:0] nsh_n_s1_o,
    output logic [ogv_fma_lane_pkg::SHW_W-1:0] dsh_w_o,  // FDOT4 addend shift
    output logic [ogv_fma_lane_pkg::SHW_N-1:0] dsh_n_o,
    output logic dfar_w_o,
    output logic dfar_n_o,
    // S2: multiplier operands (registered)
    output logic vld_s2_o,
    output logic is_fp64_s2_o,
    output logic dot_s2_o,
    output logic [ogv_fma_lane_pkg::MC_W-1:0] mcand_s2_o,
    output logic [ogv_fma_lane_pkg::NDIG-1:0] bneg_s2_o,
    output logic [ogv_fma_lane_pkg::NDIG-1:0] bone_s2_o,
    output logic [ogv_fma_lane_pkg::NDIG-1:0] btwo_s2_o,
    output logic [ogv_fma_lane_pkg::PW_PREC-1:0] sig_c_w_s2_o,
    output logic [ogv_fma_lane_pkg::PN_PREC-1:0] sig_c_n_s2_o,
    // S3: FDOT4 sum control, stage bits, aligner taps (registered, ext_* not)
    output logic vld_s3_o,
    output logic is_fp64_s3_o,
    output logic dot_s3_o,
    output ogv_fma_lane_pkg::dot_sum_ctl_t dsum_w_s3_o,
    output ogv_fma_lane_pkg::dot_sum_ctl_t dsum_n_s3_o,
    output logic [ogv_fma_lane_pkg::WF_W+ogv_fma_lane_pkg::PW_PREC-1:0] coarse_w_s3_o,
    output logic [ogv_fma_lane_pkg::WF_N+ogv_fma_lane_pkg::PN_PREC-1:0] coarse_n_s3_o,
    output logic [ogv_fma_lane_pkg::PW_PREC-1:0] ext_w_s3_o,
    output logic [ogv_fma_lane_pkg::PN_PREC-1:0] ext_n_s3_o,
    output logic [1:0] fine_sh_w_s3_o,
    output logic [1:0] fine_sh_n_s3_o,
    output logic far_w_s3_o,
    output logic far_n_s3_o,
    // S4: aligned addends, path control, FDOT4 adder control (registered)
    output logic vld_s4_o,
    output logic is_fp64_s4_o,
    output logic dot_s4_o,
    output ogv_fma_lane_pkg::path_ctl_t ctl_w_s4_o,
    output ogv_fma_lane_pkg::path_ctl_t ctl_n_s4_o,
    output logic [ogv_fma_lane_pkg::WF_W-1:0] add_w_s4_o,
    output logic [ogv_fma_lane_pkg::WF_N-1:0] add_n_s4_o,
    output logic sticky_w_s4_o,
    output logic sticky_n_s4_o,
    output ogv_fma_lane_pkg::dot_add_ctl_t dadd_w_s4_o,
    output ogv_fma_lane_pkg::dot_add_ctl_t dadd_n_s4_o
);

  import ogv_pkg::*;
  import ogv_fpu_pkg::*;
  import ogv_fma_lane_pkg::*;

  // ---------------------------------------------------------------------------
  // Valid bits of S2 to S4
  // ---------------------------------------------------------------------------
  logic [3:1] vld;

  always_ff @(posedge clk) begin
    if (!rst_ni) vld <= '0;
    else vld <= {vld[2:1], in_valid_i};
  end

  assign vld_s2_o = vld[1];
  assign vld_s3_o = vld[2];
  assign vld_s4_o = vld[3];

  // ---------------------------------------------------------------------------
  // S1: FMA formatters
  // ---------------------------------------------------------------------------
  logic                    is_fp64_s1;
  logic                    dot_s1;
  fp_fmt_e                 fmt_n_s1;
  path_ctl_t               ctl_fw_s1;  // FMA formatter control
  path_ctl_t               ctl_fn_s1;
  logic      [PW_PREC-1:0] sig_a_w;
  logic      [PW_PREC-1:0] sig_b_w;
  logic      [PW_PREC-1:0] sig_c_w;
  logic      [PN_PREC-1:0] sig_a_n;
  logic      [PN_PREC-1:0] sig_b_n;
  logic      [PN_PREC-1:0] sig_c_n;
  logic      [  SHW_W-1:0] sh_fw;
  logic      [  SHW_N-1:0] sh_fn;
  logic      [  SHW_N-1:0] lim_fn;
  logic                    far_fw;
  logic                    far_fn;
  exp_t                    exp_c_w;
  exp_t                    exp_c_n;
  fp_class_t               cls_c_w;
  fp_class_t               cls_c_n;

  assign is_fp64_s1 = (op_i.fmt == FMT_FP64);
  assign dot_s1     = dot_i.en;
  // The narrow path is idle for FP64; it never sees that format.
  assign fmt_n_s1   = is_fp64_s1 ? FMT_FP32 : op_i.fmt;

  ogv_fma_format #(
      .PREC(PW_PREC),
      .WF  (WF_W)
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
      .nsh_a_o     (nsh_w_s1_o[1:0]),
      .nsh_b_o     (nsh_w_s1_o[3:2]),
      .nsh_c_o     (nsh_w_s1_o[5:4]),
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
      .nsh_a_o     (nsh_n_s1_o[1:0]),
      .nsh_b_o     (nsh_n_s1_o[3:2]),
      .nsh_c_o     (nsh_n_s1_o[5:4]),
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

  // ---------------------------------------------------------------------------
  // S1: FDOT4 formatters (the FMA formatters decode the FP32 addend)
  // ---------------------------------------------------------------------------
  logic         [23:0] dmc_w;
  logic         [23:0] dmc_n;
  logic         [23:0] dmp_w;
  logic         [23:0] dmp_n;
  path_ctl_t           ctl_dw_s1;
  path_ctl_t           ctl_dn_s1;
  dot_sum_ctl_t        dsum_w_s1;
  dot_sum_ctl_t        dsum_n_s1;
  dot_add_ctl_t        dadd_w_s1;
  dot_add_ctl_t        dadd_n_s1;

  ogv_fma_dot_fmt #(
      .WF   (WF_W),
      .PAD  (PAD_W),
      .CLAMP(1'b1),
      .SHW  (SHW_W)
  ) u_dot_fmt_w (
      .fmt_a_i     (dot_i.fmt_a),
      .fmt_b_i     (dot_i.fmt_b),
      .rm_i        (op_i.rm),
      .a_i         (a_i[31:0]),
      .b_i         (b_i[31:0]),
      .sign_c_i    (ctl_fw_s1.sign_add),
      .exp_c_i     (exp_c_w),
      .cls_c_i     (cls_c_w),
      .mcand_o     (dmc_w),
      .mplier_o    (dmp_w),
      .pos_o       (dsum_w_s1.pos),
      .neg_o       (dsum_w_s1.neg),
      .nneg_o      (dadd_w_s1.nneg),
      .align_sh_o  (dsh_w_o),
      .align_far_o (dfar_w_o),
      .clamp_o     (dadd_w_s1.clamp),
      .exp_top_o   (ctl_dw_s1.exp_top),
      .norm_lim_o  (ctl_dw_s1.norm_lim),
      .eff_sub_o   (ctl_dw_s1.eff_sub),
      .spec_o      (ctl_dw_s1.spec),
      .spec_sign_o (ctl_dw_s1.spec_sign),
      .spec_flags_o(ctl_dw_s1.spec_flags)
  );

  ogv_fma_dot_fmt #(
      .WF   (WF_N),
      .PAD  (PAD_N),
      .CLAMP(1'b0),
      .SHW  (SHW_N)
  ) u_dot_fmt_n (
      .fmt_a_i     (dot_i.fmt_a),
      .fmt_b_i     (dot_i.fmt_b),
      .rm_i        (op_i.rm),
      .a_i         (a_i[63:32]),
      .b_i         (b_i[63:32]),
      .sign_c_i    (ctl_fn_s1.sign_add),
      .exp_c_i     (exp_c_n),
      .cls_c_i     (cls_c_n),
      .mcand_o     (dmc_n),
      .mplier_o    (dmp_n),
      .pos_o       (dsum_n_s1.pos),
      .neg_o       (dsum_n_s1.neg),
      .nneg_o      (dadd_n_s1.nneg),
      .align_sh_o  (dsh_n_o),
      .align_far_o (dfar_n_o),
      .clamp_o     (dadd_n_s1.clamp),
      .exp_top_o   (ctl_dn_s1.exp_top),
      .norm_lim_o  (ctl_dn_s1.norm_lim),
      .eff_sub_o   (ctl_dn_s1.eff_sub),
      .spec_o      (ctl_dn_s1.spec),
      .spec_sign_o (ctl_dn_s1.spec_sign),
      .spec_flags_o(ctl_dn_s1.spec_flags)
  );

  assign dadd_w_s1.craw      = c_i[31:0];
  assign dadd_n_s1.craw      = c_i[63:32];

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

  // ---------------------------------------------------------------------------
  // S1: selection of the FMA or FDOT4 control, multiplier fields, Booth digits
  // ---------------------------------------------------------------------------
  path_ctl_t             ctl_w_s1;
  path_ctl_t             ctl_n_s1;
  logic      [SHW_W-1:0] sh_w;
  logic      [SHW_N-1:0] sh_n;
  logic                  far_w;
  logic                  far_n;
  logic      [ MC_W-1:0] mcand_s1;
  logic      [ MP_W-1:0] mplier_s1;
  logic      [ NDIG-1:0] bneg_s1;
  logic      [ NDIG-1:0] bone_s1;
  logic      [ NDIG-1:0] btwo_s1;

  assign ctl_w_s1 = dot_s1 ? ctl_dw_s1 : ctl_fw_s1;
  assign ctl_n_s1 = dot_s1 ? ctl_dn_s1 : ctl_fn_s1;
  assign sh_w     = dot_s1 ? dsh_w_o : sh_fw;
  assign sh_n     = dot_s1 ? dsh_n_o : sh_fn;
  assign far_w    = dot_s1 ? dfar_w_o : far_fw;
  assign far_n    = dot_s1 ? dfar_n_o : far_fn;

  // FP64 right-aligned; split mode: low element in [23:0], high element from
  // bit 32 (the low 32-bit significand is the top 24 bits of the wide path's
  // 53); FDOT4: each half's four FP8 significands.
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

  assign is_fp64_s1_o = is_fp64_s1;
  assign fmt_n_s1_o   = fmt_n_s1;
  assign cfmt_w_s1_o  = ctl_w_s1.res_fmt;
  assign cfmt_n_s1_o  = ctl_n_s1.res_fmt;

  // ---------------------------------------------------------------------------
  // S1/S2 register
  // ---------------------------------------------------------------------------
  path_ctl_t                ctl_w_s2;
  path_ctl_t                ctl_n_s2;
  logic         [SHW_W-1:0] sh_w_s2;
  logic         [SHW_N-1:0] sh_n_s2;
  logic                     far_w_s2;
  logic                     far_n_s2;
  dot_sum_ctl_t             dsum_w_s2;
  dot_sum_ctl_t             dsum_n_s2;
  dot_add_ctl_t             dadd_w_s2;
  dot_add_ctl_t             dadd_n_s2;

  always_ff @(posedge clk) begin
    if (in_valid_i) begin
      dot_s2_o     <= dot_s1;
      is_fp64_s2_o <= is_fp64_s1;
      ctl_w_s2     <= ctl_w_s1;
      ctl_n_s2     <= ctl_n_s1;
      mcand_s2_o   <= mcand_s1;
      bneg_s2_o    <= bneg_s1;
      bone_s2_o    <= bone_s1;
      btwo_s2_o    <= btwo_s1;
      sig_c_w_s2_o <= sig_c_w;
      sig_c_n_s2_o <= sig_c_n;
      sh_w_s2      <= sh_w;
      sh_n_s2      <= sh_n;
      far_w_s2     <= far_w;
      far_n_s2     <= far_n;
      dsum_w_s2    <= dsum_w_s1;
      dsum_n_s2    <= dsum_n_s1;
      dadd_w_s2    <= dadd_w_s1;
      dadd_n_s2    <= dadd_n_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // S2-S3: aligners (internal S2/S3 register), control to S3
  // ---------------------------------------------------------------------------
  logic         [WF_W-1:0] add_w_s3;
  logic         [WF_N-1:0] add_n_s3;
  logic                    sticky_w_s3;
  logic                    sticky_n_s3;
  path_ctl_t               ctl_w_s3;
  path_ctl_t               ctl_n_s3;
  dot_add_ctl_t            dadd_w_s3;
  dot_add_ctl_t            dadd_n_s3;

  ogv_fma_align #(
      .PREC(PW_PREC),
      .WF  (WF_W),
      .SHW (SHW_W)
  ) u_align_w (
      .clk      (clk),
      .en_i     (vld[1]),
      .sig_c_i  (sig_c_w_s2_o),
      .sh_i     (sh_w_s2),
      .far_i    (far_w_s2),
      .add_o    (add_w_s3),
      .sticky_o (sticky_w_s3),
      .coarse_o (coarse_w_s3_o),
      .ext_o    (ext_w_s3_o),
      .fine_sh_o(fine_sh_w_s3_o),
      .far_o    (far_w_s3_o)
  );

  ogv_fma_align #(
      .PREC(PN_PREC),
      .WF  (WF_N),
      .SHW (SHW_N)
  ) u_align_n (
      .clk      (clk),
      .en_i     (vld[1]),
      .sig_c_i  (sig_c_n_s2_o),
      .sh_i     (sh_n_s2),
      .far_i    (far_n_s2),
      .add_o    (add_n_s3),
      .sticky_o (sticky_n_s3),
      .coarse_o (coarse_n_s3_o),
      .ext_o    (ext_n_s3_o),
      .fine_sh_o(fine_sh_n_s3_o),
      .far_o    (far_n_s3_o)
  );

  always_ff @(posedge clk) begin
    if (vld[1]) begin
      is_fp64_s3_o <= is_fp64_s2_o;
      dot_s3_o     <= dot_s2_o;
      ctl_w_s3     <= ctl_w_s2;
      ctl_n_s3     <= ctl_n_s2;
      dsum_w_s3_o  <= dsum_w_s2;
      dsum_n_s3_o  <= dsum_n_s2;
      dadd_w_s3    <= dadd_w_s2;
      dadd_n_s3    <= dadd_n_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // S3/S4 register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (vld[2]) begin
      is_fp64_s4_o  <= is_fp64_s3_o;
      dot_s4_o      <= dot_s3_o;
      ctl_w_s4_o    <= ctl_w_s3;
      ctl_n_s4_o    <= ctl_n_s3;
      add_w_s4_o    <= add_w_s3;
      add_n_s4_o    <= add_n_s3;
      sticky_w_s4_o <= sticky_w_s3;
      sticky_n_s4_o <= sticky_n_s3;
      dadd_w_s4_o   <= dadd_w_s3;
      dadd_n_s4_o   <= dadd_n_s3;
    end
  end

endmodule
