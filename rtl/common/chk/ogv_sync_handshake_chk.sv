// ogv_sync_handshake_chk: checker of ogv_sync_handshake.
// Function : source side: the request level toggles only on an accepted
//            transfer (src_valid_i with src_ready_o), src_ready_o is low
//            from an accepted transfer until its acknowledge returns, and the
//            source word register is stable while the request is pending.
//            Destination side: the word is captured while the source still
//            holds it (request pending), dst_valid_o is a single-cycle pulse
//            and presents the word captured in the cycle before.
// Latency  : source checks every src_clk edge, destination checks every
//            dst_clk edge, outside either reset.
// Handshake: none (observer only; samples the other domain's state, which is
//            legal in a checker and never in the design).
module ogv_sync_handshake_chk #(
    parameter int unsigned WIDTH = 32
) (
    input logic             src_clk,
    input logic             src_rst_ni,
    input logic             src_valid_i,
    input logic             src_ready_o,
    input logic             src_req_q,
    input logic [WIDTH-1:0] src_data_q,
    input logic             dst_clk,
    input logic             dst_rst_ni,
    input logic             dst_new,
    input logic             dst_valid_o,
    input logic [WIDTH-1:0] dst_data_o
);

  logic chk_off;

  assign chk_off = !src_rst_ni || !dst_rst_ni;

  a_req_on_transfer :
  assert property (@(posedge src_clk) disable iff (chk_off) $past(
      src_rst_ni
  ) && $changed(
      src_req_q
  ) |-> $past(
      src_valid_i && src_ready_o
  ))
  else $error("ogv_sync_handshake: request toggled without an accepted transfer");

  a_busy_after_transfer :
  assert property (@(posedge src_clk) disable iff (chk_off)
      src_valid_i && src_ready_o |=> !src_ready_o)
  else $error("ogv_sync_handshake: ready again before the acknowledge returned");

  a_word_stable :
  assert property (@(posedge src_clk) disable iff (chk_off) !src_ready_o |=> $stable(src_data_q))
  else $error("ogv_sync_handshake: source word changed while its request is pending");

  a_dst_capture_pending :
  assert property (@(posedge dst_clk) disable iff (chk_off) dst_new |-> !src_ready_o)
  else $error("ogv_sync_handshake: word captured after the source was released");

  a_dst_valid_single :
  assert property (@(posedge dst_clk) disable iff (chk_off) dst_valid_o |=> !dst_valid_o)
  else $error("ogv_sync_handshake: dst_valid_o high for more than one cycle");

  a_dst_word :
  assert property (@(posedge dst_clk) disable iff (chk_off) $past(
      dst_rst_ni
  ) && dst_valid_o |-> dst_data_o == $past(
      src_data_q
  ))
  else $error("ogv_sync_handshake: delivered word differs from the pending source word");

endmodule
