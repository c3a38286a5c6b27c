// ogv_quiesce: quiesce sequencer of the top level.
// Function : registers the SoC's quiesce request; while it is held, asks the
//            command front end to stop at the next command boundary, pauses
//            the scrubber, overrides the gating disable, and raises the
//            acknowledge once the drain conditions (front end, issue and
//            commit idle, no response or bus error waiting, the register
//            file's clear done, scrubber idle, every region gated) held in
//            one cycle. The acknowledge holds while the request is held and
//            falls in the cycle after the request falls.
// Latency  : request to stop: one cycle; drain conditions to acknowledge:
//            two cycles (registered conditions, then the acknowledge flop).
// Handshake: four-phase request/acknowledge (clock gating chapter).
module ogv_quiesce (
    input  logic clk,
    input  logic rst_ni,
    // SoC handshake (clk domain)
    input  logic req_i,          // quiesce_req_i
    output logic ack_o,          // quiesce_ack_o (flop)
    // drain conditions
    input  logic fe_idle_i,      // command front end idle (flop)
    input  logic iss_idle_i,     // issue unit idle (flop)
    input  logic commit_idle_i,  // completion queue empty, stores done
    input  logic rsp_empty_i,    // response FIFO empty
    input  logic buserr_idle_i,  // no bus-error report waiting
    input  logic init_done_i,    // the register file's clear after reset is done
    input  logic scrub_idle_i,   // scrubber idle
    input  logic all_gated_i,    // every region's clock gated
    // controls (flops)
    output logic req_o,          // request applied: stop, pause, gate
    output logic scrub_pause_o   // scrubber pause
);

  logic req_q;
  logic drained_q;
  logic ack_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      req_q     <= 1'b0;
      drained_q <= 1'b0;
      ack_q     <= 1'b0;
    end else begin
      req_q <= req_i;
      drained_q <= req_q && fe_idle_i && iss_idle_i && commit_idle_i && rsp_empty_i &&
          buserr_idle_i && init_done_i && scrub_idle_i && all_gated_i;
      ack_q <= req_i && req_q && (ack_q || drained_q);
    end
  end

  assign ack_o         = ack_q;
  assign req_o         = req_q;
  assign scrub_pause_o = req_q;

endmodule
