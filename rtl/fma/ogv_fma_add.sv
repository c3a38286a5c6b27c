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
// Latency  : combinational.
// Handshake: none.
module ogv_fma_add #(
    parameter  int unsigned PREC = 53,
    localparam int unsigned WF   = 3 * PREC + 2,
    localparam int unsigned SHW  = $clog2(WF + 1)
) (
    // operands
    input  logic [2*PREC-1:0] prod_i,
    input  logic [    WF-1:0] add_i,
    input  logic              sticky_i,
    input  logic              eff_sub_i,
    // result
    output logic [    WF-1:0] mag_o,
    output logic              neg_o,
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

  if (PREC < 2) begin : g_chk
    $fatal(1, "ogv_fma_add: PREC must be at least 2");
  end

  assign op_x     = {{(AW - 2 * PREC) {1'b0}}, prod_i};
  assign op_y     = eff_sub_i ? ~{1'b0, add_i} : {1'b0, add_i};
  assign carry_in = eff_sub_i & !sticky_i;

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

  always_comb begin
    neg_o = carry_in & sum1[AW-1];
    if (neg_o) begin
      mag_o = ~sum0[WF-1:0];
    end else if (carry_in) begin
      mag_o = sum1[WF-1:0];
    end else begin
      mag_o = sum0[WF-1:0];
    end
    // The count includes the sign bit above the field.
    cnt_sel = neg_o ? cnt_neg : cnt_pos;
    lza_o   = (cnt_sel == '0) ? '0 : SHW'(cnt_sel - CNT_W'(1));
  end

endmodule
