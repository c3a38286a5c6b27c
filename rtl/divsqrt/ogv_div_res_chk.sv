// ogv_div_res_chk: mod-15 residue check of the divide and square-root recurrence.
// Function : per element, checks in residues modulo 15 the relation the
//            recurrence keeps between its registers: x = Q d + r (division)
//            or x = S S + r (square root), with x the normalized dividend or
//            radicand significand (its residue from the preparation), Q / S
//            the uncorrected quotient or root word, d the divisor word and r
//            the final residual (two's complement). Each term's power-of-two
//            scale is a rotation of its 4-bit residue (16 = 1 mod 15), fixed
//            by the format, the operation, the half and the radicand's
//            exponent parity. FP64 combines the two half residues (2^30 = 4
//            mod 15). inj_i flips bit 0 of the residual's residue.
//            err_o[h]: mismatch of the element in half h (FP64: bit 0).
// Latency  : one register: in a cycle with en_i (the round stage, whose
//            input registers q_i, d_i, rem_i, xres_i and the operation hold
//            the recurrence's final values) the residue trees, the scaled
//            dividend residue and the product residue are formed and
//            registered; err_o is formed in the next cycle (the check cycle)
//            from those registers and inj_i of that cycle.
// Handshake: none.
module ogv_div_res_chk
  import ogv_div_pkg::*;
(
    // clock; en_i loads the residue registers (datapath, no reset)
    input  logic                        clk,
    input  logic                        en_i,
    // operation
    input  ogv_pkg::fp_fmt_e            fmt_i,
    input  logic                        sqrt_i,
    input  logic             [1:0]      odd_i,   // radicand exponent odd, per element
    // registers at the end of the recurrence
    input  word_t                       q_i,
    input  word_t                       d_i,
    input  word_t                       rem_i,
    input  logic             [1:0][3:0] xres_i,
    // injection and result
    input  logic             [1:0]      inj_i,
    output logic             [1:0]      err_o
);

  import ogv_pkg::*;

  function automatic logic [3:0] add15(logic [3:0] a, logic [3:0] b);
    logic [4:0] s;
    s = {1'b0, a} + {1'b0, b};
    return s[3:0] + {3'b000, s[4]};
  endfunction

  // a * b mod 15: the product's two digits summed (16 = 1 mod 15).
  function automatic logic [3:0] mul15(logic [3:0] a, logic [3:0] b);
    logic [7:0] p;
    p = a * b;
    return add15(p[7:4], p[3:0]);
  endfunction

  // r * 2^k mod 15 is a rotation of the 4-bit residue.
  function automatic logic [3:0] rot15(logic [3:0] r, logic [1:0] k);
    unique case (k)
      2'd0:    return r;
      2'd1:    return {r[2:0], r[3]};
      2'd2:    return {r[1:0], r[3:2]};
      default: return {r[0], r[3:1]};
    endcase
  endfunction

  function automatic logic [3:0] norm15(logic [3:0] r);
    return (r == 4'hF) ? 4'h0 : r;
  endfunction

  // Scale exponents mod 4 of the three terms (see the chapter): division
  // X 2^(2F - P + 2J - 1) = Q D 2^(2J - 2) + R 2^F; square root
  // X 2^(odd - P + 1 + 2F + 2J) = S S 2^(2J) + R 2^(F + 1). F: fraction bits
  // of the field, P: precision of the unpacked significand (53 half 0, 24
  // half 1), J: digits.
  function automatic logic [5:0] scales(fp_fmt_e f, logic sq, int unsigned half, logic odd);
    int         ff;
    logic [1:0] pp;
    int         jj;
    logic [1:0] a;
    logic [1:0] b;
    logic [1:0] c;
    ff = (f == FMT_FP64) ? FRAC64 : FRAC32;
    pp = (half == 0) ? 2'(53) : 2'(24);
    if (sq) begin
      jj = sqrt_digits(f);
      a  = 2'(odd) - pp + 2'd1 + 2'(2 * ff) + 2'(2 * jj);
      b  = 2'(2 * jj);
      c  = 2'(ff) + 2'd1;
    end else begin
      jj = div_digits(f);
      a  = 2'(2 * ff) - pp + 2'(2 * jj) - 2'd1;
      b  = 2'(2 * jj) - 2'd2;
      c  = 2'(ff);
    end
    return {a, b, c};
  endfunction

  // Half residues of the words.
  logic [1:0][3:0] q_res;
  logic [1:0][3:0] d_res;
  logic [1:0][3:0] r_res;

  for (genvar h = 0; h < 2; h++) begin : g_half
    ogv_residue15 #(
        .WIDTH(HW)
    ) u_q (
        .data_i(q_i[HW*h+:HW]),
        .res_o (q_res[h])
    );
    ogv_residue15 #(
        .WIDTH(HW)
    ) u_d (
        .data_i(d_i[HW*h+:HW]),
        .res_o (d_res[h])
    );
    ogv_residue15 #(
        .WIDTH(HW)
    ) u_r (
        .data_i(rem_i[HW*h+:HW]),
        .res_o (r_res[h])
    );
  end

  // Element residues: FP64 over the word (hi * 2^30 + lo), two's complement
  // residual minus sign * 2^60 (= 1 mod 15); a half residual minus sign *
  // 2^30 (= 4 mod 15, so + 11).
  logic            fp64;
  logic [1:0][3:0] q_el;
  logic [1:0][3:0] d_el;
  logic [1:0][3:0] r_el;

  assign fp64 = (fmt_i == FMT_FP64);

  always_comb begin
    if (fp64) begin
      q_el[0] = add15(rot15(q_res[1], 2'd2), q_res[0]);
      d_el[0] = add15(rot15(d_res[1], 2'd2), d_res[0]);
      r_el[0] = add15(add15(rot15(r_res[1], 2'd2), r_res[0]), rem_i[DW-1] ? 4'd14 : 4'd0);
      q_el[1] = '0;
      d_el[1] = '0;
      r_el[1] = '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        q_el[h] = q_res[h];
        d_el[h] = d_res[h];
        r_el[h] = add15(r_res[h], rem_i[HW*h+HW-1] ? 4'd11 : 4'd0);
      end
    end
  end

  // Round stage: the dividend side, the product and the residual residue
  // with their scales are registered; the check cycle holds only the
  // injection, two rotations, one mod-15 addition and the comparison.
  logic [1:0][3:0] lhs_q;
  logic [1:0][3:0] prod_q;
  logic [1:0][3:0] r_el_q;
  logic [1:0][1:0] sc_r_q;

  for (genvar h = 0; h < 2; h++) begin : g_cmp
    logic [5:0] sc;
    logic [3:0] lhs;
    logic [3:0] prod;
    logic [3:0] r_inj;
    logic [3:0] rhs;
    assign sc   = scales(fmt_i, sqrt_i, h, odd_i[h]);
    assign lhs  = rot15(xres_i[h], sc[5:4]);
    assign prod = sqrt_i ? mul15(q_el[h], q_el[h]) : mul15(q_el[h], d_el[h]);

    always_ff @(posedge clk) begin
      if (en_i) begin
        lhs_q[h]  <= norm15(lhs);
        prod_q[h] <= rot15(prod, sc[3:2]);
        r_el_q[h] <= r_el[h];
        sc_r_q[h] <= sc[1:0];
      end
    end

    assign r_inj    = r_el_q[h] ^ {3'b000, inj_i[h]};
    assign rhs      = add15(prod_q[h], rot15(r_inj, sc_r_q[h]));
    assign err_o[h] = (lhs_q[h] != norm15(rhs));
  end

endmodule
