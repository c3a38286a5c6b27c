// ogv_fma_csa_tree: carry-save reduction of NIN rows to NOUT rows.
// Function : levels of 3:2 compressors (full adders written as logic): every
//            group of three rows becomes a sum row and a carry row shifted up
//            one bit; rows left over pass to the next level. The sum of the
//            outputs equals the sum of the inputs modulo 2^W, except that no
//            carry enters a bit whose cin_kill_i bit is set (the split-mode
//            product boundary), so the segments on either side stay exact
//            modulo their own widths.
// Latency  : combinational, one full-adder delay per level.
// Handshake: none.
module ogv_fma_csa_tree #(
    parameter int unsigned W    = 116,
    parameter int unsigned NIN  = 30,
    parameter int unsigned NOUT = 7
) (
    // input rows
    input  logic [W-1:0] rows_i    [ NIN],
    input  logic [W-1:0] cin_kill_i,
    // reduced rows
    output logic [W-1:0] rows_o    [NOUT]
);

  // Rows after l levels. The elaborator also evaluates nrows(l - 1) in the
  // generate branch that level 0 does not take, with l - 1 wrapped to
  // 2^32 - 1: the loop ends when the row count reaches NOUT, so that call
  // costs no more than the last level's.
  function automatic int unsigned nrows(int unsigned l);
    int unsigned n;
    n = NIN;
    for (int unsigned k = 0; k < l && n > NOUT; k++) begin
      n = 2 * (n / 3) + (n % 3);
    end
    return n;
  endfunction

  function automatic int unsigned nlevels();
    int unsigned l;
    l = 0;
    while (nrows(l) > NOUT) l++;
    return l;
  endfunction

  localparam int unsigned LEVELS = nlevels();

  // Carry row of a 3:2 compressor: the majority moves up one bit (its top bit
  // falls off modulo 2^W) and no carry enters a killed bit.
  function automatic logic [W-1:0] carry_row(logic [W-1:0] x, logic [W-1:0] y, logic [W-1:0] z,
                                             logic [W-1:0] kill);
    return (((x & y) | (x & z) | (y & z)) << 1) & ~kill;
  endfunction

  if (NOUT < 2 || NIN < NOUT) begin : g_chk
    $fatal(1, "ogv_fma_csa_tree: need NIN >= NOUT >= 2");
  end

  // Level l holds nrows(l) rows, each a signal of its own; a compressor is
  // three word-wide expressions.
  for (genvar l = 0; l <= LEVELS; l++) begin : g_lvl
    localparam int unsigned N = nrows(l);
    logic [W-1:0] row[N];
    if (l == 0) begin : g_in
      assign row = rows_i;
    end else begin : g_csa
      localparam int unsigned NP = nrows(l - 1);
      localparam int unsigned NG = NP / 3;
      for (genvar g = 0; g < NG; g++) begin : g_fa
        assign row[2*g] = g_lvl[l-1].row[3*g] ^ g_lvl[l-1].row[3*g+1] ^ g_lvl[l-1].row[3*g+2];
        assign row[2*g+1] = carry_row(
            g_lvl[l-1].row[3*g], g_lvl[l-1].row[3*g+1], g_lvl[l-1].row[3*g+2], cin_kill_i
        );
      end
      for (genvar r = 3 * NG; r < NP; r++) begin : g_pass
        assign row[2*NG+r-3*NG] = g_lvl[l-1].row[r];
      end
    end
  end

  for (genvar r = 0; r < NOUT; r++) begin : g_out
    if (r < nrows(LEVELS)) begin : g_row
      assign rows_o[r] = g_lvl[LEVELS].row[r];
    end else begin : g_zero
      assign rows_o[r] = '0;
    end
  end

endmodule
