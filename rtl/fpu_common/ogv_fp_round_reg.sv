// ogv_fp_round_reg: single-rounding rounder with a registered residue check.
// Function : the rounding of ogv_fp_round (ogv_fp_round_core: same result,
//            flags and timing of res_o and flags_o). The residue check's
//            operands (rounded significand, bits dropped by the rounding and
//            by the denormalizing shift, increment, shift and LSB positions
//            mod 4, and the input significand's residue) are registered when
//            chk_en_i is high; the residue trees and the comparison
//            (ogv_fp_round_rchk) work on those registers in the next cycle,
//            so the check adds no logic after the rounder in its stage.
// Latency  : res_o and flags_o combinational; res_err_o is the mismatch of
//            the operands captured in the previous cycle (combinational from
//            the operand registers; the caller gates it with its registered
//            valid bit and registers it).
// Handshake: none.
module ogv_fp_round_reg #(
    parameter  int unsigned PREC   = 53,
    parameter  bit          DENORM = 1'b1,
    localparam int unsigned SW     = PREC + 2
) (
    input  logic                        clk,
    // round stage: capture the check's operands (the stage's valid bit)
    input  logic                        chk_en_i,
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
    // residue check of the operands captured one cycle earlier: flip one
    // residue bit this cycle; mismatch (unregistered, valid in the cycle
    // after a capture)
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

  // The input significand is early in the stage: its residue is formed here.
  ogv_residue15 #(
      .WIDTH(SW)
  ) u_res_sig (
      .data_i(sig_i),
      .res_o (r_sig)
  );

  // Check operand registers (datapath, loaded with the stage's valid bit).
  logic [XW-1:0] rounded_q;
  logic [SW-1:0] dropped_q;
  logic [XW-1:0] low_q;
  res_t          sig_res_q;
  logic          inc_q;
  logic [   1:0] rshift_lo_q;
  logic [   1:0] pos_lo_q;

  always_ff @(posedge clk) begin
    if (chk_en_i) begin
      rounded_q   <= chk_rounded;
      dropped_q   <= chk_dropped;
      low_q       <= chk_low;
      sig_res_q   <= r_sig;
      inc_q       <= chk_inc;
      rshift_lo_q <= chk_rshift_lo;
      pos_lo_q    <= chk_pos_lo;
    end
  end

  // Residue check one cycle after the round stage.
  ogv_fp_round_rchk #(
      .SW(SW),
      .XW(XW)
  ) u_rchk (
      .rounded_i  (rounded_q),
      .dropped_i  (dropped_q),
      .low_i      (low_q),
      .sig_res_i  (sig_res_q),
      .inc_i      (inc_q),
      .rshift_lo_i(rshift_lo_q),
      .pos_lo_i   (pos_lo_q),
      .inj_i      (res_inj_i),
      .err_o      (res_err_o)
  );

endmodule
