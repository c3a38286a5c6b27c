// ogv_fp_round: single-rounding rounder for every floating-point format.
// Function : the rounding datapath ogv_fp_round_core (rounds sig_i, sticky_i,
//            exp_i once to fmt_i in mode rm_i, denormalizes, packs, applies
//            the special override; PREC 53 or 24, DENORM as there) with its
//            mod-15 residue check (ogv_fp_round_rchk): the residue of the
//            rounded significand and of every bit dropped by the denormalizing
//            shift and the rounding, against the input significand's residue
//            and the increment; res_err_o flags a mismatch, res_inj_i flips
//            one bit. REG_CHK = 0 compares in the rounding cycle (clk and
//            chk_en_i unused); REG_CHK = 1 registers the check's operands when
//            chk_en_i is high and compares them in the next cycle. FP8 = 1
//            adds the FP8 results of f8_i (ogv_fp_round_core); f8_i defaults
//            to no FP8 result and is unused with FP8 = 0.
// Latency  : res_o, flags_o combinational; res_err_o combinational, of this
//            rounding (REG_CHK 0) or of the one captured a cycle earlier
//            (REG_CHK 1); the caller gates it with its valid bit and registers
//            it.
// Handshake: none.
module ogv_fp_round #(
    parameter  int unsigned PREC    = 53,
    parameter  bit          DENORM  = 1'b1,
    parameter  bit          REG_CHK = 1'b0,
    parameter  bit          FP8     = 1'b0,
    localparam int unsigned SW      = PREC + 2
) (
    // check operand registers (REG_CHK = 1): clock, load with the stage valid
    input  logic                           clk,
    input  logic                           chk_en_i,
    // format and rounding mode; FP8 result instead of fmt_i (FP8 = 1 only)
    input  ogv_pkg::fp_fmt_e               fmt_i,
    input  ogv_fpu_pkg::fp8_rnd_t          f8_i = '0,
    input  ogv_pkg::rm_e                   rm_i,
    // unrounded value
    input  logic                           sign_i,
    input  ogv_fpu_pkg::exp_t              exp_i,
    input  logic                  [SW-1:0] sig_i,
    input  logic                           sticky_i,
    // special result override
    input  ogv_fpu_pkg::spec_e             spec_i,
    input  logic                           spec_sign_i,
    input  ogv_pkg::flags_t                spec_flags_i,
    // packed result and flags
    output logic                  [  63:0] res_o,
    output ogv_pkg::flags_t                flags_o,
    // residue check: flip one residue bit in the comparison cycle; mismatch
    input  logic                           res_inj_i,
    output logic                           res_err_o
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
      .DENORM(DENORM),
      .FP8   (FP8)
  ) u_core (
      .fmt_i          (fmt_i),
      .f8_i           (f8_i),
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

  // Operands of the comparison: the rounding's own, or registered.
  logic [XW-1:0] cmp_rounded;
  logic [SW-1:0] cmp_dropped;
  logic [XW-1:0] cmp_low;
  res_t          cmp_sig_res;
  logic          cmp_inc;
  logic [   1:0] cmp_rshift_lo;
  logic [   1:0] cmp_pos_lo;

  if (REG_CHK) begin : g_reg
    // Check operand registers (datapath, loaded with the stage's valid bit).
    always_ff @(posedge clk) begin
      if (chk_en_i) begin
        cmp_rounded   <= chk_rounded;
        cmp_dropped   <= chk_dropped;
        cmp_low       <= chk_low;
        cmp_sig_res   <= r_sig;
        cmp_inc       <= chk_inc;
        cmp_rshift_lo <= chk_rshift_lo;
        cmp_pos_lo    <= chk_pos_lo;
      end
    end
  end else begin : g_comb
    // Comparison in the rounding cycle: the clock and the load enable are
    // not used.
    logic unused_chk;
    assign unused_chk    = clk ^ chk_en_i;
    assign cmp_rounded   = chk_rounded;
    assign cmp_dropped   = chk_dropped;
    assign cmp_low       = chk_low;
    assign cmp_sig_res   = r_sig;
    assign cmp_inc       = chk_inc;
    assign cmp_rshift_lo = chk_rshift_lo;
    assign cmp_pos_lo    = chk_pos_lo;
  end

  ogv_fp_round_rchk #(
      .SW(SW),
      .XW(XW)
  ) u_rchk (
      .rounded_i  (cmp_rounded),
      .dropped_i  (cmp_dropped),
      .low_i      (cmp_low),
      .sig_res_i  (cmp_sig_res),
      .inc_i      (cmp_inc),
      .rshift_lo_i(cmp_rshift_lo),
      .pos_lo_i   (cmp_pos_lo),
      .inj_i      (res_inj_i),
      .err_o      (res_err_o)
  );

endmodule
