// ogv_quiesce_chk: bound checker of the quiesce handshake.
// Function : asserts that the acknowledge is high only with the request held
//            in the cycle before, falls in the cycle after the request falls,
//            rises only two cycles after every region was gated, and that
//            while it is high no command beat is taken, no AR, AW or W is
//            valid, the front end, issue and commit are idle and no response
//            waits.
// Latency  : none (observation only).
// Handshake: none.
module ogv_quiesce_chk (
    input logic clk,
    input logic rst_ni,
    input logic req,          // quiesce_req_i
    input logic ack,          // quiesce_ack_o
    input logic cmd_tready,   // s_cmd_tready
    input logic arvalid,
    input logic awvalid,
    input logic wvalid,
    input logic fe_idle,      // command front end idle (registered)
    input logic iss_idle,     // issue idle (registered)
    input logic commit_idle,  // commit idle
    input logic rsp_valid,    // m_rsp_tvalid
    input logic all_gated     // every present region gated
);

  a_ack_needs_req :
  assert property (@(posedge clk) disable iff (!rst_ni) ack |-> $past(req))
  else $error("ogv_quiesce_chk: acknowledge without a held request");

  a_ack_falls :
  assert property (@(posedge clk) disable iff (!rst_ni) !req |=> !ack)
  else $error("ogv_quiesce_chk: acknowledge held after the request fell");

  a_ack_gated :
  assert property (@(posedge clk) disable iff (!rst_ni) $rose(ack) |-> $past(all_gated, 2))
  else $error("ogv_quiesce_chk: acknowledge before every region was gated");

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
