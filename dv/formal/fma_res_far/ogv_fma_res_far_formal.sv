// ogv_fma_res_far_formal: formal wrapper of one FMA path's residue checks.
// Function : two copies of ogv_fma_res_path on the same inputs, except the
//            aligner's extension: the second copy reads a free value instead
//            of ext_i in every cycle with far_i high. The stage enables come
//            from a valid pipeline reset like the lane's (en_i[k] is stage k's
//            valid bit, ANDed on the narrow path with the stage's 32-bit-format
//            bit, each loaded with the stage before it). Proves that the
//            checks' errors and taken injections of the two copies are equal:
//            the residue path reads the extension only for an addend that is
//            not far.
// Latency  : none (verification only).
// Handshake: none.
module ogv_fma_res_far_formal #(
    parameter  int unsigned PREC = 53,
    localparam int unsigned WF   = 3 * PREC + 2,
    localparam int unsigned SWO  = PREC + 2,
    localparam int unsigned NC   = ogv_pkg::FMA_NCHK_SUB
) (
    input logic                            clk,
    input logic                            rst_ni,
    // S1 beat valid and 32-bit-format bit
    input logic                            valid_i,
    input logic                            split_i,
    // residue-path inputs other than the stage enables
    input ogv_pkg::fp_fmt_e                fmt_i,
    input ogv_pkg::fp_fmt_e                cfmt_i,
    input logic                            no_add_i,
    input logic              [       63:0] a_i,
    input logic              [       63:0] b_i,
    input logic              [       63:0] c_i,
    // FDOT4 beat per stage and its residue inputs (free, the same for both)
    input logic              [        5:1] dot_i,
    input ogv_fpu_pkg::res_t               dot_pred_a_i,
    input ogv_fpu_pkg::res_t               dot_pred_b_i,
    input ogv_fpu_pkg::res_t               dot_x_res_i,
    input logic              [        1:0] nsh_a_i,
    input logic              [        1:0] nsh_b_i,
    input logic              [        1:0] nsh_c_i,
    input ogv_fpu_pkg::res_t               mcand_res_i,
    input ogv_fpu_pkg::res_t               mplier_res_i,
    input logic              [   PREC-1:0] sig_c_i,
    input logic              [WF+PREC-1:0] coarse_i,
    input logic              [   PREC-1:0] ext_i,
    input logic              [   PREC-1:0] ext_alt_i,     // the second copy's extension when far
    input logic              [        1:0] fine_sh_i,
    input logic                            far_i,
    input logic              [ 2*PREC-1:0] prod_i,
    input logic              [     WF-1:0] add_i,
    input logic              [     WF-1:0] mag_i,
    input logic                            neg_i,
    input logic                            sticky_i,
    input logic                            eff_sub_i,
    input logic                            toward_i,
    input logic                            numeric_i,
    input logic              [        1:0] nsh_i,
    input logic                            limited_i,
    input logic              [    SWO-1:0] nsig_i,
    input logic              [       WF:0] drop_i,
    input logic              [     NC-1:0] inj_i
);

  // the lane gates the narrow path's checks with the 32-bit-format bit
  localparam bit GATE_SPLIT = (PREC == 24);

  // Reset in the first cycle.
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  // Valid pipeline and per-stage 32-bit-format bits (ogv_fma_lane: vld,
  // is_fp64_sK).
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

  logic [PREC-1:0] ext_b;
  logic [  NC-1:0] taken_a;
  logic [  NC-1:0] taken_b;
  logic [  NC-1:0] err_a;
  logic [  NC-1:0] err_b;

  assign ext_b = far_i ? ext_alt_i : ext_i;

  ogv_fma_res_path #(
      .PREC(PREC)
  ) u_a (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .en_i        (en),
      .split_i     (split_stg),
      .dot_i       (dot_i),
      .dot_pred_a_i(dot_pred_a_i),
      .dot_pred_b_i(dot_pred_b_i),
      .dot_x_res_i (dot_x_res_i),
      .fmt_i       (fmt_i),
      .cfmt_i      (cfmt_i),
      .no_add_i    (no_add_i),
      .a_i         (a_i),
      .b_i         (b_i),
      .c_i         (c_i),
      .nsh_a_i     (nsh_a_i),
      .nsh_b_i     (nsh_b_i),
      .nsh_c_i     (nsh_c_i),
      .mcand_res_i (mcand_res_i),
      .mplier_res_i(mplier_res_i),
      .sig_c_i     (sig_c_i),
      .coarse_i    (coarse_i),
      .ext_i       (ext_i),
      .fine_sh_i   (fine_sh_i),
      .far_i       (far_i),
      .prod_i      (prod_i),
      .add_i       (add_i),
      .mag_i       (mag_i),
      .neg_i       (neg_i),
      .sticky_i    (sticky_i),
      .eff_sub_i   (eff_sub_i),
      .toward_i    (toward_i),
      .numeric_i   (numeric_i),
      .nsh_i       (nsh_i),
      .limited_i   (limited_i),
      .nsig_i      (nsig_i),
      .drop_i      (drop_i),
      .inj_i       (inj_i),
      .inj_taken_o (taken_a),
      .err_o       (err_a)
  );

  ogv_fma_res_path #(
      .PREC(PREC)
  ) u_b (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .en_i        (en),
      .split_i     (split_stg),
      .dot_i       (dot_i),
      .dot_pred_a_i(dot_pred_a_i),
      .dot_pred_b_i(dot_pred_b_i),
      .dot_x_res_i (dot_x_res_i),
      .fmt_i       (fmt_i),
      .cfmt_i      (cfmt_i),
      .no_add_i    (no_add_i),
      .a_i         (a_i),
      .b_i         (b_i),
      .c_i         (c_i),
      .nsh_a_i     (nsh_a_i),
      .nsh_b_i     (nsh_b_i),
      .nsh_c_i     (nsh_c_i),
      .mcand_res_i (mcand_res_i),
      .mplier_res_i(mplier_res_i),
      .sig_c_i     (sig_c_i),
      .coarse_i    (coarse_i),
      .ext_i       (ext_b),
      .fine_sh_i   (fine_sh_i),
      .far_i       (far_i),
      .prod_i      (prod_i),
      .add_i       (add_i),
      .mag_i       (mag_i),
      .neg_i       (neg_i),
      .sticky_i    (sticky_i),
      .eff_sub_i   (eff_sub_i),
      .toward_i    (toward_i),
      .numeric_i   (numeric_i),
      .nsh_i       (nsh_i),
      .limited_i   (limited_i),
      .nsig_i      (nsig_i),
      .drop_i      (drop_i),
      .inj_i       (inj_i),
      .inj_taken_o (taken_b),
      .err_o       (err_b)
  );

  always_ff @(posedge clk) begin
    if (rst_ni && !init_q) begin
      a_far_taken : assert (taken_a == taken_b);
      a_far_err : assert (err_a == err_b);
    end
  end

endmodule
