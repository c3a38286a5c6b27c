// ogv_lzc: leading-zero counter.
// Function : cnt_o = number of zero bits above the most significant one of
//            data_i (WIDTH when data_i is zero); zero_o = data_i is zero.
//            Balanced tree: the word is padded with zeros below the LSB to a
//            power of two (the leading one, when present, is in data_i); each
//            node merges its upper and lower halves (upper has a one:
//            {0, upper count}; else {1, lower count}).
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
  logic [TW-1:0] tree_cnt;

  if (P > WIDTH) begin : g_pad
    assign data_pad = {data_i, {(P - WIDTH) {1'b0}}};
  end else begin : g_nopad
    assign data_pad = data_i;
  end

  // Level l has P >> l nodes; node n covers data_pad[(n+1)*2^l-1 : n*2^l].
  // valid: the node holds a one; cnt: leading zeros within the node (l bits).
  for (genvar l = 0; l <= LEVELS; l++) begin : g_lvl
    localparam int unsigned NN = P >> l;
    localparam int unsigned CW = (l > 0) ? l : 1;
    logic [NN-1:0] valid;
    if (l == 0) begin : g_leaf
      assign valid = data_pad;
    end else begin : g_merge
      logic [NN-1:0][CW-1:0] cnt;
      for (genvar n = 0; n < NN; n++) begin : g_node
        logic up_v;
        assign up_v        = g_lvl[l-1].valid[2*n+1];
        assign valid[n]    = up_v || g_lvl[l-1].valid[2*n];
        // Upper bit of the merged count: the upper half is all zeros.
        assign cnt[n][l-1] = !up_v;
        if (l > 1) begin : g_low
          assign cnt[n][l-2:0] = up_v ? g_lvl[l-1].g_merge.cnt[2*n+1][l-2:0]
                                      : g_lvl[l-1].g_merge.cnt[2*n][l-2:0];
        end
      end
    end
  end

  if (LEVELS > 0) begin : g_cnt
    assign tree_cnt = g_lvl[LEVELS].g_merge.cnt[0];
  end else begin : g_cnt1
    assign tree_cnt = '0;
  end
  assign zero_o = !g_lvl[LEVELS].valid[0];
  assign cnt_o  = zero_o ? CNT_W'(WIDTH) : CNT_W'(tree_cnt);

endmodule
