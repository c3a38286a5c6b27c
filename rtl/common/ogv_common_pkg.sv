// ogv_common_pkg: constants and elaboration-time functions of the common cells.
// Function : (72,64) Hsiao SECDED code definition (column of every data bit),
//            ASAP7 macro shape tables and the shape selection used by the RAM
//            wrappers.
// Latency  : none (definitions only).
// Handshake: none.
package ogv_common_pkg;

  // ---------------------------------------------------------------------------
  // SECDED (72,64), odd-weight-column (Hsiao) code.
  // Check bit j covers data bit i when bit j of column i is set. Data columns:
  // the 56 weight-3 8-bit values in ascending numerical order (data bits 0..55),
  // then the 8 lowest weight-5 values in ascending numerical order (bits
  // 56..63). Check bit j has column (1 << j). Every column is distinct and of
  // odd weight, so a single error gives an odd syndrome equal to its column and
  // a double error an even, nonzero syndrome.
  // ---------------------------------------------------------------------------
  localparam int unsigned SECDED_DATA_W = 64;
  localparam int unsigned SECDED_CHECK_W = 8;

  function automatic int unsigned popcount8(int unsigned v);
    int unsigned n;
    n = 0;
    for (int b = 0; b < 8; b++) n += (v >> b) & 1;
    return n;
  endfunction

  // The columns of all data bits (column i in bits [8i +: 8]) and the row
  // masks of all check bits (row j in bits [64j +: 64]), one flat word each.
  typedef logic [SECDED_DATA_W*SECDED_CHECK_W-1:0] secded_table_t;

  // Column of every data bit: the weight-3 values, then the weight-5 values,
  // each in ascending order, until all data bits have one.
  function automatic secded_table_t secded_col_table();
    secded_table_t t;
    int unsigned   k;
    t = '0;
    k = 0;
    for (int unsigned w = 3; w <= 5; w += 2) begin
      for (int unsigned v = 0; v < 256; v++) begin
        if (popcount8(v) == w && k < SECDED_DATA_W) begin
          t[SECDED_CHECK_W*k+:SECDED_CHECK_W] = v[SECDED_CHECK_W-1:0];
          k++;
        end
      end
    end
    return t;
  endfunction

  // Row mask of every check bit: the data bits whose column has that bit.
  function automatic secded_table_t secded_row_table(secded_table_t cols);
    secded_table_t t;
    t = '0;
    for (int unsigned j = 0; j < SECDED_CHECK_W; j++) begin
      for (int unsigned i = 0; i < SECDED_DATA_W; i++) begin
        t[SECDED_DATA_W*j+i] = cols[SECDED_CHECK_W*i+j];
      end
    end
    return t;
  endfunction

  // The tables are package constants, evaluated once for the whole design;
  // every encoder and decoder instance selects from them instead of
  // searching the 8-bit values again.
  localparam secded_table_t SECDED_COLS = secded_col_table();
  localparam secded_table_t SECDED_ROWS = secded_row_table(SECDED_COLS);

  function automatic logic [SECDED_CHECK_W-1:0] secded_col(int unsigned idx);
    return (idx < SECDED_DATA_W) ? SECDED_COLS[SECDED_CHECK_W*idx+:SECDED_CHECK_W] : '0;
  endfunction

  // Row mask of check bit j: the data bits it covers.
  function automatic logic [SECDED_DATA_W-1:0] secded_row(logic [2:0] j);
    return SECDED_ROWS[SECDED_DATA_W*j+:SECDED_DATA_W];
  endfunction

  // ---------------------------------------------------------------------------
  // ASAP7 macro shapes. A RAM wrapper above the flop threshold (or forced)
  // composes one shape in depth (rows) and width (columns); the shape chosen is
  // the one with the fewest total macro bits, then the fewest macros.
  // ---------------------------------------------------------------------------
  localparam int unsigned FLOP_MAX_BITS = 4096;

  // 1RW single-port fakeram7 shapes (ce_in, we_in, addr_in, wd_in, rd_out).
  localparam int unsigned N_SP_SHAPES = 9;
  localparam int unsigned SP_DEPTH[N_SP_SHAPES] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int unsigned SP_WIDTH[N_SP_SHAPES] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};

  // 1R1W fakeregfile shapes (wen_in, waddr_in, wdata_in, wmask_in, ren_in,
  // raddr_in, rdata_out).
  localparam int unsigned N_RF_SHAPES = 3;
  localparam int unsigned RF_DEPTH[N_RF_SHAPES] = '{32, 64, 128};
  localparam int unsigned RF_WIDTH[N_RF_SHAPES] = '{46, 64, 64};

  function automatic int unsigned ceil_div(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  // Index of the chosen shape; rf selects the 1R1W table.
  function automatic int unsigned pick_shape(bit rf, int unsigned width, int unsigned depth);
    int unsigned     best;
    longint unsigned best_bits;
    int unsigned     best_cnt;
    int unsigned     n;
    best      = 0;
    best_bits = 64'hFFFF_FFFF_FFFF_FFFF;
    best_cnt  = 32'hFFFF_FFFF;
    n         = rf ? N_RF_SHAPES : N_SP_SHAPES;
    for (int unsigned s = 0; s < n; s++) begin
      int unsigned     d;
      int unsigned     w;
      int unsigned     cnt;
      longint unsigned bits;
      d    = rf ? RF_DEPTH[s] : SP_DEPTH[s];
      w    = rf ? RF_WIDTH[s] : SP_WIDTH[s];
      cnt  = ceil_div(depth, d) * ceil_div(width, w);
      bits = longint'(cnt) * d * w;
      if (bits < best_bits || (bits == best_bits && cnt < best_cnt)) begin
        best      = s;
        best_bits = bits;
        best_cnt  = cnt;
      end
    end
    return best;
  endfunction

endpackage
