// ogv_lsu_seg_ld_chk: bound checker of the load field distribution.
// Function : concurrent assertions on ogv_lsu_ld_seg: a stream beat is taken
//            only when offered and into a free half; the stream beats of a
//            load are taken in order from beat 0 (its final beat after an
//            access fault excepted); the output register holds
//            its beat stable until the write stage takes it; a load emits
//            exactly its register span (rbeats) and ends with its last beat.
// Latency  : none (checker).
// Handshake: none.
module ogv_lsu_seg_ld_chk #(
    parameter int unsigned SIW = 3
) (
    input logic                           clk,
    input logic                           rst_ni,
    input logic                           flush_i,
    input logic                           in_valid_i,
    input logic                           in_pop_o,
    input logic [ogv_lsu_pkg::BCNT_W-1:0] in_j_i,
    input logic                           in_last_i,
    input logic                           in_fault_i,
    input logic                           start,
    input logic [ogv_lsu_pkg::BCNT_W-1:0] rbeats,
    input logic                           fill_full,
    input logic                           out_valid,
    input logic                           out_pop_i,
    input logic [                SIW-1:0] out_slot,
    input logic [ogv_lsu_pkg::BCNT_W-1:0] out_j,
    input logic                           out_last,
    input logic                           emit,
    input logic                           done
);

  localparam int unsigned BW = ogv_lsu_pkg::BCNT_W;

  logic [BW-1:0]         next_j_q;  // stream beat expected next
  logic [   1:0][BW-1:0] span_q;  // register spans of the loads in the network (two at most)
  logic                  swp_q;  // span_q entry of the next load to start
  logic                  srp_q;  // ... of the load being emitted
  logic [BW-1:0]         nemit_q;  // span beats emitted so far

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      next_j_q <= '0;
      nemit_q  <= '0;
      swp_q    <= 1'b0;
      srp_q    <= 1'b0;
    end else begin
      if (in_pop_o && start) swp_q <= !swp_q;
      if (done) srp_q <= !srp_q;
      if (in_pop_o) next_j_q <= start ? BW'(1) : next_j_q + 1'b1;
      if (done) nemit_q <= '0;
      else if (emit) nemit_q <= nemit_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_pop_o && start) span_q[swp_q] <= rbeats;
  end

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_ni) in_pop_o |-> in_valid_i && !fill_full)
  else $error("stream beat taken without an offer or into a full half");

  // (the final beat of a load that faulted at its first step of an
  // unaligned access carries no register beat index)
  a_stream_order :
  assert property (@(posedge clk) disable iff (!rst_ni)
      in_pop_o && !(in_last_i && in_fault_i) |-> (in_j_i == (start ? '0 : next_j_q)))
  else $error("stream beats of a load out of order");

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_ni || flush_i)
      out_valid && !out_pop_i |=> out_valid && $stable(
      out_slot
  ) && $stable(
      out_j
  ) && $stable(
      out_last
  ))
  else $error("span beat dropped or changed before the write stage took it");

  a_span_count :
  assert property (@(posedge clk) disable iff (!rst_ni || flush_i)
      done |-> (nemit_q + 1'b1 == span_q[srp_q]))
  else $error("a load emitted a number of span beats other than its register span");

endmodule
