// ogv_lsu_buf_chk: bound checker of the LSU buffer occupancy.
// Function : concurrent assertions: store-buffer reservation never exceeds
//            stb_depth and the data written never passes the reservation
//            (reserved and not yet written: one beat in flight, or while the
//            store gather holds blocks of a segmented store, its two halves
//            and the beat in flight).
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
    input logic [SBW:0] sb_rptr_i,
    input logic         xn_busy     // the store gather holds or receives data
);

  localparam int unsigned GATHER_MAX = 2 * ogv_pkg::MAX_NF + 1;

  a_sb_space :
  assert property (@(posedge clk) disable iff (!rst_ni) (res_q - sb_rptr_i) <= (SBW + 1)'(DEPTH))
  else $error("store buffer over-reserved");

  a_sb_order :
  assert property (@(posedge clk) disable iff (!rst_ni)
      (res_q - wptr_q) <= (xn_busy ? (SBW + 1)'(GATHER_MAX) : (SBW + 1)'(1)))
  else $error("store data written beyond its reservation");

endmodule
