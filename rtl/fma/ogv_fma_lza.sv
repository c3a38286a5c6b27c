// ogv_fma_lza: leading-zero anticipator for the sum of two W-bit operands.
// Function : both operands are extended by one bit below the LSB holding
//            cin_i (so the extended sum is 2 * (a_i + b_i + cin_i)); the
//            leading-digit indicator f of each bit position is formed from
//            the transfer, generate and zero signals of the position, the one
//            above and the one below, and cnt_o counts the zeros above the
//            leading one of f. For the W-bit two's complement sum s, cnt_o is
//            the number of leading sign-equal bits of the extended sum, or one
//            less (never more): for s >= 0 the count of leading zeros, for
//            s < 0 of leading ones. The adder selects the version whose sum
//            equals the magnitude it keeps.
// Latency  : combinational (indicator, then a log-depth leading-zero count).
// Handshake: none.
module ogv_fma_lza #(
    parameter  int unsigned W     = 162,
    localparam int unsigned XW    = W + 1,
    localparam int unsigned CNT_W = $clog2(XW + 1)
) (
    // operands
    input  logic [    W-1:0] a_i,
    input  logic [    W-1:0] b_i,
    input  logic             cin_i,
    // anticipated leading-zero count of the extended sum
    output logic [CNT_W-1:0] cnt_o
);

  logic [XW-1:0] xa;
  logic [XW-1:0] xb;
  logic [XW-1:0] tr;  // transfer (a xor b)
  logic [XW-1:0] gen;  // generate (a and b)
  logic [XW-1:0] zer;  // zero (neither)
  logic [XW-1:0] ind;  // leading-digit indicator
  logic [XW-1:0] tr_up;  // transfer of the position above (0 above the top)
  logic [XW-1:0] gen_dn;  // generate of the position below (0 below the LSB)
  logic [XW-1:0] zer_dn;  // zero of the position below (1 below the LSB)
  logic          ind_zero_unused;

  if (W < 2) begin : g_chk
    $fatal(1, "ogv_fma_lza: W must be at least 2");
  end

  assign xa = {a_i, cin_i};
  assign xb = {b_i, cin_i};
  assign tr = xa ^ xb;
  assign gen = xa & xb;
  assign zer = ~(xa | xb);
  assign tr_up = {1'b0, tr[XW-1:1]};
  assign gen_dn = {gen[XW-2:0], 1'b0};
  assign zer_dn = {zer[XW-2:0], 1'b1};

  assign ind = (tr_up & ((gen & ~zer_dn) | (zer & ~gen_dn))) |
               (~tr_up & ((zer & ~zer_dn) | (gen & ~gen_dn)));

  ogv_lzc #(
      .WIDTH(XW)
  ) u_lzc (
      .data_i(ind),
      .cnt_o (cnt_o),
      .zero_o(ind_zero_unused)
  );

endmodule
