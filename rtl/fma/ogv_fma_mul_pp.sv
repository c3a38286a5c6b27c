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
    input  logic [MC_W-1:0] mcand_i,
    input  logic [NDIG-1:0] neg_i,
    input  logic [NDIG-1:0] one_i,
    input  logic [NDIG-1:0] two_i,
    input  logic            split_i,
    // partial-product rows; row NDIG holds the negation bits
    output logic [  PW-1:0] rows_o [NROW]
);

  localparam int unsigned HALF = 32;  // multiplicand half boundary
  localparam int unsigned MAG_W = MC_W + 1;

  if (2 * SPLIT_DIG != HALF || PW < 2 * NDIG + MAG_W) begin : g_chk
    $fatal(1, "ogv_fma_mul_pp: inconsistent geometry");
  end

  logic [MC_W-1:0] mcand_lo;
  logic [MC_W-1:0] mcand_hi;
  logic [MC_W-1:0] mc_lo_rows;  // multiplicand seen by the low-digit rows
  logic [MC_W-1:0] mc_hi_rows;  // multiplicand seen by the high-digit rows
  logic [  PW-1:0] lo_mask;  // row bits kept by the low-digit rows
  logic [  PW-1:0] neg_bits;

  // Partial-product suppression: in split mode each row sees one half of the
  // multiplicand only.
  assign mcand_lo   = {{(MC_W - HALF) {1'b0}}, mcand_i[HALF-1:0]};
  assign mcand_hi   = {mcand_i[MC_W-1:HALF], {HALF{1'b0}}};
  assign mc_lo_rows = split_i ? mcand_lo : mcand_i;
  assign mc_hi_rows = split_i ? mcand_hi : mcand_i;
  // Split: the sign extension of the low rows stops at the product boundary.
  assign lo_mask    = split_i ? ~({PW{1'b1}} << SPLIT_POS) : '1;

  for (genvar j = 0; j < NDIG; j++) begin : g_row
    localparam bit HI_ROW = (j >= SPLIT_DIG);
    logic [MAG_W-1:0] mag;
    logic [   PW-1:0] row_mask;

    if (HI_ROW) begin : g_hi
      assign mag      = two_i[j] ? {mc_hi_rows, 1'b0} : (one_i[j] ? {1'b0, mc_hi_rows} : '0);
      // Split: bits below 2j + 32 belong to the low product; drop them.
      assign row_mask = split_i ? ({PW{1'b1}} << (2 * j + HALF)) : '1;
    end else begin : g_lo
      assign mag      = two_i[j] ? {mc_lo_rows, 1'b0} : (one_i[j] ? {1'b0, mc_lo_rows} : '0);
      assign row_mask = lo_mask;
    end
    assign rows_o[j] = ({{(PW - MAG_W) {neg_i[j]}}, neg_i[j] ? ~mag : mag} << (2 * j)) & row_mask;
  end

  // Negation bits (+1 of each negative row) at bit 2j; in split mode those of
  // the high rows move to bit 2j + 32. The loop only places bits.
  always_comb begin
    neg_bits = '0;
    for (int unsigned j = 0; j < NDIG; j++) begin
      if (j < SPLIT_DIG) begin
        neg_bits[2*j] = neg_i[j];
      end else begin
        neg_bits[2*j]      = neg_i[j] & !split_i;
        neg_bits[2*j+HALF] = neg_i[j] & split_i;
      end
    end
  end

  assign rows_o[NDIG] = neg_bits;

endmodule
