// ogv_fma_dot_path: FDOT4 blocks of one 32-bit sub-datapath of the lane.
// Function : S1 FDOT4 formatter (multiplier fields, addend alignment, path
//            control, special result); the FDOT4 control carried to S5
//            (product positions and signs to S3; negative products, addend
//            clamp and raw addend to S5); S3 products and exact fixed-point
//            sum from the shared multiplier's rows, registered at the end of
//            S3; S4 exact-zero test of the sum, giving the S5 pass of the raw
//            addend (an addend not exact in the field: clamped, or with the
//            aligner's sticky bit; zero sum, no special result); the
//            residue checks of the FDOT4 blocks (ogv_fma_res_dot). HALF 0 is
//            the wide path (bits 31:0), HALF 1 the narrow path (63:32).
// Latency  : S1 outputs combinational; r1/r2/nneg at S4 (registered at the
//            end of S3); pass, pass value, x_res registered at the end of S4;
//            err_o one cycle after its S4 compare.
// Handshake: none: data registers load with ld_i (the lane's valid bits).
module ogv_fma_dot_path #(
    parameter  int unsigned HALF    = 0,
    parameter  int unsigned NDIG    = 29,
    parameter  int unsigned MC_W    = 56,
    parameter  int unsigned PROD_W  = 116,
    parameter  int unsigned WF      = 161,   // the path's adder field
    parameter  int unsigned PAD     = 56,    // the path's normalizer pad
    parameter  bit          CLAMP   = 1'b1,  // addend clamped into the field
    parameter  int unsigned DOT_LSB = 67,    // field bit of the sum's unit
    localparam int unsigned SHW     = 8,
    localparam int unsigned RW      = 68
) (
    input  logic                                clk,
    input  logic                                rst_ni,
    // register loads: S1/S2 (in_valid), S2/S3, S3/S4, S4/S5 (vld[1..3])
    input  logic                   [       4:1] ld_i,
    // residue check enables S2..S4 (stage valid, path active, FDOT4 beat)
    input  logic                   [       4:2] res_en_i,
    // S1: beat, this half's operands, the addend decoded by the FMA formatter
    input  ogv_pkg::fma_dot_t                   dot_i,
    input  ogv_pkg::rm_e                        rm_i,
    input  logic                   [      31:0] a_i,
    input  logic                   [      31:0] b_i,
    input  logic                   [      31:0] c_i,
    input  logic                                sign_c_i,
    input  ogv_fpu_pkg::exp_t                   exp_c_i,
    input  ogv_fpu_pkg::fp_class_t              cls_c_i,
    // S1: multiplier fields, alignment, path control, special result
    output logic                   [      23:0] mcand_o,
    output logic                   [      23:0] mplier_o,
    output logic                   [   SHW-1:0] align_sh_o,
    output logic                                align_far_o,
    output ogv_fpu_pkg::exp_t                   exp_top_o,
    output logic                   [   SHW-1:0] norm_lim_o,
    output logic                                eff_sub_o,
    output ogv_fpu_pkg::spec_e                  spec_o,
    output logic                                spec_sign_o,
    output ogv_pkg::flags_t                     spec_flags_o,
    output ogv_fpu_pkg::res_t                   pred_a_o,
    output ogv_fpu_pkg::res_t                   pred_b_o,
    // S2: the array's operands (residue check)
    input  logic                   [  MC_W-1:0] mcand_s2_i,
    input  logic                   [  NDIG-1:0] bneg_s2_i,
    input  logic                   [  NDIG-1:0] bone_s2_i,
    input  logic                   [  NDIG-1:0] btwo_s2_i,
    // S3: the multiplier's last carry-save rows
    input  logic                   [PROD_W-1:0] rows_s3_i    [2],
    // S4: the sum for the adder; beat kind and path control for the pass
    output logic                   [    RW-1:0] r1_s4_o,
    output logic                   [    RW-1:0] r2_s4_o,
    output logic                   [       2:0] nneg_s4_o,
    output logic                                zero_s4_o,
    input  logic                                dot_s4_i,
    input  ogv_fpu_pkg::spec_e                  spec_s4_i,
    input  logic                                sticky_s4_i,
    input  logic                                eff_sub_s4_i,
    // S5: the raw addend replaces the result; the adder check's term
    output logic                                pass_s5_o,
    output logic                   [      31:0] pass_val_s5_o,
    output ogv_fpu_pkg::res_t                   x_res_s5_o,
    // residue injection (multiplier slot) and error
    input  logic                                inj_i,
    output logic                                inj_taken_o,
    output logic                                err_o
);

  import ogv_pkg::*;
  import ogv_fpu_pkg::*;

  // Control to S3 (sum) and to S5 (adder, pass).
  typedef struct packed {
    logic [3:0][5:0] pos;
    logic [3:0]      neg;
  } sum_ctl_t;

  typedef struct packed {
    logic [2:0]  nneg;
    logic        clamp;
    logic [31:0] craw;
  } add_ctl_t;

  // ---------------------------------------------------------------------------
  // S1: FDOT4 formatter
  // ---------------------------------------------------------------------------
  sum_ctl_t sum_s1;
  add_ctl_t add_s1;

  ogv_fma_dot_fmt #(
      .WF   (WF),
      .PAD  (PAD),
      .CLAMP(CLAMP),
      .SHW  (SHW)
  ) u_fmt (
      .fmt_a_i     (dot_i.fmt_a),
      .fmt_b_i     (dot_i.fmt_b),
      .rm_i        (rm_i),
      .a_i         (a_i),
      .b_i         (b_i),
      .sign_c_i    (sign_c_i),
      .exp_c_i     (exp_c_i),
      .cls_c_i     (cls_c_i),
      .mcand_o     (mcand_o),
      .mplier_o    (mplier_o),
      .pos_o       (sum_s1.pos),
      .neg_o       (sum_s1.neg),
      .nneg_o      (add_s1.nneg),
      .align_sh_o  (align_sh_o),
      .align_far_o (align_far_o),
      .clamp_o     (add_s1.clamp),
      .exp_top_o   (exp_top_o),
      .norm_lim_o  (norm_lim_o),
      .eff_sub_o   (eff_sub_o),
      .spec_o      (spec_o),
      .spec_sign_o (spec_sign_o),
      .spec_flags_o(spec_flags_o)
  );

  assign add_s1.craw = c_i;

  // ---------------------------------------------------------------------------
  // S1-S4 control registers
  // ---------------------------------------------------------------------------
  sum_ctl_t sum_s2;
  sum_ctl_t sum_s3;
  add_ctl_t add_s2;
  add_ctl_t add_s3;
  add_ctl_t add_s4;

  always_ff @(posedge clk) begin
    if (ld_i[1]) begin
      sum_s2 <= sum_s1;
      add_s2 <= add_s1;
    end
    if (ld_i[2]) begin
      sum_s3 <= sum_s2;
      add_s3 <= add_s2;
    end
    if (ld_i[3]) add_s4 <= add_s3;
  end

  // ---------------------------------------------------------------------------
  // S3: products and the exact fixed-point sum; S3/S4 register
  // ---------------------------------------------------------------------------
  logic [   3:0][7:0] prod_s3;
  logic [RW-1:0]      r1_s3;
  logic [RW-1:0]      r2_s3;

  ogv_fma_dot_sum #(
      .HALF(HALF),
      .PW  (PROD_W)
  ) u_sum (
      .rows_i(rows_s3_i),
      .pos_i (sum_s3.pos),
      .neg_i (sum_s3.neg),
      .prod_o(prod_s3),
      .r1_o  (r1_s3),
      .r2_o  (r2_s3)
  );

  always_ff @(posedge clk) begin
    if (ld_i[3]) begin
      r1_s4_o <= r1_s3;
      r2_s4_o <= r2_s3;
    end
  end

  assign nneg_s4_o = add_s4.nneg;

  // ---------------------------------------------------------------------------
  // S4: exact-zero test; S4/S5 register of the pass
  // ---------------------------------------------------------------------------
  logic zero_s4;

  ogv_fma_dot_zero u_zero (
      .r1_i  (r1_s4_o),
      .r2_i  (r2_s4_o),
      .nneg_i(add_s4.nneg),
      .zero_o(zero_s4)
  );

  assign zero_s4_o = zero_s4;

  always_ff @(posedge clk) begin
    if (ld_i[4]) begin
      pass_s5_o <= dot_s4_i && (spec_s4_i == SPEC_NONE) && (add_s4.clamp || sticky_s4_i) && zero_s4;
      pass_val_s5_o <= add_s4.craw;
    end
  end

  // ---------------------------------------------------------------------------
  // Residue checks of the FDOT4 blocks
  // ---------------------------------------------------------------------------
  ogv_fma_res_dot #(
      .HALF   (HALF),
      .DOT_LSB(DOT_LSB),
      .NDIG(NDIG),
      .MC_W(MC_W)
  ) u_res (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (res_en_i),
      .fmt_a_i    (dot_i.fmt_a),
      .fmt_b_i    (dot_i.fmt_b),
      .a_i        (a_i),
      .b_i        (b_i),
      .pred_a_o   (pred_a_o),
      .pred_b_o   (pred_b_o),
      .mcand_i    (mcand_s2_i),
      .neg_i      (bneg_s2_i),
      .one_i      (bone_s2_i),
      .two_i      (btwo_s2_i),
      .prod_i     (prod_s3),
      .pos_i      (sum_s3.pos),
      .pneg_i     (sum_s3.neg),
      .r1_i       (r1_s4_o),
      .r2_i       (r2_s4_o),
      .nneg_i     (add_s4.nneg),
      .eff_sub_i  (eff_sub_s4_i),
      .x_res_o    (x_res_s5_o),
      .inj_i      (inj_i),
      .inj_taken_o(inj_taken_o),
      .err_o      (err_o)
  );

  logic unused_en;
  assign unused_en = dot_i.en;  // the lane selects the FDOT4 control

endmodule
