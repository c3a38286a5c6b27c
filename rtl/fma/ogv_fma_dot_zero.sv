// ogv_fma_dot_zero: FDOT4 exact-zero test of the fixed-point sum (stage S4).
// Function : zero_o when the signed sum of the four products is zero, that
//            is when the carry-save rows satisfy r1 + r2 = n (2^66 - 1) (n the
//            negative products, ogv_fma_dot_sum). Tested without a carry
//            chain: x + y = k exactly when, at every bit, x ^ y ^ k equals the
//            carry into the bit that x + y = k implies, the majority-like term
//            (x & y) | ((x | y) & ~k) of the bit below. The rows' sum is below
//            2^68, so the test on 68 bits is exact.
// Latency  : combinational.
// Handshake: none.
module ogv_fma_dot_zero #(
    localparam int unsigned RW = 68
) (
    input  logic [RW-1:0] r1_i,
    input  logic [RW-1:0] r2_i,
    input  logic [   2:0] nneg_i,
    output logic          zero_o
);

  localparam logic [RW-1:0] BIAS1 = (RW'(1) << 66) - RW'(1);
  localparam logic [RW-1:0] BIAS2 = BIAS1 << 1;
  localparam logic [RW-1:0] BIAS3 = (BIAS1 << 1) + BIAS1;
  localparam logic [RW-1:0] BIAS4 = BIAS1 << 2;

  logic [RW-1:0] k;
  logic [RW-1:0] carry;

  always_comb begin
    case (nneg_i)
      3'd0:    k = '0;
      3'd1:    k = BIAS1;
      3'd2:    k = BIAS2;
      3'd3:    k = BIAS3;
      default: k = BIAS4;
    endcase
  end

  assign carry  = ((r1_i & r2_i) | ((r1_i | r2_i) & ~k)) << 1;
  assign zero_o = ((r1_i ^ r2_i ^ k) == carry);

endmodule
