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
//            FDOT4 mode (dot_i, with split_i): element m of half h at bit
//            O = 32h + 6m of both fields (digits 16h + 3m .. 16h + 3m + 2);
//            each of its rows sees only multiplicand bits [O+3:O] and keeps
//            bits [64h+12m+11 : 2j+O], its negation bit at 2j + O, so the
//            element's product lands in the 12-bit slot at 64h + 12m (the
//            tree kills the carry into every slot).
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
    input  logic            dot_i,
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
    // FDOT4: element of this digit (none for digits 12 to 15 and 28).
    localparam int unsigned DJ = HI_ROW ? j - SPLIT_DIG : j;
    localparam bit DOT_ROW = (DJ < 12);
    localparam int unsigned DOT_O = (HI_ROW ? HALF : 0) + 6 * (DJ / 3);
    localparam int unsigned DOT_TOP = 2 * DOT_O + 11;
    localparam logic [MC_W-1:0] DOT_MC = DOT_ROW ? (MC_W'(4'hF) << DOT_O) : '0;
    localparam logic [PW-1:0] DOT_MASK = DOT_ROW ?
        (({PW{1'b1}} >> (PW - 1 - DOT_TOP)) & ({PW{1'b1}} << (2 * j + DOT_O))) : '0;
    logic [ MC_W-1:0] mc_row;
    logic [MAG_W-1:0] mag;
    logic [   PW-1:0] row_mask;

    if (HI_ROW) begin : g_hi
      assign mc_row   = dot_i ? (mcand_i & DOT_MC) : mc_hi_rows;
      // Split: bits below 2j + 32 belong to the low product; drop them.
      assign row_mask = dot_i ? DOT_MASK : (split_i ? ({PW{1'b1}} << (2 * j + HALF)) : '1);
    end else begin : g_lo
      assign mc_row   = dot_i ? (mcand_i & DOT_MC) : mc_lo_rows;
      assign row_mask = dot_i ? DOT_MASK : lo_mask;
    end
    assign mag       = two_i[j] ? {mc_row, 1'b0} : (one_i[j] ? {1'b0, mc_row} : '0);
    assign rows_o[j] = ({{(PW - MAG_W) {neg_i[j]}}, neg_i[j] ? ~mag : mag} << (2 * j)) & row_mask;
  end

  // Negation bits (+1 of each negative row) at bit 2j; in split mode those of
  // the high rows move to bit 2j + 32. The loop only places bits.
  always_comb begin
    neg_bits = '0;
    for (int unsigned j = 0; j < NDIG; j++) begin
      if (j < SPLIT_DIG) begin
        neg_bits[2*j] = neg_i[j] & !dot_i;
      end else begin
        neg_bits[2*j]      = neg_i[j] & !split_i;
        neg_bits[2*j+HALF] = neg_i[j] & split_i & !dot_i;
      end
    end
    // FDOT4: the negation bit of a row moves to the row's start 2j + O.
    for (int unsigned j = 0; j < NDIG; j++) begin
      int unsigned dj;
      dj = (j >= SPLIT_DIG) ? j - SPLIT_DIG : j;
      if (dj < 12) begin
        neg_bits[2*j+((j>=SPLIT_DIG)?HALF:0)+6*(dj/3)] =
            neg_bits[2*j+((j>=SPLIT_DIG)?HALF:0)+6*(dj/3)] | (neg_i[j] & dot_i);
      end
    end
  end

  assign rows_o[NDIG] = neg_bits;

endmodule
