// ogv_fma_align_eqv: ogv_fma_align as its users drive and read it.
// Function : the aligner with its inputs constrained as the formatter drives
//            them and its extension output as the residue path reads it.
//            Input: in a cycle that loads the aligner (en_i), the addend is
//            far (far_i) or the shift is below the field (sh_i < WF), as
//            ogv_fma_format's align_sh_o and align_far_o through the S1/S2
//            register (dv/formal/fma_align); a shift at or past WF without
//            far_i is replaced by 0, so that the wrapper's reachable inputs
//            are exactly the constrained ones. Output: ext_rd_o is ext_o while
//            far_o is low and 0 while it is high, since ogv_fma_res_path reads
//            the extension only for an addend that is not far
//            (dv/formal/fma_res_far); the other outputs are the aligner's.
//            Equivalence checking of the original against a mutated aligner
//            runs on this wrapper (dv/formal/fma_m01/run_eqy.sh).
// Latency  : as ogv_fma_align.
// Handshake: none.
module ogv_fma_align_eqv #(
    parameter  int unsigned PREC = 53,
    localparam int unsigned WF   = 3 * PREC + 2,
    localparam int unsigned SHW  = $clog2(WF + 1)
) (
    input  logic               clk,
    // S2 addend, as ogv_fma_align
    input  logic               en_i,
    input  logic [   PREC-1:0] sig_c_i,
    input  logic [    SHW-1:0] sh_i,
    input  logic               far_i,
    // S3 aligned addend, as ogv_fma_align
    output logic [     WF-1:0] add_o,
    output logic               sticky_o,
    // S3 residue-check taps; the extension as the residue path reads it
    output logic [WF+PREC-1:0] coarse_o,
    output logic [   PREC-1:0] ext_rd_o,
    output logic [        1:0] fine_sh_o,
    output logic               far_o
);

  logic [ SHW-1:0] sh_lim;
  logic [PREC-1:0] ext;

  assign sh_lim = (far_i || (32'(sh_i) < WF)) ? sh_i : '0;

  ogv_fma_align #(
      .PREC(PREC)
  ) u_align (
      .clk      (clk),
      .en_i     (en_i),
      .sig_c_i  (sig_c_i),
      .sh_i     (sh_lim),
      .far_i    (far_i),
      .add_o    (add_o),
      .sticky_o (sticky_o),
      .coarse_o (coarse_o),
      .ext_o    (ext),
      .fine_sh_o(fine_sh_o),
      .far_o    (far_o)
  );

  assign ext_rd_o = far_o ? '0 : ext;

endmodule
