// ogv_fma_norm_amt: normalization shift amount and exponent (end of stage S4).
// Function : the normalizer shifts its input, padded with PAD zeros above,
//            left by shift_o = min(PAD + lza_i, lim_i), where lim_i is PAD plus
//            the distance of the adder field's top exponent to emin, clamped
//            to [0, WF + PAD] by the formatter. exp_o = exp_i + PAD - shift_o
//            is the exponent of the normalizer's top output bit (never below
//            emin); limited_o when the limit, not the count, set the shift.
//            Computed beside the adder so that stage S5 only shifts and
//            rounds.
// Latency  : combinational.
// Handshake: none.
module ogv_fma_norm_amt #(
    parameter int unsigned SHW = 8,
    parameter int unsigned PAD = 56
) (
    // anticipated count, limit and exponent of the adder field's top bit
    input  logic              [SHW-1:0] lza_i,
    input  logic              [SHW-1:0] lim_i,
    input  ogv_fpu_pkg::exp_t           exp_i,
    // normalization control
    output logic              [SHW-1:0] shift_o,
    output ogv_fpu_pkg::exp_t           exp_o,
    output logic                        limited_o
);

  import ogv_fpu_pkg::*;

  if (SHW < 1 || SHW >= EXP_W) begin : g_chk
    $fatal(1, "ogv_fma_norm_amt: SHW out of range");
  end

  logic [SHW:0] lza_pad;

  assign lza_pad   = (SHW + 1)'(lza_i) + (SHW + 1)'(PAD);
  assign limited_o = !(lza_pad < (SHW + 1)'(lim_i));
  assign shift_o   = limited_o ? lim_i : lza_pad[SHW-1:0];
  assign exp_o     = exp_i + exp_t'(PAD) - exp_t'(shift_o);

endmodule
