// ogv_fp_add_pp: parallel-prefix (Kogge-Stone) compound adder.
// Function : sum_o = a_i + b_i and sum_inc_o = a_i + b_i + 1, both modulo
//            2^WIDTH, from one prefix tree. kill_i[k] = 1 removes the carry out
//            of bit k, which splits the adder into independent segments (the
//            split-mode product uses it); sum_inc_o is only meaningful with
//            kill_i = 0. cout_o is the carry out of the top bit (cin = 0).
//            Level l merges every position i >= 2^l with position i - 2^l;
//            each level is a word-wide expression on signals of its own.
// Latency  : combinational, log2(WIDTH) prefix levels.
// Handshake: none.
module ogv_fp_add_pp #(
    parameter int unsigned WIDTH = 64
) (
    // operands
    input  logic [WIDTH-1:0] a_i,
    input  logic [WIDTH-1:0] b_i,
    input  logic [WIDTH-1:0] kill_i,
    // results
    output logic [WIDTH-1:0] sum_o,
    output logic [WIDTH-1:0] sum_inc_o,
    output logic             cout_o
);

  localparam int unsigned LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  if (WIDTH < 2) begin : g_chk
    $fatal(1, "ogv_fp_add_pp: WIDTH must be at least 2");
  end

  logic [WIDTH-1:0] half_sum;  // bitwise propagate
  logic [WIDTH-1:0] grp_g_top;  // group generate over all lower bits
  logic [WIDTH-1:0] grp_p_top;  // group propagate over all lower bits
  logic [WIDTH-1:0] carry0;  // carry into each bit, carry-in 0
  logic [WIDTH-1:0] carry1;  // carry into each bit, carry-in 1

  assign half_sum = a_i ^ b_i;

  // Level l: group signals of span 2^(l+1) from those of span 2^l. Positions
  // below 2^l have no partner and keep their group (the shifted-in zeros of
  // the generate and the ones of the propagate leave them unchanged).
  for (genvar l = 0; l < LEVELS; l++) begin : g_lvl
    localparam int unsigned D = 1 << l;
    logic [WIDTH-1:0] g_in;
    logic [WIDTH-1:0] p_in;
    logic [WIDTH-1:0] g_out;
    logic [WIDTH-1:0] p_out;
    if (l == 0) begin : g_first
      assign g_in = a_i & b_i & ~kill_i;
      assign p_in = half_sum & ~kill_i;
    end else begin : g_next
      assign g_in = g_lvl[l-1].g_out;
      assign p_in = g_lvl[l-1].p_out;
    end
    assign g_out = g_in | (p_in & (g_in << D));
    assign p_out = p_in & ((p_in << D) | ~({WIDTH{1'b1}} << D));
  end

  assign grp_g_top = g_lvl[LEVELS-1].g_out;
  assign grp_p_top = g_lvl[LEVELS-1].p_out;
  assign carry0    = {grp_g_top[WIDTH-2:0], 1'b0};
  assign carry1    = {grp_g_top[WIDTH-2:0] | grp_p_top[WIDTH-2:0], 1'b1};
  assign sum_o     = half_sum ^ carry0;
  assign sum_inc_o = half_sum ^ carry1;
  assign cout_o    = grp_g_top[WIDTH-1];

endmodule
