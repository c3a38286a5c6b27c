// ogv_quiesce_chk: bound checker of the quiesce handshake (ogv_cg_bind).
// Function : asserts the quiesce sequencer's states (clock gating chapter,
//            Quiesce handshake): the stop request and the scrubber pause are
//            the registered request; the acknowledge only with the request
//            applied and held in the cycle before; it rises only two cycles
//            after every drain condition held with the request applied, and
//            no later while the request stays; it holds while the request is
//            held and falls in the cycle after the request falls; nothing is
//            requested or acknowledged after a reset cycle. These are proved
//            on ogv_quiesce by SymbiYosys (formal quiesce). While the
//            acknowledge is high no command beat is taken, no AR, AW or W is
//            valid, the front end, issue and commit are idle and no response
//            waits.
// Latency  : none (observation only).
// Handshake: none.
module ogv_quiesce_chk (
    input logic clk,
    input logic rst_ni,
    // handshake and the sequencer's outputs
    input logic req,          // quiesce_req_i
    input logic ack,          // quiesce_ack_o
    input logic req_applied,  // registered request (stop, pause, gate)
    input logic scrub_pause,  // scrubber pause
    // top-level ports
    input logic cmd_tready,   // s_cmd_tready
    input logic arvalid,
    input logic awvalid,
    input logic wvalid,
    input logic rsp_valid,    // m_rsp_tvalid
    // drain conditions
    input logic fe_idle,      // command front end idle (registered)
    input logic iss_idle,     // issue idle (registered)
    input logic commit_idle,  // commit idle
    input logic buserr_idle,  // no bus-error report waiting
    input logic init_done,    // the register file's clear after reset done
    input logic scrub_idle,   // scrubber idle
    input logic all_gated     // every present region gated (drain mask applied)
);

  logic drain_all;

  assign drain_all = req_applied && fe_idle && iss_idle && commit_idle && !rsp_valid &&
      buserr_idle && init_done && scrub_idle && all_gated;

  // The request of the cycle before, and whether that cycle was a reset
  // cycle (registered expectations instead of $past in an implication).
  logic req_q;
  logic rst_q;

  always_ff @(posedge clk) begin
    req_q <= req;
    rst_q <= !rst_ni;
  end

  a_reset_idle :
  assert property (@(posedge clk) !rst_ni |=> !ack && !req_applied)
  else $error("ogv_quiesce_chk: request applied or acknowledge after a reset cycle");

  a_req_reg :
  assert property (@(posedge clk) disable iff (!rst_ni || rst_q) req_applied == req_q)
  else $error("ogv_quiesce_chk: applied request is not the registered request");

  a_pause_req :
  assert property (@(posedge clk) disable iff (!rst_ni) scrub_pause == req_applied)
  else $error("ogv_quiesce_chk: scrubber pause differs from the applied request");

  a_ack_needs_req :
  assert property (@(posedge clk) disable iff (!rst_ni) ack |-> $past(req))
  else $error("ogv_quiesce_chk: acknowledge without a held request");

  a_ack_applied :
  assert property (@(posedge clk) disable iff (!rst_ni) ack |-> req_applied)
  else $error("ogv_quiesce_chk: acknowledge without the request applied");

  a_ack_falls :
  assert property (@(posedge clk) disable iff (!rst_ni) !req |=> !ack)
  else $error("ogv_quiesce_chk: acknowledge held after the request fell");

  a_ack_holds :
  assert property (@(posedge clk) disable iff (!rst_ni) ack && req |=> ack)
  else $error("ogv_quiesce_chk: acknowledge fell with the request held");

  a_ack_drained :
  assert property (@(posedge clk) disable iff (!rst_ni) $rose(ack) |-> $past(drain_all, 2))
  else $error("ogv_quiesce_chk: acknowledge before every drain condition held");

  a_ack_gated :
  assert property (@(posedge clk) disable iff (!rst_ni) $rose(ack) |-> $past(all_gated, 2))
  else $error("ogv_quiesce_chk: acknowledge before every region was gated");

  a_ack_rises :
  assert property (@(posedge clk) disable iff (!rst_ni) drain_all && req ##1 req |=> ack)
  else $error("ogv_quiesce_chk: drained with the request held, but no acknowledge");

  a_quiesced_no_cmd :
  assert property (@(posedge clk) disable iff (!rst_ni) ack |-> !cmd_tready)
  else $error("ogv_quiesce_chk: command port ready while quiesced");

  a_quiesced_no_axi :
  assert property (@(posedge clk) disable iff (!rst_ni) ack |-> !arvalid && !awvalid && !wvalid)
  else $error("ogv_quiesce_chk: AXI transaction while quiesced");

  a_quiesced_idle :
  assert property (@(posedge clk) disable iff (!rst_ni)
      ack |-> fe_idle && iss_idle && commit_idle && !rsp_valid)
  else $error("ogv_quiesce_chk: work in flight while quiesced");

  c_quiesced :
  cover property (@(posedge clk) disable iff (!rst_ni) $rose(ack));
  c_resumed :
  cover property (@(posedge clk) disable iff (!rst_ni) $fell(ack));

endmodule
