// ogv_sync_bit: level synchronizer into the clk domain.
// Function : STAGES flip-flops in series, marked async_reg for CDC and
//            placement tools; reset to RESET_VAL.
// Latency  : STAGES clk cycles (plus up to one for the asynchronous edge).
// Handshake: none. d_i must be a level from a flop in the source domain that
//            stays stable for longer than STAGES + 1 destination cycles when
//            every change has to be seen.
module ogv_sync_bit #(
    parameter int unsigned STAGES    = 2,
    parameter bit          RESET_VAL = 1'b0
) (
    // destination clock and reset
    input  logic clk,
    input  logic rst_ni,
    // asynchronous level in, synchronized level out
    input  logic d_i,
    output logic q_o
);

  if (STAGES < 2) begin : g_chk
    $fatal(1, "ogv_sync_bit: STAGES must be at least 2");
  end

  (* async_reg = "true" *) logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      sync_q <= {STAGES{RESET_VAL}};
    end else begin
      sync_q <= {sync_q[STAGES-2:0], d_i};
    end
  end

  assign q_o = sync_q[STAGES-1];

endmodule
