// ogv_fma_add: significand adder with leading-zero anticipation (stage S4).
// Function : adds the product (2*PREC bits, bottom of the WF-bit field) and
//            the aligned addend, or subtracts the addend (eff_sub_i), and
//            returns the magnitude mag_o with neg_o set when the addend was
//            the larger (the result takes the addend's sign). Subtraction
//            uses one compound parallel-prefix adder: with r = prod + ~add,
//            prod - add = r + 1 when it is not negative, else add - prod = ~r,
//            so no comparison of the operands is needed. When the aligner's
//            sticky bit is set the +1 is left out (the addend is below the
//            product's LSB, so the result is positive and the sticky bit stays
//            set). Two anticipators run in parallel with the adder (with and
//            without the +1); the one matching the chosen magnitude gives
//            lza_o, the leading-zero count of mag_o or one less.
//            FDOT4 (dot_i): the product term is the signed FP8 sum in
//            carry-save rows at field bit DOT_LSB; the sum D is X + Y + 1 in
//            both directions, neg_o its sign; with the aligner's sticky bit
//            (addend bits below the field) the magnitude is |D| or |D| - 1 as
//            the sticky bit lies towards zero or away from it (FMA lane
//            chapter, Four-way FP8 dot product).
// Latency  : combinational.
// Handshake: none.
module ogv_fma_add #(
    parameter  int unsigned PREC    = 53,
    parameter  int unsigned WF      = 3 * PREC + 2,
    parameter  int unsigned SHW     = $clog2(WF + 1),
    parameter  int unsigned DOT_LSB = 67,              // field bit of the sum's unit 2^-34
    localparam int unsigned DRW     = 68               // FDOT4 carry-save row width
) (
    // operands
    input  logic [2*PREC-1:0] prod_i,
    input  logic [    WF-1:0] add_i,
    input  logic              sticky_i,
    input  logic              eff_sub_i,
    // FDOT4 product term (dot_i low for the other operations)
    input  logic              dot_i,
    input  logic [   DRW-1:0] dot_r1_i,
    input  logic [   DRW-1:0] dot_r2_i,
    input  logic [       2:0] dot_nneg_i,
    input  logic              dot_zero_i,  // the FP8 sum is zero (ogv_fma_dot_zero)
    // result
    output logic [    WF-1:0] mag_o,
    output logic              neg_o,
    output logic              toward_o,    // FDOT4: magnitude one less, sticky towards zero
    output logic [   SHW-1:0] lza_o
);

  localparam int unsigned AW = WF + 1;  // one sign bit above the field
  localparam int unsigned CNT_W = $clog2(AW + 2);

  logic [   AW-1:0] op_x;
  logic [   AW-1:0] op_y;
  logic             carry_in;
  logic [   AW-1:0] sum0;
  logic [   AW-1:0] sum1;
  logic             cout_unused;
  logic [CNT_W-1:0] cnt_pos;
  logic [CNT_W-1:0] cnt_neg;
  logic [CNT_W-1:0] cnt_sel;
  logic [   AW-1:0] fma_y;
  logic [   AW-1:0] dot_k;
  logic [   AW-1:0] dot_rows    [3];
  logic [   AW-1:0] dot_ops     [2];

  if (PREC < 2 || WF < 3 * PREC + 2 || DOT_LSB + DRW > AW || (1 << SHW) <= WF + 1) begin : g_chk
    $fatal(1, "ogv_fma_add: PREC, WF, SHW or DOT_LSB out of range");
  end

  // FDOT4: X = S * 2^DOT_LSB - d (d = 1 for an added addend) is the rows
  // (dot_r1_i + dot_r2_i = S + n (2^66 - 1), n = dot_nneg_i) at DOT_LSB plus
  // the constant n * 2^DOT_LSB - n * 2^(DOT_LSB + 66) - d, which removes the
  // complemented rows' bias; with Y = C or ~C the sum is then
  // D = X + Y + 1 in both directions.
  function automatic logic [AW-1:0] dot_const(logic [2:0] n, logic dec);
    logic [AW-1:0] k;
    k = (AW'(n) << DOT_LSB) - (AW'(n) << (DOT_LSB + 66));
    return dec ? k - AW'(1) : k;
  endfunction

  always_comb begin
    case ({
      dot_nneg_i, !eff_sub_i
    })
      4'b000_0: dot_k = dot_const(3'd0, 1'b0);
      4'b000_1: dot_k = dot_const(3'd0, 1'b1);
      4'b001_0: dot_k = dot_const(3'd1, 1'b0);
      4'b001_1: dot_k = dot_const(3'd1, 1'b1);
      4'b010_0: dot_k = dot_const(3'd2, 1'b0);
      4'b010_1: dot_k = dot_const(3'd2, 1'b1);
      4'b011_0: dot_k = dot_const(3'd3, 1'b0);
      4'b011_1: dot_k = dot_const(3'd3, 1'b1);
      4'b100_0: dot_k = dot_const(3'd4, 1'b0);
      default:  dot_k = dot_const(3'd4, 1'b1);
    endcase
  end

  assign fma_y       = eff_sub_i ? ~{1'b0, add_i} : {1'b0, add_i};

  // FDOT4: the sum's rows (positive, below bit DOT_LSB + 68), the constant
  // and the addend reduced to two operands.
  assign dot_rows[0] = AW'(dot_r1_i) << DOT_LSB;
  assign dot_rows[1] = AW'(dot_r2_i) << DOT_LSB;
  assign dot_rows[2] = dot_k;

  logic [AW-1:0] dot_s1;
  logic [AW-1:0] dot_c1;

  assign dot_s1 = dot_rows[0] ^ dot_rows[1] ^ dot_rows[2];
  assign dot_c1     = ((dot_rows[0] & dot_rows[1]) | (dot_rows[0] & dot_rows[2]) |
                       (dot_rows[1] & dot_rows[2])) << 1;
  assign dot_ops[0] = dot_s1 ^ dot_c1 ^ fma_y;
  assign dot_ops[1] = ((dot_s1 & dot_c1) | (dot_s1 & fma_y) | (dot_c1 & fma_y)) << 1;

  assign op_x = dot_i ? dot_ops[0] : {{(AW - 2 * PREC) {1'b0}}, prod_i};
  assign op_y = dot_i ? dot_ops[1] : fma_y;
  assign carry_in = dot_i | (eff_sub_i & !sticky_i);

  ogv_fp_add_pp #(
      .WIDTH(AW)
  ) u_add (
      .a_i      (op_x),
      .b_i      (op_y),
      .kill_i   ('0),
      .sum_o    (sum0),
      .sum_inc_o(sum1),
      .cout_o   (cout_unused)
  );

  // Anticipation of prod + y + carry_in (result not negative) and of
  // prod + y (result negative: its leading ones are the leading zeros of ~r).
  ogv_fma_lza #(
      .W(AW)
  ) u_lza_pos (
      .a_i  (op_x),
      .b_i  (op_y),
      .cin_i(carry_in),
      .cnt_o(cnt_pos)
  );

  ogv_fma_lza #(
      .W(AW)
  ) u_lza_neg (
      .a_i  (op_x),
      .b_i  (op_y),
      .cin_i(1'b0),
      .cnt_o(cnt_neg)
  );

  // FDOT4 with the sticky bit (the addend's bits below the field, a value
  // t in (0, 1) field units): the exact sum is D + t (added addend) or
  // D - t (subtracted); when that moves it towards zero the magnitude is
  // |D| - 1 plus the sticky bit: r = D - 1 for D > 0, ~(r + 1) = -D - 1 for
  // D < 0, with the other anticipator (that of r, or of r + 1). An FDOT4
  // sticky bit means |C| < 2^-36 <= |S|, so D is not zero and has the sign
  // of S, unless S = 0: the lane then replaces the result by the addend, and
  // the exact |D| is kept so that the residue checks still hold.
  logic dot_toward;

  assign dot_toward = dot_i & sticky_i & !dot_zero_i & (sum1[AW-1] ^ eff_sub_i);
  assign toward_o   = dot_toward;

  always_comb begin
    neg_o = carry_in & sum1[AW-1];
    if (neg_o) begin
      mag_o = dot_toward ? ~sum1[WF-1:0] : ~sum0[WF-1:0];
    end else if (carry_in && !dot_toward) begin
      mag_o = sum1[WF-1:0];
    end else begin
      mag_o = sum0[WF-1:0];
    end
    // The count includes the sign bit above the field.
    cnt_sel = (neg_o ^ dot_toward) ? cnt_neg : cnt_pos;
    lza_o   = (cnt_sel == '0) ? '0 : SHW'(cnt_sel - CNT_W'(1));
  end

endmodule
