// ogv_fp_res_chk: mod-15 residue checker of one base block.
// Function : compares the residue predicted from the block's inputs with the
//            residue generated from its outputs (equal mod 15: 4'hF is 0)
//            while en_i is high (the stage's valid bit and the condition under
//            which the check applies); inj_i flips bit 0 of the observed
//            residue, which always makes it differ; inj_taken_o tells that
//            the flip was applied this cycle.
// Latency  : err_o is registered: high for one cycle after each mismatch.
// Handshake: none.
module ogv_fp_res_chk (
    input  logic              clk,
    input  logic              rst_ni,
    // check request
    input  logic              en_i,
    input  logic              inj_i,
    input  ogv_fpu_pkg::res_t pred_i,       // predicted from the inputs
    input  ogv_fpu_pkg::res_t obs_i,        // generated from the outputs
    // result
    output logic              inj_taken_o,
    output logic              err_o
);

  import ogv_fpu_pkg::*;

  logic mismatch;

  assign inj_taken_o = en_i && inj_i;
  assign mismatch    = !res_eq(pred_i, obs_i ^{3'b000, inj_taken_o});

  always_ff @(posedge clk) begin
    if (!rst_ni) err_o <= 1'b0;
    else err_o <= en_i && mismatch;
  end

endmodule
