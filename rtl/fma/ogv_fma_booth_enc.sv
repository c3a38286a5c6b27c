// ogv_fma_booth_enc: radix-4 Booth recoding of the multiplier (stage S1).
// Function : digit j of the unsigned multiplier field mplier_i (bit -1 = 0)
//            is -2*b[2j+1] + b[2j] + b[2j-1] in {-2, -1, 0, +1, +2}, given as
//            neg (digit below zero), one (|digit| = 1) and two (|digit| = 2).
//            The top bit of the field must be zero so the last digit is not
//            negative. NDIG digits cover 2*NDIG multiplier bits.
// Latency  : combinational.
// Handshake: none.
module ogv_fma_booth_enc #(
    parameter int unsigned NDIG = 29
) (
    // multiplier field
    input  logic [2*NDIG-1:0] mplier_i,
    // recoded digits
    output logic [  NDIG-1:0] neg_o,
    output logic [  NDIG-1:0] one_o,
    output logic [  NDIG-1:0] two_o
);

  logic [2*NDIG:0] bits;  // multiplier with bit -1 at index 0
  logic [NDIG-1:0] b_hi;  // bit 2j+1 of the multiplier, per digit
  logic [NDIG-1:0] b_mid;  // bit 2j
  logic [NDIG-1:0] b_lo;  // bit 2j-1

  if (NDIG < 1) begin : g_chk
    $fatal(1, "ogv_fma_booth_enc: NDIG must be at least 1");
  end

  assign bits = {mplier_i, 1'b0};

  // Wiring only: the three bits of each digit gathered into one word each.
  always_comb begin
    for (int unsigned j = 0; j < NDIG; j++) begin
      b_hi[j]  = bits[2*j+2];
      b_mid[j] = bits[2*j+1];
      b_lo[j]  = bits[2*j];
    end
  end

  assign one_o = b_mid ^ b_lo;
  assign two_o = (b_hi & ~b_mid & ~b_lo) | (~b_hi & b_mid & b_lo);
  assign neg_o = b_hi & ~(b_mid & b_lo);

endmodule
