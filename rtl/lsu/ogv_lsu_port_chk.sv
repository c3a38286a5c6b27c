// ogv_lsu_port_chk: bound checker of a VRF port request of the LSU.
// Function : concurrent assertions for a req/gnt client: a request not yet
//            granted is held in the next cycle with the same payload, unless a
//            flush withdraws it. Bound to the port registers of the shared
//            read ports (st_rd, ld_rd); the load write has ogv_lsu_wr_chk.
// Latency  : none (checker).
// Handshake: none.
module ogv_lsu_port_chk #(
    parameter int unsigned PW = 8
) (
    input logic          clk,
    input logic          rst_ni,
    input logic          flush_i,
    input logic          req,
    input logic          gnt,
    input logic [PW-1:0] payload
);

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_ni) req && !gnt ##1 !flush_i |-> req && $stable(
      payload
  ))
  else $error("VRF port request dropped or changed before grant");

endmodule
