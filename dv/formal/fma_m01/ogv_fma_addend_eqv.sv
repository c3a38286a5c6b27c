// ogv_fma_addend_eqv: the FMA lane's addend path of one element path, S1-S6.
// Function : ogv_fma_format (S1), the S1/S2 register, ogv_fma_align (S2/S3),
//            the S3/S4 register of the aligned addend and ogv_fma_res_path,
//            connected and enabled as ogv_fma_lane connects them (valid bits
//            reset, data registers loaded with valid; the narrow path's
//            checks also gated by the stage's 32-bit-format bit). The inputs
//            the lane takes from other blocks (multiplier operand residues,
//            product, adder and normalizer results, injection) are free.
//            Outputs: what the rest of the lane reads from this path (the
//            aligned addend and its sticky bit, the residue checks); the
//            aligner's residue-check taps (coarse_o, ext_o, fine_sh_o, far_o)
//            are read only by the residue path and stay inside. Equivalence
//            checking of the original against a mutated aligner runs on this
//            composition (dv/formal/fma_m01/run_eqy.sh).
// Latency  : as the lane: add_o and sticky_o at S4, err_o at S3 to S6.
// Handshake: none.
module ogv_fma_addend_eqv #(
    parameter  int unsigned PREC = 53,
    localparam int unsigned WF   = 3 * PREC + 2,
    localparam int unsigned SHW  = $clog2(WF + 1),
    localparam int unsigned SWO  = PREC + 2,
    localparam int unsigned NC   = ogv_pkg::FMA_NCHK_SUB
) (
    input  logic                           clk,
    input  logic                           rst_ni,
    // S1 beat: operation, operands, 32-bit-format bit (the lane's !is_fp64)
    input  logic                           valid_i,
    input  logic                           split_i,
    input  ogv_pkg::fp_fmt_e               fmt_i,
    input  logic                           widen_i,
    input  ogv_pkg::rm_e                   rm_i,
    input  logic                           neg_prod_i,
    input  logic                           neg_add_i,
    input  logic                           no_add_i,
    input  logic              [      63:0] a_i,
    input  logic              [      63:0] b_i,
    input  logic              [      63:0] c_i,
    // inputs from the lane's other blocks
    input  ogv_fpu_pkg::res_t              mcand_res_i,
    input  ogv_fpu_pkg::res_t              mplier_res_i,
    input  logic              [2*PREC-1:0] prod_i,
    input  logic              [    WF-1:0] mag_i,
    input  logic                           neg_i,
    input  logic                           sticky_i,
    input  logic                           eff_sub_i,
    input  logic                           numeric_i,
    input  logic              [       1:0] nsh_i,
    input  logic                           limited_i,
    input  logic              [   SWO-1:0] nsig_i,
    input  logic              [      WF:0] drop_i,
    input  logic              [    NC-1:0] inj_i,
    // S4 aligned addend and sticky bit, as the adder reads them (S4 valid)
    output logic              [    WF-1:0] add_o,
    output logic                           sticky_o,
    // residue checks
    output logic              [    NC-1:0] inj_taken_o,
    output logic              [    NC-1:0] err_o
);

  import ogv_pkg::*;

  // the lane gates the narrow path's checks with the 32-bit-format bit
  localparam bit GATE_SPLIT = (PREC == 24);

  // Valid pipeline and the per-stage 32-bit-format bit (lane: vld, is_fp64_sK).
  logic [4:1] vld;
  logic [5:1] split_stg;
  logic [5:1] en;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      vld <= '0;
    end else begin
      vld <= {vld[3:1], valid_i};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_i) split_stg[2] <= split_i;
    if (vld[1]) split_stg[3] <= split_stg[2];
    if (vld[2]) split_stg[4] <= split_stg[3];
    if (vld[3]) split_stg[5] <= split_stg[4];
  end

  assign split_stg[1] = split_i;
  assign en           = GATE_SPLIT ? ({vld[4:1], valid_i} & split_stg) : {vld[4:1], valid_i};

  // S1: formatter
  logic    [PREC-1:0] sig_c;
  logic    [     1:0] nsh_a;
  logic    [     1:0] nsh_b;
  logic    [     1:0] nsh_c;
  logic    [ SHW-1:0] sh;
  logic               far;
  fp_fmt_e            res_fmt;

  ogv_fma_format #(
      .PREC(PREC)
  ) u_format (
      .fmt_i       (fmt_i),
      .widen_i     (widen_i),
      .rm_i        (rm_i),
      .neg_prod_i  (neg_prod_i),
      .neg_add_i   (neg_add_i),
      .no_add_i    (no_add_i),
      .a_i         (a_i),
      .b_i         (b_i),
      .c_i         (c_i),
      .sig_a_o     (),
      .sig_b_o     (),
      .sig_c_o     (sig_c),
      .nsh_a_o     (nsh_a),
      .nsh_b_o     (nsh_b),
      .nsh_c_o     (nsh_c),
      .align_sh_o  (sh),
      .align_far_o (far),
      .exp_top_o   (),
      .norm_lim_o  (),
      .sign_prod_o (),
      .sign_add_o  (),
      .eff_sub_o   (),
      .prod_zero_o (),
      .res_fmt_o   (res_fmt),
      .spec_o      (),
      .spec_sign_o (),
      .spec_flags_o()
  );

  // S1/S2 register (lane: sig_c_*_s2, sh_*_s2, far_*_s2)
  logic [PREC-1:0] sig_c_s2;
  logic [ SHW-1:0] sh_s2;
  logic            far_s2;

  always_ff @(posedge clk) begin
    if (valid_i) begin
      sig_c_s2 <= sig_c;
      sh_s2    <= sh;
      far_s2   <= far;
    end
  end

  // S2/S3: aligner
  logic [     WF-1:0] add_s3;
  logic               sticky_s3;
  logic [WF+PREC-1:0] coarse;
  logic [   PREC-1:0] ext;
  logic [        1:0] fine_sh;
  logic               far_s3;

  ogv_fma_align #(
      .PREC(PREC)
  ) u_align (
      .clk      (clk),
      .en_i     (vld[1]),
      .sig_c_i  (sig_c_s2),
      .sh_i     (sh_s2),
      .far_i    (far_s2),
      .add_o    (add_s3),
      .sticky_o (sticky_s3),
      .coarse_o (coarse),
      .ext_o    (ext),
      .fine_sh_o(fine_sh),
      .far_o    (far_s3)
  );

  // S3/S4 register of the aligned addend (lane: add_*_s4, sticky_*_s4); the
  // lane's adder uses it in S4, where the S4 valid bit qualifies it
  logic [WF-1:0] add_s4;
  logic          sticky_s4;

  always_ff @(posedge clk) begin
    if (vld[2]) begin
      add_s4    <= add_s3;
      sticky_s4 <= sticky_s3;
    end
  end

  assign add_o    = vld[3] ? add_s4 : '0;
  assign sticky_o = vld[3] && sticky_s4;

  ogv_fma_res_path #(
      .PREC(PREC)
  ) u_res (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .en_i        (en),
      .split_i     (split_stg),
      .fmt_i       (fmt_i),
      .cfmt_i      (res_fmt),
      .no_add_i    (no_add_i),
      .a_i         (a_i),
      .b_i         (b_i),
      .c_i         (c_i),
      .nsh_a_i     (nsh_a),
      .nsh_b_i     (nsh_b),
      .nsh_c_i     (nsh_c),
      .mcand_res_i (mcand_res_i),
      .mplier_res_i(mplier_res_i),
      .sig_c_i     (sig_c_s2),
      .coarse_i    (coarse),
      .ext_i       (ext),
      .fine_sh_i   (fine_sh),
      .far_i       (far_s3),
      .prod_i      (prod_i),
      .add_i       (add_s4),
      .mag_i       (mag_i),
      .neg_i       (neg_i),
      .sticky_i    (sticky_i),
      .eff_sub_i   (eff_sub_i),
      .numeric_i   (numeric_i),
      .nsh_i       (nsh_i),
      .limited_i   (limited_i),
      .nsig_i      (nsig_i),
      .drop_i      (drop_i),
      .inj_i       (inj_i),
      .inj_taken_o (inj_taken_o),
      .err_o       (err_o)
  );

endmodule
