// ogv_lsu_buf_chk: bound checker of the LSU buffer occupancy.
// Function : concurrent assertions: store-buffer reservation never exceeds
//            stb_depth and the data written never passes the reservation.
// Latency  : none (checker).
// Handshake: none.
module ogv_lsu_buf_chk #(
    parameter int unsigned SBW   = 6,
    parameter int unsigned DEPTH = 64
) (
    input logic         clk,
    input logic         rst_ni,
    input logic [SBW:0] res_q,
    input logic [SBW:0] wptr_q,
    input logic [SBW:0] sb_rptr_i
);

  a_sb_space :
  assert property (@(posedge clk) disable iff (!rst_ni) (res_q - sb_rptr_i) <= (SBW + 1)'(DEPTH))
  else $error("store buffer over-reserved");

  a_sb_order :
  assert property (@(posedge clk) disable iff (!rst_ni) (res_q - wptr_q) <= (SBW + 1)'(1))
  else $error("store data written beyond its reservation");

endmodule
