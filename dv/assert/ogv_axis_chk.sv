// ogv_axis_chk: AXI4-Stream protocol checker (bound on s_cmd and m_rsp).
// Function : TVALID is never unknown out of reset; once TVALID is high it stays
//            high until TREADY; TDATA and TLAST are stable while a beat is
//            stalled; with LAST_EVERY_BEAT set, TLAST is high on every beat.
// Latency  : none (concurrent assertions sampled on clk).
// Handshake: observes a beat when tvalid and tready are both high.
module ogv_axis_chk #(
    parameter int unsigned DATA_W          = 64,
    parameter bit          LAST_EVERY_BEAT = 1'b0
) (
    // clock and reset
    input logic              clk,
    input logic              rst_ni,
    // observed stream
    input logic              tvalid,
    input logic              tready,
    input logic [DATA_W-1:0] tdata,
    input logic              tlast
);

  logic stalled;
  assign stalled = tvalid && !tready;

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_ni) !$isunknown(tvalid))
  else $error("AXI4-Stream: TVALID unknown");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_ni) !$isunknown(tready))
  else $error("AXI4-Stream: TREADY unknown");

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_ni) stalled |=> tvalid)
  else $error("AXI4-Stream: TVALID dropped before TREADY");

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_ni) stalled |=> ($stable(
      tdata
  ) && $stable(
      tlast
  )))
  else $error("AXI4-Stream: payload changed while stalled");

  a_payload_known :
  assert property (@(posedge clk) disable iff (!rst_ni) tvalid |-> !$isunknown({tdata, tlast}))
  else $error("AXI4-Stream: payload unknown while TVALID");

  if (LAST_EVERY_BEAT) begin : g_last
    a_last_every_beat :
    assert property (@(posedge clk) disable iff (!rst_ni) tvalid |-> tlast)
    else $error("AXI4-Stream: TLAST low on a single-beat stream");
  end

  c_stall :
  cover property (@(posedge clk) disable iff (!rst_ni) stalled ##1 tvalid && tready);

endmodule
