// ogv_fma_res_mulop: mod-15 residues of the multiplier operands (stage S2).
// Function : residues of the multiplicand field and of the value that the
//            Booth digits encode, per path: FP64 the whole fields; split mode
//            the low element (multiplicand [31:0], digits 0 to 15) for the
//            wide path and the high element (multiplicand [55:32], digits 16
//            to 28) for the narrow path. 2^32 = 1 mod 15, so the whole field's
//            residue is the sum of the halves'. Digit j weighs 4^j, which is 1
//            (j even) or 4 (j odd) mod 15; a negative digit is complemented.
// Latency  : combinational.
// Handshake: none.
module ogv_fma_res_mulop #(
    parameter int unsigned NDIG = 29,
    parameter int unsigned MC_W = 56
) (
    // S2 multiplier operands
    input  logic              [MC_W-1:0] mcand_i,
    input  logic              [NDIG-1:0] neg_i,
    input  logic              [NDIG-1:0] one_i,
    input  logic              [NDIG-1:0] two_i,
    input  logic                         split_i,
    // residues per path
    output ogv_fpu_pkg::res_t            mcand_w_o,
    output ogv_fpu_pkg::res_t            mcand_n_o,
    output ogv_fpu_pkg::res_t            mplier_w_o,
    output ogv_fpu_pkg::res_t            mplier_n_o
);

  import ogv_fpu_pkg::*;

  localparam int unsigned HALF = 32;  // split position of the multiplicand
  localparam int unsigned DLO = 16;  // digits of the low element (13 to 15 are zero)
  localparam int unsigned DHI = NDIG - DLO;

  if (NDIG != 29 || MC_W != 56) begin : g_chk
    $fatal(1, "ogv_fma_res_mulop: the split positions assume NDIG 29, MC_W 56");
  end

  res_t [NDIG-1:0] term;  // digit j times 4^j mod 15
  res_t            mc_lo;
  res_t            mc_hi;
  res_t            mp_lo;
  res_t            mp_hi;

  always_comb begin
    for (int unsigned j = 0; j < NDIG; j++) begin
      res_t v;
      v = one_i[j] ? 4'h1 : (two_i[j] ? 4'h2 : 4'h0);
      if ((j & 1) != 0) v = res_rot(v, 2'd2);
      term[j] = neg_i[j] ? res_neg(v) : v;
    end
  end

  ogv_residue15 #(
      .WIDTH(HALF)
  ) u_mc_lo (
      .data_i(mcand_i[HALF-1:0]),
      .res_o (mc_lo)
  );

  ogv_residue15 #(
      .WIDTH(MC_W - HALF)
  ) u_mc_hi (
      .data_i(mcand_i[MC_W-1:HALF]),
      .res_o (mc_hi)
  );

  ogv_residue15 #(
      .WIDTH(4 * DLO)
  ) u_mp_lo (
      .data_i(term[DLO-1:0]),
      .res_o (mp_lo)
  );

  ogv_residue15 #(
      .WIDTH(4 * DHI)
  ) u_mp_hi (
      .data_i(term[NDIG-1:DLO]),
      .res_o (mp_hi)
  );

  assign mcand_w_o  = split_i ? mc_lo : res_add(mc_lo, mc_hi);
  assign mplier_w_o = split_i ? mp_lo : res_add(mp_lo, mp_hi);
  assign mcand_n_o  = mc_hi;
  assign mplier_n_o = mp_hi;

endmodule
