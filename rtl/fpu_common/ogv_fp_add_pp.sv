// ogv_fp_add_pp: parallel-prefix (Kogge-Stone) compound adder.
// Function : sum_o = a_i + b_i and sum_inc_o = a_i + b_i + 1, both modulo
//            2^WIDTH, from one prefix tree. kill_i[k] = 1 removes the carry out
//            of bit k, which splits the adder into independent segments (the
//            split-mode product uses it); sum_inc_o is only meaningful with
//            kill_i = 0. cout_o is the carry out of the top bit (cin = 0).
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

  logic [WIDTH-1:0]            half_sum;  // bitwise propagate
  logic [ LEVELS:0][WIDTH-1:0] grp_g;  // group generate, span 2^l
  logic [ LEVELS:0][WIDTH-1:0] grp_p;  // group propagate, span 2^l
  logic [WIDTH-1:0]            carry0;  // carry into each bit, carry-in 0
  logic [WIDTH-1:0]            carry1;  // carry into each bit, carry-in 1

  assign half_sum = a_i ^ b_i;
  assign grp_g[0] = a_i & b_i & ~kill_i;
  assign grp_p[0] = half_sum & ~kill_i;

  for (genvar l = 0; l < LEVELS; l++) begin : g_lvl
    localparam int unsigned D = 1 << l;
    for (genvar i = 0; i < WIDTH; i++) begin : g_bit
      if (i >= D) begin : g_merge
        assign grp_g[l+1][i] = grp_g[l][i] | (grp_p[l][i] & grp_g[l][i-D]);
        assign grp_p[l+1][i] = grp_p[l][i] & grp_p[l][i-D];
      end else begin : g_pass
        assign grp_g[l+1][i] = grp_g[l][i];
        assign grp_p[l+1][i] = grp_p[l][i];
      end
    end
  end

  assign carry0    = {grp_g[LEVELS][WIDTH-2:0], 1'b0};
  assign carry1    = {grp_g[LEVELS][WIDTH-2:0] | grp_p[LEVELS][WIDTH-2:0], 1'b1};
  assign sum_o     = half_sum ^ carry0;
  assign sum_inc_o = half_sum ^ carry1;
  assign cout_o    = grp_g[LEVELS][WIDTH-1];

endmodule
