// ogv_residue15: residue modulo 15 of an unsigned word.
// Function : data_i is split into 4-bit digits (zero-extended to a multiple of
//            4 bits); since 16 = 1 mod 15 the residue is the sum of the digits
//            mod 15, formed by a balanced tree of 4-bit end-around-carry
//            adders. Inside the tree 4'hF and 4'h0 both stand for zero; res_o
//            is normalized, so residue 0 is always 4'h0 (never 4'hF).
// Latency  : combinational, ceil(log2(digits)) adder levels.
// Handshake: none.
module ogv_residue15 #(
    parameter int unsigned WIDTH = 64
) (
    // operand
    input  logic [WIDTH-1:0] data_i,
    // residue
    output logic [      3:0] res_o
);

  localparam int unsigned NDIG = (WIDTH + 3) / 4;
  localparam int unsigned LEVELS = (NDIG > 1) ? $clog2(NDIG) : 0;
  localparam int unsigned PAD_W = 4 * NDIG;

  if (WIDTH < 1) begin : g_chk
    $fatal(1, "ogv_residue15: WIDTH must be at least 1");
  end

  // Digits remaining after l levels of pairwise addition: ceil(NDIG / 2^l).
  // Closed form without a loop: the elaborator also evaluates the localparams
  // of the branch not taken at level 0, where l - 1 wraps to 2^32 - 1, and a
  // loop up to l would run to its constant-evaluation step limit there in
  // every instance.
  function automatic int unsigned ndig_at(int unsigned l);
    return (l < 32) ? ((NDIG + (1 << l) - 1) >> l) : 1;
  endfunction

  // a + b mod 15 for a, b in 0..15 (15 = 0): the carry out is added back in;
  // the result is again in 0..15 with no second carry.
  function automatic logic [3:0] add15(logic [3:0] a, logic [3:0] b);
    logic [4:0] s;
    s = {1'b0, a} + {1'b0, b};
    return s[3:0] + {3'b000, s[4]};
  endfunction

  logic [PAD_W-1:0] data_pad;

  assign data_pad = PAD_W'(data_i);

  // Level l holds ndig_at(l) partial residues; odd ones out pass through.
  for (genvar l = 0; l <= LEVELS; l++) begin : g_lvl
    localparam int unsigned NN = ndig_at(l);
    logic [NN-1:0][3:0] node;
    if (l == 0) begin : g_digits
      assign node = data_pad;
    end else begin : g_add
      localparam int unsigned NIN = ndig_at(l - 1);
      for (genvar d = 0; d < NN; d++) begin : g_node
        if (2 * d + 1 < NIN) begin : g_pair
          assign node[d] = add15(g_lvl[l-1].node[2*d], g_lvl[l-1].node[2*d+1]);
        end else begin : g_pass
          assign node[d] = g_lvl[l-1].node[2*d];
        end
      end
    end
  end

  assign res_o = (g_lvl[LEVELS].node[0] == 4'hF) ? 4'h0 : g_lvl[LEVELS].node[0];

endmodule
