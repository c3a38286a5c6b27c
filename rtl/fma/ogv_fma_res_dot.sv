// ogv_fma_res_dot: mod-15 residue checks of the FDOT4 blocks of one path.
// Function : S1: the predicted residues of this half's multiplicand field
//            and of the value of its Booth digits, from the raw FP8 bytes
//            (element m at 2^(6m), E5M2 significands one bit up), which the
//            path's formatter check compares for FDOT4 beats. S2-S4: the FP8
//            product check (sum of res(Ma_m) x res(Mb_m) from the array's
//            operands against the residue of the four 8-bit products) and the
//            fixed-point sum check (the products shifted and complemented,
//            2^66 - 1 = 3 mod 15, against res(r1) + res(r2)), both compared in
//            S4 and reported together (the multiplier's slot); an injection
//            flips both. S4: the residue of the adder's product term
//            X = (r1 + r2 + n) 2^L - n 2^(L + 66) - d (L = DOT_LSB, the
//            field bit of the sum's unit) for the adder check.
//            Identities: FMA lane chapter, Four-way FP8 dot product.
// Latency  : err_o registered, one cycle after the S4 compare (S5);
//            x_res_o registered at the end of S4 (S5).
// Handshake: none.
module ogv_fma_res_dot #(
    parameter  int unsigned HALF    = 0,   // 0: wide path (low half), 1: narrow path
    parameter  int unsigned DOT_LSB = 67,  // adder field bit of the sum's unit 2^-34
    parameter  int unsigned NDIG    = 29,
    parameter  int unsigned MC_W    = 56,
    localparam int unsigned RW      = 68
) (
    input  logic                              clk,
    input  logic                              rst_ni,
    // stage valid, path active and FDOT4 beat, S2 to S4
    input  logic              [     4:2]      en_i,
    // S1: raw FP8 bytes of this half and their formats
    input  ogv_pkg::fp8_fmt_e                 fmt_a_i,
    input  ogv_pkg::fp8_fmt_e                 fmt_b_i,
    input  logic              [    31:0]      a_i,
    input  logic              [    31:0]      b_i,
    output ogv_fpu_pkg::res_t                 pred_a_o,
    output ogv_fpu_pkg::res_t                 pred_b_o,
    // S2: the array's operands
    input  logic              [MC_W-1:0]      mcand_i,
    input  logic              [NDIG-1:0]      neg_i,
    input  logic              [NDIG-1:0]      one_i,
    input  logic              [NDIG-1:0]      two_i,
    // S3: products, their positions and signs
    input  logic              [     3:0][7:0] prod_i,
    input  logic              [     3:0][5:0] pos_i,
    input  logic              [     3:0]      pneg_i,
    // S4: carry-save sum, negative products, addend direction
    input  logic              [  RW-1:0]      r1_i,
    input  logic              [  RW-1:0]      r2_i,
    input  logic              [     2:0]      nneg_i,
    input  logic                              eff_sub_i,
    // S5: residue of the adder's FDOT4 product term
    output ogv_fpu_pkg::res_t                 x_res_o,
    // injection (multiplier slot) and error
    input  logic                              inj_i,
    output logic                              inj_taken_o,
    output logic                              err_o
);

  import ogv_pkg::*;
  import ogv_fpu_pkg::*;

  localparam int unsigned MC_OFS = 32 * HALF;
  localparam int unsigned DIG_OFS = 16 * HALF;

  if (HALF > 1 || NDIG != 29 || MC_W != 56) begin : g_chk
    $fatal(1, "ogv_fma_res_dot: geometry of the split-mode array expected");
  end

  // 4-bit value mod 15.
  function automatic res_t res4(logic [3:0] v);
    return (v == 4'hF) ? 4'h0 : v;
  endfunction

  // ---------------------------------------------------------------------------
  // S1: predictions of the operand fields from the raw bytes
  // ---------------------------------------------------------------------------
  function automatic res_t raw_res(logic [6:0] x, fp8_fmt_e f);
    logic [3:0] r;
    if (f == FP8_E4M3) begin
      r = (x[6:0] == 7'h7F) ? 4'h0 : {x[6:3] != 4'h0, x[2:0]};
    end else begin
      r = (x[6:2] == 5'h1F) ? 4'h0 : {1'b0, x[6:2] != 5'h00, x[1:0]};
    end
    return res4(r);
  endfunction

  always_comb begin
    pred_a_o = 4'h0;
    pred_b_o = 4'h0;
    for (int unsigned m = 0; m < 4; m++) begin
      logic [1:0] rot_a;
      logic [1:0] rot_b;
      rot_a    = 2'(2 * m) + ((fmt_a_i == FP8_E5M2) ? 2'd1 : 2'd0);
      rot_b    = 2'(2 * m) + ((fmt_b_i == FP8_E5M2) ? 2'd1 : 2'd0);
      pred_a_o = res_add(pred_a_o, res_rot(raw_res(a_i[8*m+:7], fmt_a_i), rot_a));
      pred_b_o = res_add(pred_b_o, res_rot(raw_res(b_i[8*m+:7], fmt_b_i), rot_b));
    end
  end

  // ---------------------------------------------------------------------------
  // S2: product prediction from the array's operands (element m: multiplicand
  // bits [O+3:O], digits 3m .. 3m + 2 of this half, d0 + 4 d1 + 16 d2)
  // ---------------------------------------------------------------------------
  res_t pred_mul;
  res_t pred_mul_s3;
  res_t pred_mul_s4;

  function automatic res_t digit_res(logic n, logic o, logic t, logic [1:0] rot);
    res_t v;
    v = o ? 4'h1 : (t ? 4'h2 : 4'h0);
    v = res_rot(v, rot);
    return n ? res_neg(v) : v;
  endfunction

  always_comb begin
    pred_mul = 4'h0;
    for (int unsigned m = 0; m < 4; m++) begin
      res_t ra;
      res_t rb;
      ra = res4(mcand_i[MC_OFS+6*m+:4]);
      rb = 4'h0;
      for (int unsigned d = 0; d < 3; d++) begin
        rb = res_add(rb, digit_res(neg_i[DIG_OFS+3*m+d], one_i[DIG_OFS+3*m+d], two_i[DIG_OFS+3*m+d],
                                   2'(2 * d)));
      end
      pred_mul = res_add(pred_mul, res_mul(ra, rb));
    end
  end

  always_ff @(posedge clk) begin
    if (en_i[2]) pred_mul_s3 <= pred_mul;
    if (en_i[3]) pred_mul_s4 <= pred_mul_s3;
  end

  // ---------------------------------------------------------------------------
  // S3: residue of the products (2^12 = 1) and the prediction of the sum
  // ---------------------------------------------------------------------------
  res_t prod_res;
  res_t pred_sum;
  res_t prod_res_s4;
  res_t pred_sum_s4;

  always_comb begin
    prod_res = 4'h0;
    pred_sum = 4'h0;
    for (int unsigned m = 0; m < 4; m++) begin
      res_t rp;
      res_t rx;
      rp       = res_add(res4(prod_i[m][3:0]), res4(prod_i[m][7:4]));  // 16 = 1
      rx       = res_rot(rp, pos_i[m][1:0]);
      prod_res = res_add(prod_res, rp);
      pred_sum = res_add(pred_sum, pneg_i[m] ? res_sub(4'h3, rx) : rx);
    end
  end

  always_ff @(posedge clk) begin
    if (en_i[3]) begin
      prod_res_s4 <= prod_res;
      pred_sum_s4 <= pred_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // S4: checks, and the residue of the adder's product term
  // ---------------------------------------------------------------------------
  res_t r1_res;
  res_t r2_res;
  res_t rows_res;
  res_t x_res;
  logic mul_taken;
  logic sum_taken;
  logic mul_err;
  logic sum_err;

  ogv_residue15 #(
      .WIDTH(RW)
  ) u_r1 (
      .data_i(r1_i),
      .res_o (r1_res)
  );

  ogv_residue15 #(
      .WIDTH(RW)
  ) u_r2 (
      .data_i(r2_i),
      .res_o (r2_res)
  );

  assign rows_res = res_add(r1_res, r2_res);

  ogv_fp_res_chk u_chk_prod (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (en_i[4]),
      .inj_i      (inj_i),
      .pred_i     (pred_mul_s4),
      .obs_i      (prod_res_s4),
      .inj_taken_o(mul_taken),
      .err_o      (mul_err)
  );

  ogv_fp_res_chk u_chk_sum (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (en_i[4]),
      .inj_i      (inj_i),
      .pred_i     (pred_sum_s4),
      .obs_i      (rows_res),
      .inj_taken_o(sum_taken),
      .err_o      (sum_err)
  );

  logic unused;
  assign unused      = ^{a_i[31], a_i[23], a_i[15], a_i[7], b_i[31], b_i[23], b_i[15], b_i[7]};
  assign inj_taken_o = mul_taken | sum_taken;
  assign err_o       = mul_err | sum_err;

  // X = (r1 + r2) 2^L + n (2^L - 2^(L + 66)) - d, d = 1 when the addend is
  // added; 2^k = 2^(k mod 4) mod 15.
  localparam logic [1:0] ROT_L = 2'(DOT_LSB);
  localparam res_t POW_L = res_t'(1 << ROT_L);
  localparam res_t POW_H = res_t'(1 << 2'(DOT_LSB + 66));
  localparam res_t NEG_K = res_sub(POW_L, POW_H);

  always_comb begin
    res_t rn;
    rn    = res_mul(4'(nneg_i), NEG_K);
    x_res = res_add(res_rot(rows_res, ROT_L), rn);
    if (!eff_sub_i) x_res = res_sub(x_res, 4'h1);
  end

  always_ff @(posedge clk) begin
    if (en_i[4]) x_res_o <= x_res;
  end

endmodule
