// ogv_sync_handshake_chk: checker of ogv_sync_handshake (four-phase).
// Function : source side: the request rises only on an accepted transfer and
//            falls only with the acknowledge seen high, src_ready_o is low
//            from an accepted transfer until the return to idle, and the word
//            register is stable meanwhile. Destination side: the word is
//            captured only while the source holds its request, dst_valid_o is
//            a single-cycle pulse with the word captured the cycle before.
//            Both sides: a capture only for an accepted transfer not yet
//            captured (no replay), the source ready only once its last
//            transfer was captured (no loss); a side's reset forgets a
//            transfer pending then (the counts are made equal).
// Latency  : source checks every src_clk edge, destination checks every
//            dst_clk edge, outside either reset and before the first.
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
    input logic             src_ack,
    input logic [WIDTH-1:0] src_data_q,
    input logic             dst_clk,
    input logic             dst_rst_ni,
    input logic             dst_new,
    input logic             dst_valid_o,
    input logic [WIDTH-1:0] dst_data_o
);

  // Width of the transfer counts; they differ by at most one when correct.
  localparam int unsigned CNT_W = 4;

  logic             chk_off;
  logic             src_seen_q;
  logic             dst_seen_q;
  logic             src_take;
  logic [CNT_W-1:0] n_acc_q;
  logic [CNT_W-1:0] n_cap_q;

  assign chk_off  = !src_rst_ni || !dst_rst_ni || !src_seen_q || !dst_seen_q;
  assign src_take = src_valid_i && src_ready_o;

  // Accepted transfers (source) and captured words (destination); a reset of
  // one side copies the other side's count, a reset of both clears them.
  always_ff @(posedge src_clk) begin
    if (!src_rst_ni) begin
      src_seen_q <= 1'b1;
      n_acc_q    <= dst_rst_ni ? n_cap_q : '0;
    end else if (src_take) begin
      n_acc_q <= n_acc_q + 1'b1;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (!dst_rst_ni) begin
      dst_seen_q <= 1'b1;
      n_cap_q    <= src_rst_ni ? n_acc_q : '0;
    end else if (dst_new) begin
      n_cap_q <= n_cap_q + 1'b1;
    end
  end

  a_req_on_transfer :
  assert property (@(posedge src_clk) disable iff (chk_off) $past(
      src_rst_ni
  ) && $rose(
      src_req_q
  ) |-> $past(
      src_take
  ))
  else $error("ogv_sync_handshake: request raised without an accepted transfer");

  a_req_drop_on_ack :
  assert property (@(posedge src_clk) disable iff (chk_off) $past(
      src_rst_ni
  ) && $fell(
      src_req_q
  ) |-> $past(
      src_ack
  ))
  else $error("ogv_sync_handshake: request dropped before the acknowledge was seen");

  a_busy_after_transfer :
  assert property (@(posedge src_clk) disable iff (chk_off) src_take |=> !src_ready_o)
  else $error("ogv_sync_handshake: ready again before the acknowledge returned");

  a_word_stable :
  assert property (@(posedge src_clk) disable iff (chk_off) !src_ready_o |=> $stable(src_data_q))
  else $error("ogv_sync_handshake: source word changed while its request is pending");

  a_ready_after_capture :
  assert property (@(posedge src_clk) disable iff (chk_off) src_ready_o |-> n_acc_q == n_cap_q)
  else $error("ogv_sync_handshake: source ready before its word was captured (lost)");

  a_dst_capture_pending :
  assert property (@(posedge dst_clk) disable iff (chk_off) dst_new |-> src_req_q)
  else $error("ogv_sync_handshake: word captured after the source dropped its request");

  a_dst_capture_once :
  assert property (@(posedge dst_clk) disable iff (chk_off) dst_new |-> n_cap_q != n_acc_q)
  else $error("ogv_sync_handshake: word captured without a new accepted transfer (replay)");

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
