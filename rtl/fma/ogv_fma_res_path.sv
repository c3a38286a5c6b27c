// ogv_fma_res_path: mod-15 residue generators and checkers of one FMA path.
// Function : per base block of the wide (PREC 53) or narrow (PREC 24) path,
//            a residue predicted from the block's inputs against one generated
//            from its outputs: formatter, aligner first and second stage,
//            multiplier, adder, normalizer, leading-zero anticipator (the last
//            three only for beats without a special result, numeric_i).
//            Identities and shifted-out bits: FMA lane chapter, Residue
//            checking. en_i[k] is stage k's valid bit and the path's activity;
//            inj_i flips one residue bit of checker i once (inj_taken_o).
//            FDOT4 beats (dot_i per stage): the formatter compares the FP8
//            operand predictions (dot_pred_a_i, dot_pred_b_i) for a and b, the
//            multiplier check is off (ogv_fma_res_dot checks the products),
//            the adder check uses the FDOT4 identity with dot_x_res_i.
// Latency  : err_o[i] registered, one cycle after the compare: formatter
//            at S3, aligner first stage at S4, multiplier and aligner second
//            stage at S5, adder and LZA at S6, normalizer (S5 output compared
//            in S6) at S7 (checker order of ogv_pkg::fma_chk_block; entry 7,
//            the rounder, is checked by the lane).
// Handshake: none.
module ogv_fma_res_path #(
    parameter  int unsigned PREC = 53,
    parameter  int unsigned WF   = 3 * PREC + 2,
    localparam int unsigned SWO  = PREC + 2,
    localparam int unsigned NC   = ogv_pkg::FMA_NCHK_SUB
) (
    input  logic                            clk,
    input  logic                            rst_ni,
    // stage k valid and path active; split (32-bit formats) per stage
    input  logic              [        5:1] en_i,
    input  logic              [        5:1] split_i,
    // FDOT4 beat per stage, operand predictions (S1), product term (S5)
    input  logic              [        5:1] dot_i,
    input  ogv_fpu_pkg::res_t               dot_pred_a_i,
    input  ogv_fpu_pkg::res_t               dot_pred_b_i,
    input  ogv_fpu_pkg::res_t               dot_x_res_i,
    // S1: raw operands (element in the low bits) and formatter outputs
    input  ogv_pkg::fp_fmt_e                fmt_i,         // a, b format
    input  ogv_pkg::fp_fmt_e                cfmt_i,        // addend format
    input  logic                            no_add_i,
    input  logic              [       63:0] a_i,
    input  logic              [       63:0] b_i,
    input  logic              [       63:0] c_i,
    input  logic              [        1:0] nsh_a_i,
    input  logic              [        1:0] nsh_b_i,
    input  logic              [        1:0] nsh_c_i,
    // S2: residues of this path's multiplier operands, addend significand
    input  ogv_fpu_pkg::res_t               mcand_res_i,
    input  ogv_fpu_pkg::res_t               mplier_res_i,
    input  logic              [   PREC-1:0] sig_c_i,
    // S3: aligner taps
    input  logic              [WF+PREC-1:0] coarse_i,
    input  logic              [   PREC-1:0] ext_i,
    input  logic              [        1:0] fine_sh_i,     // mod 4
    input  logic                            far_i,
    // S4: adder inputs (registered)
    input  logic              [ 2*PREC-1:0] prod_i,
    input  logic              [     WF-1:0] add_i,
    // S5: adder outputs (registered), normalizer
    input  logic              [     WF-1:0] mag_i,
    input  logic                            neg_i,
    input  logic                            sticky_i,
    input  logic                            eff_sub_i,
    input  logic                            toward_i,      // FDOT4 magnitude one less
    input  logic                            numeric_i,     // no special result
    input  logic              [        1:0] nsh_i,         // mod 4
    input  logic                            limited_i,
    input  logic              [    SWO-1:0] nsig_i,
    input  logic              [       WF:0] drop_i,
    // injection and errors (checker order of ogv_pkg::fma_chk_block)
    input  logic              [     NC-1:0] inj_i,
    output logic              [     NC-1:0] inj_taken_o,
    output logic              [     NC-1:0] err_o
);

  import ogv_pkg::*;
  import ogv_fpu_pkg::*;

  localparam logic [1:0] WF_R = 2'(WF);  // rotations: shifts mod 4
  localparam logic [1:0] PREC_R = 2'(PREC);

  if (PREC != 53 && PREC != 24 || WF < 3 * PREC + 2) begin : g_chk
    $fatal(1, "ogv_fma_res_path: PREC must be 53 or 24, WF at least 3 * PREC + 2");
  end

  // ---------------------------------------------------------------------------
  // S1: residues of the raw significands ({hidden, fraction}; infinities and
  // NaNs unpack to a zero significand) and the shift to the S2 frame: the
  // multiplier operands sit in a PREC-bit frame (24 bits in split mode), the
  // addend in the path's PREC bits.
  // ---------------------------------------------------------------------------
  function automatic logic [52:0] raw_sig(logic [62:0] x, fp_fmt_e f);
    logic [52:0] s;
    s = '0;
    case (f)
      FMT_FP64: s = (x[62:52] == '1) ? '0 : {x[62:52] != '0, x[51:0]};
      FMT_FP32: s = (x[30:23] == '1) ? '0 : 53'({x[30:23] != '0, x[22:0]});
      FMT_FP16: s = (x[14:10] == '1) ? '0 : 53'({x[14:10] != '0, x[9:0]});
      default:  s = (x[14:7] == '1) ? '0 : 53'({x[14:7] != '0, x[6:0]});
    endcase
    return s;
  endfunction

  res_t       raw_a;
  res_t       raw_b;
  res_t       raw_c;
  logic [1:0] frame_ab;
  logic [1:0] frame_c;
  res_t       pred_a;
  res_t       pred_b;
  res_t       pred_c;
  res_t       pred_a_s2;
  res_t       pred_b_s2;
  res_t       pred_c_s2;

  ogv_residue15 #(
      .WIDTH(53)
  ) u_raw_a (
      .data_i(raw_sig(a_i[62:0], fmt_i)),
      .res_o (raw_a)
  );

  ogv_residue15 #(
      .WIDTH(53)
  ) u_raw_b (
      .data_i(raw_sig(b_i[62:0], fmt_i)),
      .res_o (raw_b)
  );

  ogv_residue15 #(
      .WIDTH(53)
  ) u_raw_c (
      .data_i(raw_sig(c_i[62:0], cfmt_i)),
      .res_o (raw_c)
  );

  always_comb begin
    int unsigned pf;
    pf       = (PREC == 53 && split_i[1]) ? 24 : PREC;
    frame_ab = 2'(pf - fmt_prec(fmt_i));
    frame_c  = 2'(PREC - fmt_prec(cfmt_i));
    pred_a   = dot_i[1] ? dot_pred_a_i : res_rot(raw_a, frame_ab + nsh_a_i);
    pred_b   = dot_i[1] ? dot_pred_b_i : res_rot(raw_b, frame_ab + nsh_b_i);
    pred_c   = no_add_i ? 4'h0 : res_rot(raw_c, frame_c + nsh_c_i);
  end

  always_ff @(posedge clk) begin
    if (en_i[1]) begin
      pred_a_s2 <= pred_a;
      pred_b_s2 <= pred_b;
      pred_c_s2 <= pred_c;
    end
  end

  // ---------------------------------------------------------------------------
  // S2: formatter check; predictions of the aligner and multiplier
  // ---------------------------------------------------------------------------
  res_t       sig_c_res;
  logic [2:0] fmt_err;
  logic [2:0] fmt_taken;
  res_t       pred_coarse_s3;
  res_t       pred_mul;
  res_t       pred_mul_s3;
  res_t       pred_mul_s4;

  ogv_residue15 #(
      .WIDTH(PREC)
  ) u_sig_c (
      .data_i(sig_c_i),
      .res_o (sig_c_res)
  );

  ogv_fp_res_chk u_chk_fmt_a (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (en_i[2]),
      .inj_i      (inj_i[0]),
      .pred_i     (pred_a_s2),
      .obs_i      (mcand_res_i),
      .inj_taken_o(fmt_taken[0]),
      .err_o      (fmt_err[0])
  );

  ogv_fp_res_chk u_chk_fmt_b (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (en_i[2]),
      .inj_i      (1'b0),
      .pred_i     (pred_b_s2),
      .obs_i      (mplier_res_i),
      .inj_taken_o(fmt_taken[1]),
      .err_o      (fmt_err[1])
  );

  ogv_fp_res_chk u_chk_fmt_c (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (en_i[2]),
      .inj_i      (1'b0),
      .pred_i     (pred_c_s2),
      .obs_i      (sig_c_res),
      .inj_taken_o(fmt_taken[2]),
      .err_o      (fmt_err[2])
  );

  assign err_o[0]       = |fmt_err;
  assign inj_taken_o[0] = fmt_taken[0];

  // Multiplier: the product of the operand residues; the wide path's split
  // product sits 58 bits up in its 106-bit field (2^58 = 4 mod 15).
  always_comb begin
    pred_mul = res_mul(mcand_res_i, mplier_res_i);
    if (PREC == 53 && split_i[2]) pred_mul = res_rot(pred_mul, 2'd2);
  end

  always_ff @(posedge clk) begin
    if (en_i[2]) begin
      // First aligner stage: {sig_c, 0} >> 16m keeps sig_c * 2^WF mod 15.
      pred_coarse_s3 <= res_rot(sig_c_res, WF_R);
      pred_mul_s3    <= pred_mul;
    end
    if (en_i[3]) pred_mul_s4 <= pred_mul_s3;
  end

  // ---------------------------------------------------------------------------
  // S3: aligner first-stage check; second-stage prediction and the residue of
  // the bits it shifts below the field. A far addend leaves only a sticky bit
  // and is not checked.
  // ---------------------------------------------------------------------------
  res_t coarse_res;
  res_t ext_res;
  res_t pred_fine_s4;
  res_t ext_res_s4;
  logic far_s4;

  ogv_residue15 #(
      .WIDTH(WF + PREC)
  ) u_coarse (
      .data_i(coarse_i),
      .res_o (coarse_res)
  );

  ogv_residue15 #(
      .WIDTH(PREC)
  ) u_ext (
      .data_i(ext_i),
      .res_o (ext_res)
  );

  ogv_fp_res_chk u_chk_align (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (en_i[3] && !far_i),
      .inj_i      (inj_i[1]),
      .pred_i     (pred_coarse_s3),
      .obs_i      (coarse_res),
      .inj_taken_o(inj_taken_o[1]),
      .err_o      (err_o[1])
  );

  always_ff @(posedge clk) begin
    if (en_i[3]) begin
      pred_fine_s4 <= res_rotr(coarse_res, fine_sh_i);
      ext_res_s4   <= ext_res;
      far_s4       <= far_i;
    end
  end

  // ---------------------------------------------------------------------------
  // S4: aligner second-stage and multiplier checks; adder operand residues
  // ---------------------------------------------------------------------------
  res_t prod_res;
  res_t add_res;
  res_t prod_res_s5;
  res_t add_res_s5;

  ogv_residue15 #(
      .WIDTH(2 * PREC)
  ) u_prod (
      .data_i(prod_i),
      .res_o (prod_res)
  );

  ogv_residue15 #(
      .WIDTH(WF)
  ) u_add (
      .data_i(add_i),
      .res_o (add_res)
  );

  ogv_fp_res_chk u_chk_align2 (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (en_i[4] && !far_s4),
      .inj_i      (inj_i[2]),
      .pred_i     (pred_fine_s4),
      .obs_i      (res_add(res_rot(add_res, PREC_R), ext_res_s4)),
      .inj_taken_o(inj_taken_o[2]),
      .err_o      (err_o[2])
  );

  ogv_fp_res_chk u_chk_mul (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (en_i[4] && !dot_i[4]),
      .inj_i      (inj_i[3]),
      .pred_i     (pred_mul_s4),
      .obs_i      (prod_res),
      .inj_taken_o(inj_taken_o[3]),
      .err_o      (err_o[3])
  );

  always_ff @(posedge clk) begin
    if (en_i[4]) begin
      prod_res_s5 <= prod_res;
      add_res_s5  <= add_res;
    end
  end

  // ---------------------------------------------------------------------------
  // S5: adder, leading-zero anticipator and normalizer checks
  // ---------------------------------------------------------------------------
  res_t mag_res;
  res_t pred_add;
  logic lza_bad;
  logic lza_taken;
  logic lza_err_q;
  logic en_s5;

  // An infinity or NaN operand unpacks to a zero significand that is not a
  // zero product: the subtraction may then go below zero with the sticky
  // borrow (its result is replaced by the special result).
  assign en_s5 = en_i[5] && numeric_i;

  ogv_residue15 #(
      .WIDTH(WF)
  ) u_mag (
      .data_i(mag_i),
      .res_o (mag_res)
  );

  // Addition: prod + add. Subtraction: prod - add (r + 1), add - prod when
  // the addend was larger (~r), prod - add - 1 when the aligner's sticky bit
  // left the +1 out.
  // FDOT4: mag = X + Y + 1, or -(X + Y) - 1 when negative; Y = C, or
  // ~C = -C - 1 when the addend is subtracted; with a sticky bit towards
  // zero (ogv_fma_add) one less: X + Y, or -(X + Y) - 2.
  res_t dot_y;
  res_t dot_xy;
  logic dot_toward;

  assign dot_y      = eff_sub_i ? res_sub(res_neg(add_res_s5), 4'h1) : add_res_s5;
  assign dot_xy     = res_add(dot_x_res_i, dot_y);
  assign dot_toward = toward_i;

  always_comb begin
    if (dot_i[5]) begin
      if (neg_i) begin
        pred_add = res_sub(res_neg(dot_xy), dot_toward ? 4'h2 : 4'h1);
      end else begin
        pred_add = dot_toward ? dot_xy : res_add(dot_xy, 4'h1);
      end
    end else if (!eff_sub_i) begin
      pred_add = res_add(prod_res_s5, add_res_s5);
    end else if (neg_i) begin
      pred_add = res_sub(add_res_s5, prod_res_s5);
    end else begin
      pred_add = res_sub(prod_res_s5, add_res_s5);
      if (sticky_i) pred_add = res_sub(pred_add, 4'h1);
    end
  end

  ogv_fp_res_chk u_chk_add (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (en_s5),
      .inj_i      (inj_i[4]),
      .pred_i     (pred_add),
      .obs_i      (mag_res),
      .inj_taken_o(inj_taken_o[4]),
      .err_o      (err_o[4])
  );

  // The anticipated count is the leading-zero count or one less, so an
  // unlimited shift leaves a non-zero magnitude's leading one in the top two
  // output bits.
  assign lza_bad        = !limited_i && (|mag_i) && !(nsig_i[SWO-1] || nsig_i[SWO-2]);
  assign lza_taken      = en_s5 && inj_i[5];
  assign inj_taken_o[5] = lza_taken;

  always_ff @(posedge clk) begin
    if (!rst_ni) lza_err_q <= 1'b0;
    else lza_err_q <= en_s5 && (lza_bad ^ lza_taken);
  end

  assign err_o[5] = lza_err_q;

  // Normalizer: {nsig, drop} = mag * 2^shift (nothing leaves the top). The
  // check compares in S6: S5 forms the residue of every 16-bit group of the
  // normalizer output {nsig, drop} (2^16 = 1 mod 15, so the residue of the
  // output is the sum of the group residues) and the prediction; they are
  // registered at the end of S5 and summed and compared in S6, so that the
  // residue tree and the comparison are not behind the shifter in S5.
  localparam int unsigned NXW = SWO + WF + 1;  // normalizer output bits
  localparam int unsigned NGRP = (NXW + 15) / 16;  // 16-bit groups

  logic [16*NGRP-1:0]      norm_out;
  logic [   NGRP-1:0][3:0] norm_grp;
  logic [   NGRP-1:0][3:0] norm_grp_s6;
  res_t                    pred_norm_s6;
  res_t                    norm_res_s6;
  logic                    en_norm_s6;

  assign norm_out = (16 * NGRP)'({nsig_i, drop_i});

  for (genvar g = 0; g < NGRP; g++) begin : g_norm_grp
    ogv_residue15 #(
        .WIDTH(16)
    ) u_grp (
        .data_i(norm_out[16*g+:16]),
        .res_o (norm_grp[g])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) en_norm_s6 <= 1'b0;
    else en_norm_s6 <= en_s5;
  end

  always_ff @(posedge clk) begin
    if (en_s5) begin
      norm_grp_s6  <= norm_grp;
      pred_norm_s6 <= res_rot(mag_res, nsh_i);
    end
  end

  ogv_residue15 #(
      .WIDTH(4 * NGRP)
  ) u_norm_sum (
      .data_i(norm_grp_s6),
      .res_o (norm_res_s6)
  );

  ogv_fp_res_chk u_chk_norm (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (en_norm_s6),
      .inj_i      (inj_i[6]),
      .pred_i     (pred_norm_s6),
      .obs_i      (norm_res_s6),
      .inj_taken_o(inj_taken_o[6]),
      .err_o      (err_o[6])
  );

  // The rounder (entry 7) is checked inside ogv_fp_round.
  assign err_o[7]       = 1'b0;
  assign inj_taken_o[7] = 1'b0;

  logic unused;
  assign unused = ^{a_i[63], b_i[63], c_i[63], fmt_taken[2:1], split_i[5:3], inj_i[7], dot_i[3:2]};

endmodule
