// ogv_fma_align_formal: formal wrapper of the FMA addend path S1 to S3.
// Function : free operands and operation drive ogv_fma_format (S1); its
//            alignment shift and far bit pass the S1/S2 register as in
//            ogv_fma_lane_fmt, then ogv_fma_align (S2/S3). Proves that the
//            formatter gives a far addend or a shift below WF, and that the
//            aligner's extension ext_o has bit 0 clear in every valid S3
//            cycle without a far addend (the addend's lowest bit lands at
//            WF - shift, at least 1). Shadow registers of the stage contents
//            make the induction close.
// Latency  : none (verification only).
// Handshake: none.
module ogv_fma_align_formal #(
    parameter int unsigned PREC = 24
) (
    input logic                    clk,
    input logic                    rst_ni,
    input logic                    valid_i,
    input ogv_pkg::fp_fmt_e        fmt_i,
    input logic                    widen_i,
    input ogv_pkg::rm_e            rm_i,
    input logic                    neg_prod_i,
    input logic                    neg_add_i,
    input logic                    no_add_i,
    input logic             [63:0] a_i,
    input logic             [63:0] b_i,
    input logic             [63:0] c_i
);

  localparam int unsigned WF = 3 * PREC + 2;
  localparam int unsigned SHW = $clog2(WF + 1);
  localparam int unsigned XW = WF + PREC;
  localparam int unsigned FINE_W = 4;

  logic [PREC-1:0] sig_c;
  logic [ SHW-1:0] sh;
  logic            far;

  ogv_fma_format #(
      .PREC(PREC)
  ) u_fmt (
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
      .nsh_a_o     (),
      .nsh_b_o     (),
      .nsh_c_o     (),
      .align_sh_o  (sh),
      .align_far_o (far),
      .exp_top_o   (),
      .norm_lim_o  (),
      .sign_prod_o (),
      .sign_add_o  (),
      .eff_sub_o   (),
      .prod_zero_o (),
      .res_fmt_o   (),
      .spec_o      (),
      .spec_sign_o (),
      .spec_flags_o()
  );

  // Reset in the first cycle; stage valid bits as the lane's (reset).
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  logic v2_q;
  logic v3_q;
  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      v2_q <= 1'b0;
      v3_q <= 1'b0;
    end else begin
      v2_q <= valid_i;
      v3_q <= v2_q;
    end
  end

  // S1/S2 register (ogv_fma_lane_fmt: sh_w_s2, far_w_s2, sig_c_w_s2_o).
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

  logic [  WF-1:0] add;
  logic            sticky;
  logic [  XW-1:0] coarse;
  logic [PREC-1:0] ext;
  logic [     1:0] fine_sh;
  logic            far_s3;

  ogv_fma_align #(
      .PREC(PREC)
  ) u_dut (
      .clk      (clk),
      .en_i     (v2_q),
      .sig_c_i  (sig_c_s2),
      .sh_i     (sh_s2),
      .far_i    (far_s2),
      .add_o    (add),
      .sticky_o (sticky),
      .coarse_o (coarse),
      .ext_o    (ext),
      .fine_sh_o(fine_sh),
      .far_o    (far_s3)
  );

  // Shadow of the S3 contents: the shift and significand loaded with them.
  logic [PREC-1:0] sig_c_s3;
  logic [ SHW-1:0] sh_s3;
  always_ff @(posedge clk) begin
    if (v2_q) begin
      sig_c_s3 <= sig_c_s2;
      sh_s3    <= sh_s2;
    end
  end

  logic [XW-1:0] coarse_exp;
  assign coarse_exp = {sig_c_s3, {(XW - PREC) {1'b0}}} >> {sh_s3[SHW-1:FINE_W], {FINE_W{1'b0}}};

  logic unused;
  assign unused = ^{add, sticky, coarse, fine_sh, ext[PREC-1:1]};

  always_ff @(posedge clk) begin
    if (rst_ni && !init_q) begin
      a_fmt_limit : assert (far || (32'(sh) < WF));
      if (v2_q) a_s2_limit : assert (far_s2 || (32'(sh_s2) < WF));
      if (v3_q) a_s3_limit : assert (far_s3 || (32'(sh_s3) < WF));
      if (v3_q) a_s3_coarse : assert (u_dut.coarse_q == coarse_exp);
      if (v3_q) a_s3_fine : assert (u_dut.fine_q == sh_s3[FINE_W-1:0]);
      // the property: the extension's bit 0 is clear unless the addend is far
      if (v3_q) a_ext_lsb : assert (far_s3 || !ext[0]);
    end
  end

endmodule
