// ogv_lzc: leading-zero counter.
// Function : cnt_o = number of zero bits above the most significant one of
//            data_i (WIDTH when data_i is zero); zero_o = data_i is zero.
//            Balanced tree: the word is padded with zeros below the LSB to a
//            power of two (the leading one, when present, is in data_i); each
//            node merges its upper and lower halves (upper has a one:
//            {0, upper count}; else {1, lower count}). The nodes of a level
//            are stored in bit-reversed order, so that the two halves merged
//            at a level are the upper and lower halves of the previous
//            level's vectors and every level is a word-wide expression.
// Latency  : combinational, log2(WIDTH) mux levels.
// Handshake: none.
module ogv_lzc #(
    parameter  int unsigned WIDTH = 64,
    localparam int unsigned CNT_W = $clog2(WIDTH + 1)
) (
    // operand
    input  logic [WIDTH-1:0] data_i,
    // count
    output logic [CNT_W-1:0] cnt_o,
    output logic             zero_o
);

  localparam int unsigned LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 0;
  localparam int unsigned P = 1 << LEVELS;
  localparam int unsigned TW = (LEVELS > 0) ? LEVELS : 1;

  if (WIDTH < 1) begin : g_chk
    $fatal(1, "ogv_lzc: WIDTH must be at least 1");
  end

  logic [ P-1:0] data_pad;
  logic [ P-1:0] data_rev;  // data_pad in bit-reversed index order
  logic [TW-1:0] tree_cnt;

  if (P > WIDTH) begin : g_pad
    assign data_pad = {data_i, {(P - WIDTH) {1'b0}}};
  end else begin : g_nopad
    assign data_pad = data_i;
  end

  // Wiring only: position s holds bit bitrev(s) of the padded word.
  always_comb begin
    for (int unsigned s = 0; s < P; s++) begin
      int unsigned r;
      r = 0;
      for (int unsigned k = 0; k < LEVELS; k++) begin
        r = r | (((s >> k) & 1) << (LEVELS - 1 - k));
      end
      data_rev[s] = data_pad[r];
    end
  end

  // Level l has NN = P >> l nodes; stored node n merges the previous level's
  // stored nodes n + NN (upper half of the range) and n (lower half).
  // valid: the node holds a one; cnt[k]: bit k of the node's leading-zero
  // count, one word per count bit.
  for (genvar l = 0; l <= LEVELS; l++) begin : g_lvl
    localparam int unsigned NN = P >> l;
    logic [NN-1:0] valid;
    if (l == 0) begin : g_leaf
      assign valid = data_rev;
    end else begin : g_merge
      logic [NN-1:0] up_v;
      logic [NN-1:0] cnt  [l];
      assign up_v     = g_lvl[l-1].valid[2*NN-1:NN];
      assign valid    = up_v | g_lvl[l-1].valid[NN-1:0];
      // Upper bit of the merged count: the upper half is all zeros.
      assign cnt[l-1] = ~up_v;
      for (genvar k = 0; k + 1 < l; k++) begin : g_low
        assign cnt[k] = (up_v & g_lvl[l-1].g_merge.cnt[k][2*NN-1:NN]) |
            (~up_v & g_lvl[l-1].g_merge.cnt[k][NN-1:0]);
      end
    end
  end

  for (genvar k = 0; k < TW; k++) begin : g_cnt
    if (LEVELS > 0) begin : g_bit
      assign tree_cnt[k] = g_lvl[LEVELS].g_merge.cnt[k][0];
    end else begin : g_bit1
      assign tree_cnt[k] = 1'b0;
    end
  end
  assign zero_o = !g_lvl[LEVELS].valid[0];
  assign cnt_o  = zero_o ? CNT_W'(WIDTH) : CNT_W'(tree_cnt);

endmodule
