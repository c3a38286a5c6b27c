// ogv_fp_round: single-rounding rounder for every floating-point format.
// Function : the rounding datapath ogv_fp_round_core (rounds sig_i, sticky_i,
//            exp_i once to fmt_i in mode rm_i, denormalizes, packs, applies
//            the special override; PREC 53 or 24, DENORM as there) with its
//            mod-15 residue check in the same cycle (ogv_fp_round_rchk): the
//            residue of the rounded significand and of every bit dropped by
//            the denormalizing shift and the rounding, against the input
//            significand's residue and the increment; res_err_o flags a
//            mismatch, res_inj_i flips one bit. ogv_fp_round_reg is the
//            variant whose check operands are registered and compared one
//            cycle later.
// Latency  : combinational (shift, increment, pack; the caller registers
//            res_err_o with its stage's valid bit).
// Handshake: none.
module ogv_fp_round #(
    parameter  int unsigned PREC   = 53,
    parameter  bit          DENORM = 1'b1,
    localparam int unsigned SW     = PREC + 2
) (
    // format and rounding mode
    input  ogv_pkg::fp_fmt_e            fmt_i,
    input  ogv_pkg::rm_e                rm_i,
    // unrounded value
    input  logic                        sign_i,
    input  ogv_fpu_pkg::exp_t           exp_i,
    input  logic               [SW-1:0] sig_i,
    input  logic                        sticky_i,
    // special result override
    input  ogv_fpu_pkg::spec_e          spec_i,
    input  logic                        spec_sign_i,
    input  ogv_pkg::flags_t             spec_flags_i,
    // packed result and flags
    output logic               [  63:0] res_o,
    output ogv_pkg::flags_t             flags_o,
    // residue check: flip one residue bit this cycle; mismatch (unregistered)
    input  logic                        res_inj_i,
    output logic                        res_err_o
);

  import ogv_fpu_pkg::*;

  localparam int unsigned XW = SW + 1;  // significand with one bit below

  logic [XW-1:0] chk_rounded;
  logic [SW-1:0] chk_dropped;
  logic [XW-1:0] chk_low;
  logic          chk_inc;
  logic [   1:0] chk_rshift_lo;
  logic [   1:0] chk_pos_lo;
  res_t          r_sig;

  ogv_fp_round_core #(
      .PREC  (PREC),
      .DENORM(DENORM)
  ) u_core (
      .fmt_i          (fmt_i),
      .rm_i           (rm_i),
      .sign_i         (sign_i),
      .exp_i          (exp_i),
      .sig_i          (sig_i),
      .sticky_i       (sticky_i),
      .spec_i         (spec_i),
      .spec_sign_i    (spec_sign_i),
      .spec_flags_i   (spec_flags_i),
      .res_o          (res_o),
      .flags_o        (flags_o),
      .chk_rounded_o  (chk_rounded),
      .chk_dropped_o  (chk_dropped),
      .chk_low_o      (chk_low),
      .chk_inc_o      (chk_inc),
      .chk_rshift_lo_o(chk_rshift_lo),
      .chk_pos_lo_o   (chk_pos_lo)
  );

  // Residue check in the same cycle.
  ogv_residue15 #(
      .WIDTH(SW)
  ) u_res_sig (
      .data_i(sig_i),
      .res_o (r_sig)
  );

  ogv_fp_round_rchk #(
      .SW(SW),
      .XW(XW)
  ) u_rchk (
      .rounded_i  (chk_rounded),
      .dropped_i  (chk_dropped),
      .low_i      (chk_low),
      .sig_res_i  (r_sig),
      .inc_i      (chk_inc),
      .rshift_lo_i(chk_rshift_lo),
      .pos_lo_i   (chk_pos_lo),
      .inj_i      (res_inj_i),
      .err_o      (res_err_o)
  );

endmodule
