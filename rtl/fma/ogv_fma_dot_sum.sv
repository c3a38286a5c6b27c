// ogv_fma_dot_sum: FDOT4 products and their exact fixed-point sum (stage S3).
// Function : the four FP8 products of one 32-bit half from the multiplier's
//            last two carry-save rows: product m is the sum of the rows' slot
//            at 64 HALF + 12m modulo 2^8 (the tree killed the carries into the
//            slots, and a product of two 4-bit significands is below 2^8).
//            Each product is shifted left by its position e (0 to 60) into a
//            66-bit field, complemented when negative, and the four rows are
//            reduced to two carry-save rows: r1 + r2 = S + n (2^66 - 1) with
//            S the signed sum in units of 2^-34 and n the negative products
//            (the adder adds the constant that removes n and the bias).
// Latency  : combinational (registered by the lane at the end of S3).
// Handshake: none.
module ogv_fma_dot_sum #(
    parameter  int unsigned HALF = 0,    // 0: low half (wide path), 1: high half
    parameter  int unsigned PW   = 116,  // multiplier product width
    localparam int unsigned XW   = 66,   // shifted product field
    localparam int unsigned RW   = 68    // carry-save rows of the sum
) (
    // multiplier carry-save rows (S3)
    input  logic [PW-1:0]      rows_i[2],
    // product positions and signs (registered from S1)
    input  logic [   3:0][5:0] pos_i,
    input  logic [   3:0]      neg_i,
    // products (residue check) and the carry-save sum
    output logic [   3:0][7:0] prod_o,
    output logic [RW-1:0]      r1_o,
    output logic [RW-1:0]      r2_o
);

  localparam int unsigned BASE = 64 * HALF;

  if (HALF > 1 || PW < 112) begin : g_chk
    $fatal(1, "ogv_fma_dot_sum: HALF must be 0 or 1, PW at least 112");
  end

  logic [RW-1:0] term[4];
  logic [RW-1:0] sum [2];

  // The slot adds are the multiplier's carry-propagate adds of the FDOT4
  // products (8 bits each, beside the 116-bit one).
  for (genvar m = 0; m < 4; m++) begin : g_prod
    logic [XW-1:0] shifted;
    logic [XW-1:0] signed_row;  // complemented within the 66-bit field
    assign prod_o[m]  = rows_i[0][BASE+12*m+:8] + rows_i[1][BASE+12*m+:8];
    assign shifted    = XW'(prod_o[m]) << pos_i[m];
    assign signed_row = neg_i[m] ? ~shifted : shifted;
    assign term[m]    = RW'(signed_row);
  end

  // Four rows to two (two 3:2 levels); nothing falls off the top: the sum of
  // the rows is below 2^68.
  ogv_fma_csa_tree #(
      .W   (RW),
      .NIN (4),
      .NOUT(2)
  ) u_tree (
      .rows_i    (term),
      .cin_kill_i('0),
      .rows_o    (sum)
  );

  assign r1_o = sum[0];
  assign r2_o = sum[1];

endmodule
