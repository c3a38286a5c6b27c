// ogv_quiesce_formal: formal wrapper of ogv_quiesce for SymbiYosys (prove).
// Function : free request and drain conditions; reset forced in the first
//            cycle, then free. Proves the states of the quiesce handshake of
//            the clock gating chapter (Quiesce handshake), which
//            ogv_quiesce_chk asserts: the stop request and the scrubber pause
//            are the registered request; the acknowledge only with the request
//            applied and held; it rises only two cycles after every drain
//            condition held together with the request applied, and then no
//            later; it holds while the request is held and falls in the cycle
//            after the request falls; nothing is requested or acknowledged
//            after a reset cycle.
// Latency  : none (verification only).
// Handshake: none.
module ogv_quiesce_formal (
    input logic clk,
    input logic rst_ni,
    input logic req_i,
    input logic fe_idle_i,
    input logic iss_idle_i,
    input logic commit_idle_i,
    input logic rsp_empty_i,
    input logic buserr_idle_i,
    input logic init_done_i,
    input logic scrub_idle_i,
    input logic all_gated_i
);

  logic ack;
  logic req_applied;
  logic scrub_pause;

  ogv_quiesce u_dut (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .req_i        (req_i),
      .ack_o        (ack),
      .fe_idle_i    (fe_idle_i),
      .iss_idle_i   (iss_idle_i),
      .commit_idle_i(commit_idle_i),
      .rsp_empty_i  (rsp_empty_i),
      .buserr_idle_i(buserr_idle_i),
      .init_done_i  (init_done_i),
      .scrub_idle_i (scrub_idle_i),
      .all_gated_i  (all_gated_i),
      .req_o        (req_applied),
      .scrub_pause_o(scrub_pause)
  );

  // Reset in the first cycle.
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  // Every drain condition of the chapter, with the request applied.
  logic drain_all;
  assign drain_all = req_applied && fe_idle_i && iss_idle_i && commit_idle_i && rsp_empty_i &&
      buserr_idle_i && init_done_i && scrub_idle_i && all_gated_i;

  // The previous two cycles (valid once seen_q says they were past the
  // first cycle).
  logic [1:0] rst_q;
  logic [1:0] req_q;
  logic [1:0] drain_q;
  logic [1:0] gated_q;
  logic       ack_q;
  logic [1:0] seen_q = '0;

  always_ff @(posedge clk) begin
    rst_q   <= {rst_q[0], !rst_ni};
    req_q   <= {req_q[0], req_i};
    drain_q <= {drain_q[0], drain_all};
    gated_q <= {gated_q[0], all_gated_i};
    ack_q   <= ack;
    seen_q  <= {seen_q[0], !init_q};
  end

  always_comb begin
    if (seen_q[0]) begin
      if (rst_q[0]) a_reset_idle : assert (!ack && !req_applied);
      if (!rst_q[0]) a_req_reg : assert (req_applied == req_q[0]);
      a_pause_req : assert (scrub_pause == req_applied);
      if (ack) a_ack_applied : assert (req_applied && req_q[0]);
      if (!req_q[0]) a_ack_falls : assert (!ack);
      if (ack_q && req_q[0] && !rst_q[0]) a_ack_holds : assert (ack);
    end
    if (seen_q[1] && !rst_q[0] && !rst_q[1]) begin
      if (ack && !ack_q) a_ack_drained : assert (drain_q[1]);
      if (ack && !ack_q) a_ack_gated : assert (gated_q[1]);
      if (drain_q[1] && req_q[1] && req_q[0]) a_ack_rises : assert (ack);
    end
  end

endmodule
