// ogv_fma_mul_pp: split-mode Booth partial products (stage S2).
// Function : row j = digit j * multiplicand << 2j, two's complement within the
//            product width PW, plus one row of negation bits (+1 of each
//            negative row). Multiplicand field: FP64 significand in [52:0];
//            in split mode the low 24-bit significand in [23:0] and the high
//            one in [55:32]. In split mode the rows of the low multiplier
//            digits (j < SPLIT_DIG) see only the low multiplicand half and are
//            cut off at bit SPLIT_POS; the rows of the high digits see only
//            the high half, with the low half of the row and its negation bit
//            moved to start at bit 2j + 32. The two products then occupy
//            [SPLIT_POS-1:0] and [PW-1:SPLIT_POS] and never interfere (the
//            reduction tree kills the carry into SPLIT_POS).
// Latency  : combinational.
// Handshake: none.
module ogv_fma_mul_pp #(
    parameter  int unsigned NDIG      = 29,
    parameter  int unsigned MC_W      = 56,
    parameter  int unsigned PW        = 116,
    parameter  int unsigned SPLIT_POS = 64,
    parameter  int unsigned SPLIT_DIG = 16,
    localparam int unsigned NROW      = NDIG + 1
) (
    // operands
    input  logic [MC_W-1:0]         mcand_i,
    input  logic [NDIG-1:0]         neg_i,
    input  logic [NDIG-1:0]         one_i,
    input  logic [NDIG-1:0]         two_i,
    input  logic                    split_i,
    // partial-product rows; row NDIG holds the negation bits
    output logic [NROW-1:0][PW-1:0] rows_o
);

  localparam int unsigned HALF = 32;  // multiplicand half boundary
  localparam int unsigned MAG_W = MC_W + 1;

  if (2 * SPLIT_DIG != HALF || PW < 2 * NDIG + MAG_W) begin : g_chk
    $fatal(1, "ogv_fma_mul_pp: inconsistent geometry");
  end

  logic [MC_W-1:0] mcand_lo;
  logic [MC_W-1:0] mcand_hi;
  logic [  PW-1:0] neg_bits;
  logic [  PW-1:0] neg_row;

  assign mcand_lo = {{(MC_W - HALF) {1'b0}}, mcand_i[HALF-1:0]};
  assign mcand_hi = {mcand_i[MC_W-1:HALF], {HALF{1'b0}}};

  for (genvar j = 0; j < NDIG; j++) begin : g_row
    localparam bit HI_ROW = (j >= SPLIT_DIG);
    logic [ MC_W-1:0] mc_sel;
    logic [MAG_W-1:0] mag;
    logic [MAG_W-1:0] row_val;
    logic [   PW-1:0] row_ext;
    logic [   PW-1:0] row_mask;

    // Partial-product suppression: pick the multiplicand half of this row.
    assign mc_sel  = !split_i ? mcand_i : (HI_ROW ? mcand_hi : mcand_lo);
    assign mag     = two_i[j] ? {mc_sel, 1'b0} : (one_i[j] ? {1'b0, mc_sel} : '0);
    assign row_val = neg_i[j] ? ~mag : mag;
    assign row_ext = {{(PW - MAG_W) {neg_i[j]}}, row_val} << (2 * j);

    if (HI_ROW) begin : g_hi
      // Split: bits below 2j + 32 belong to the low product; drop them.
      assign row_mask = split_i ? ({PW{1'b1}} << (2 * j + HALF)) : '1;
    end else begin : g_lo
      // Split: the sign extension stops at the product boundary.
      assign row_mask = split_i ? ~({PW{1'b1}} << SPLIT_POS) : '1;
    end
    assign rows_o[j] = row_ext & row_mask;

    if (HI_ROW) begin : g_neg_hi
      assign neg_bits[2*j] = neg_i[j] & !split_i;
    end else begin : g_neg_lo
      assign neg_bits[2*j] = neg_i[j];
    end
    assign neg_bits[2*j+1] = 1'b0;
  end
  assign neg_bits[PW-1:2*NDIG] = '0;

  // Negation bits of the high rows in split mode, at bit 2j + 32.
  always_comb begin
    neg_row = neg_bits;
    for (int j = SPLIT_DIG; j < NDIG; j++) begin
      if (split_i && neg_i[j]) neg_row[2*j+HALF] = 1'b1;
    end
  end

  assign rows_o[NDIG] = neg_row;

endmodule
