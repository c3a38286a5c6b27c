// ogv_fp_round_rchk: mod-15 residue comparison of the single-rounding rounder.
// Function : with T = {sig, 0} * 2^XW, the denormalizing shift gives
//            aligned * 2^XW + low = T / 2^rshift exactly, and the rounding
//            gives rounded = (aligned & keep_mask) + inc * 2^pos, so
//            (res(rounded) + res(dropped)) * 2^XW + res(low)
//              = res(sig) * 2^(1 + XW - rshift) + inc * 2^(pos + XW) (mod 15),
//            shifts being rotations of the residue (2^4 = 1 mod 15). The
//            residues of rounded, dropped and low are generated here; sig_res_i
//            is the input significand's residue. inj_i flips one bit of the
//            observed side; err_o flags a mismatch.
// Latency  : combinational (the caller registers err_o with its valid bit).
// Handshake: none.
module ogv_fp_round_rchk #(
    parameter int unsigned SW = 55,
    parameter int unsigned XW = SW + 1
) (
    // check operands
    input  logic              [XW-1:0] rounded_i,
    input  logic              [SW-1:0] dropped_i,
    input  logic              [XW-1:0] low_i,
    input  ogv_fpu_pkg::res_t          sig_res_i,
    input  logic                       inc_i,
    input  logic              [   1:0] rshift_lo_i,
    input  logic              [   1:0] pos_lo_i,
    // flip one residue bit; mismatch
    input  logic                       inj_i,
    output logic                       err_o
);

  import ogv_fpu_pkg::*;

  if (XW != SW + 1) begin : g_chk
    $fatal(1, "ogv_fp_round_rchk: XW must be SW + 1");
  end

  res_t r_rounded;
  res_t r_dropped;
  res_t r_low;
  res_t r_out;
  res_t r_in;

  ogv_residue15 #(
      .WIDTH(XW)
  ) u_res_rounded (
      .data_i(rounded_i),
      .res_o (r_rounded)
  );

  ogv_residue15 #(
      .WIDTH(SW)
  ) u_res_dropped (
      .data_i(dropped_i),
      .res_o (r_dropped)
  );

  ogv_residue15 #(
      .WIDTH(XW)
  ) u_res_low (
      .data_i(low_i),
      .res_o (r_low)
  );

  always_comb begin
    r_out = res_add(res_rot(res_add(r_rounded, r_dropped), 2'(XW)), r_low);
    r_out = r_out ^ {3'b000, inj_i};
    r_in  = res_rot(sig_res_i, 2'(1 + XW) - rshift_lo_i);
    if (inc_i) r_in = res_add(r_in, res_rot(4'h1, pos_lo_i));
  end

  assign err_o = !res_eq(r_out, r_in);

endmodule
