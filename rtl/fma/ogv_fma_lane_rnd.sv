// ogv_fma_lane_rnd: round and pack stage (S6) of an FMA lane.
// Function : the PREC 53 rounder of the wide path (FP64) on the operands
//            registered at the end of S5, and the result register: the FP64
//            rounded result and flags, or the early result of the 32-bit and
//            16-bit formats (rounded in S5). The FP64 rounder's residue check
//            registers its operands at the end of S6 (REG_CHK 1) and compares
//            them in S7, the cycle the beat's result is out: a flip offered is
//            applied there, a mismatch joins the beat error res_err_o at once
//            and is registered for the per-checker report.
// Latency  : out_valid_o, res_o and flags_o registered at the end of S6
//            (loaded with the S6 valid bit); res_err_o combinational in S7
//            (res_err_i and the S7 compare); rnd_w_err_o one cycle after it.
// Handshake: none: stage enables from the lane's valid bits.
module ogv_fma_lane_rnd (
    input  logic                               clk,
    input  logic                               rst_ni,
    // S6 (registered by the add block): valid, format, early result, FP64 operands
    input  logic                               vld_s6_i,
    input  logic                               is_fp64_s6_i,
    input  logic                        [63:0] early_res_i,
    input  ogv_pkg::flags_t             [ 1:0] early_flags_i,
    input  ogv_fma_lane_pkg::rnd_w_op_t        rnd_w_s6_i,
    // FP64 rounder check: flip offered (applied in the S7 compare), an FP64
    // check in S7, its registered error; the beat error with res_o
    input  logic                               rnd_w_offer_i,
    output logic                               rnd_w_chk_o,
    output logic                               rnd_w_err_o,
    input  logic                               res_err_i,
    output logic                               res_err_o,
    // result (end of S6)
    output logic                               out_valid_o,
    output logic                        [63:0] res_o,
    output ogv_pkg::flags_t             [ 1:0] flags_o
);

  import ogv_pkg::*;
  import ogv_fma_lane_pkg::*;

  logic   [63:0] res_w_s6;
  flags_t        flags_w_s6;
  logic          rnd_w_ld;  // an FP64 beat in S6: its check operands load
  logic          rnd_w_chk;  // that beat in S7: its check compares
  logic          rnd_w_mis;

  assign rnd_w_ld = vld_s6_i && is_fp64_s6_i;

  ogv_fp_round #(
      .PREC   (PW_PREC),
      .DENORM (1'b0),
      .REG_CHK(1'b1)
  ) u_round_w (
      .clk         (clk),
      .chk_en_i    (rnd_w_ld),
      .fmt_i       (rnd_w_s6_i.res_fmt),
      .rm_i        (rnd_w_s6_i.rm),
      .sign_i      (rnd_w_s6_i.sign),
      .exp_i       (rnd_w_s6_i.exp),
      .sig_i       (rnd_w_s6_i.sig),
      .sticky_i    (rnd_w_s6_i.sticky),
      .spec_i      (rnd_w_s6_i.spec),
      .spec_sign_i (rnd_w_s6_i.spec_sign),
      .spec_flags_i(rnd_w_s6_i.spec_flags),
      .res_o       (res_w_s6),
      .flags_o     (flags_w_s6),
      .res_inj_i   (rnd_w_chk && rnd_w_offer_i),
      .res_err_o   (rnd_w_mis)
  );

  // The compare is out of S6: the rounder, its residue trees and the
  // comparison in one cycle left S6 without the unit margin.
  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      rnd_w_chk   <= 1'b0;
      rnd_w_err_o <= 1'b0;
    end else begin
      rnd_w_chk   <= rnd_w_ld;
      rnd_w_err_o <= rnd_w_chk && rnd_w_mis;
    end
  end

  assign rnd_w_chk_o = rnd_w_chk;
  assign res_err_o   = res_err_i || (rnd_w_chk && rnd_w_mis);

  always_ff @(posedge clk) begin
    if (!rst_ni) out_valid_o <= 1'b0;
    else out_valid_o <= vld_s6_i;
  end

  always_ff @(posedge clk) begin
    if (vld_s6_i) begin
      res_o   <= is_fp64_s6_i ? res_w_s6 : early_res_i;
      flags_o <= is_fp64_s6_i ? {flags_t'('0), flags_w_s6} : early_flags_i;
    end
  end

endmodule
