// ogv_fma_align: two-stage addend aligner with shift limiting (S2, S3).
// Function : places the addend significand at the top of the WF-bit adder
//            field (WF bits) and shifts it right by sh_i, extended by
//            PREC bits below the field so that every shifted-out bit reaches
//            the sticky bit. S2 shifts by the multiple of 16 in sh_i, S3 by
//            the remainder and ORs the extension into sticky_o. far_i (shift
//            at or past WF, from the formatter's LIMIT circuit) gives an empty
//            field and sticky_o = (sig_c_i != 0). For the residue checks it
//            also gives the first stage's result (coarse_o), the sticky
//            extension (ext_o), the second stage's shift and the far bit.
// Latency  : one register (S2/S3 boundary) loaded when en_i is high; add_o and
//            sticky_o are combinational from it (registered by the lane).
// Handshake: none.
module ogv_fma_align #(
    parameter int unsigned PREC = 53,
    parameter int unsigned WF   = 3 * PREC + 2,
    parameter int unsigned SHW  = $clog2(WF + 1)
) (
    input  logic               clk,
    // S2 addend
    input  logic               en_i,
    input  logic [   PREC-1:0] sig_c_i,
    input  logic [    SHW-1:0] sh_i,
    input  logic               far_i,
    // S3 aligned addend
    output logic [     WF-1:0] add_o,
    output logic               sticky_o,
    // S3 residue-check taps
    output logic [WF+PREC-1:0] coarse_o,   // first-stage result (register)
    output logic [   PREC-1:0] ext_o,      // second-stage bits below the field
    output logic [        1:0] fine_sh_o,  // second-stage shift mod 4
    output logic               far_o
);

  localparam int unsigned XW = WF + PREC;  // field plus sticky extension
  localparam int unsigned FINE_W = 4;

  logic [    XW-1:0] coarse_d;
  logic [    XW-1:0] coarse_q;
  logic [FINE_W-1:0] fine_q;
  logic              far_q;
  logic              nonzero_q;
  logic [    XW-1:0] fine;

  if (PREC < 2 || WF <= PREC || SHW <= FINE_W || (1 << SHW) <= WF) begin : g_chk
    $fatal(1, "ogv_fma_align: PREC, WF or SHW out of range");
  end

  assign coarse_d = {sig_c_i, {(XW - PREC) {1'b0}}} >> {sh_i[SHW-1:FINE_W], {FINE_W{1'b0}}};

  always_ff @(posedge clk) begin
    if (en_i) begin
      coarse_q  <= coarse_d;
      fine_q    <= sh_i[FINE_W-1:0];
      far_q     <= far_i;
      nonzero_q <= |sig_c_i;
    end
  end

  assign fine      = coarse_q >> fine_q;
  assign add_o     = far_q ? '0 : fine[XW-1:PREC];
  assign sticky_o  = far_q ? nonzero_q : |fine[PREC-1:0];

  assign coarse_o  = coarse_q;
  assign ext_o     = fine[PREC-1:0];
  assign fine_sh_o = fine_q[1:0];
  assign far_o     = far_q;

endmodule
