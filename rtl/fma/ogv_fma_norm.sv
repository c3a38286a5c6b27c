// ogv_fma_norm: normalizer limited at emin (stage S5).
// Function : shifts the adder magnitude, padded with PAD zero bits above,
//            left by shift_i (from ogv_fma_norm_amt: PAD plus the anticipated
//            leading-zero count, limited so that the exponent never goes below
//            emin). A shift below PAD is a right shift: a result below 2^emin
//            leaves the normalizer denormalized at emin, ready for rounding.
//            Returns the top SWO bits, a sticky bit for everything below (and
//            the aligner's sticky) and an exact-zero flag, and the bits below
//            the output (drop_o) for the residue check. The anticipation
//            may leave the leading one one place below the top; the rounder
//            corrects that in its rounding position, not with a second shift.
// Latency  : combinational.
// Handshake: none.
module ogv_fma_norm #(
    parameter  int unsigned WF  = 161,
    parameter  int unsigned SWO = 55,
    localparam int unsigned PAD = SWO + 1,
    localparam int unsigned SHW = $clog2(WF + PAD + 1)
) (
    // adder result and shift amount
    input  logic [ WF-1:0] mag_i,
    input  logic           sticky_i,
    input  logic [SHW-1:0] shift_i,
    // normalized significand
    output logic [SWO-1:0] sig_o,
    output logic           sticky_o,
    output logic           zero_o,
    // residue-check tap: the shifted bits below sig_o
    output logic [   WF:0] drop_o
);

  localparam int unsigned XW = WF + PAD;

  if (SWO >= WF) begin : g_chk
    $fatal(1, "ogv_fma_norm: SWO must be below WF");
  end

  logic [XW-1:0] shifted;

  assign shifted  = {{PAD{1'b0}}, mag_i} << shift_i;
  assign sig_o    = shifted[XW-1:XW-SWO];
  assign sticky_o = (|shifted[XW-SWO-1:0]) | sticky_i;
  assign zero_o   = !(|mag_i) && !sticky_i;
  assign drop_o   = shifted[XW-SWO-1:0];

endmodule
