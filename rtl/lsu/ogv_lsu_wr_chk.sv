// ogv_lsu_wr_chk: bound checker of the load write register (ld_wr).
// Function : concurrent assertions: a request not yet granted is held in the
//            next cycle with the same payload (also when that cycle is a
//            flush cycle: the request is a register); no request in the cycle
//            after a flush; in every cycle of a request outside a flush the
//            WAW/WAR check of its beat holds (old generation written and
//            idle, or the load's generation checked), although it was made
//            when the beat entered the register.
// Latency  : none (checker).
// Handshake: none.
module ogv_lsu_wr_chk #(
    parameter int unsigned PW = 8,
    parameter int unsigned NS = 64
) (
    input logic                                       clk,
    input logic                                       rst_ni,
    input logic                                       flush_i,
    input logic                                       req,
    input logic                                       gnt,
    input logic           [PW-1:0]                    payload,
    input ogv_pkg::slot_t                             slot,
    input ogv_pkg::gen_t                              gen,      // generation before the load
    input logic           [NS-1:0][ogv_pkg::NGEN-1:0] written,
    input logic           [NS-1:0][ogv_pkg::NGEN-1:0] rd_idle,
    input logic           [NS-1:0][ogv_pkg::NGEN-1:0] wr_ok
);

  logic sb_ok;
  assign sb_ok = (written[slot][gen] && rd_idle[slot][gen]) || wr_ok[slot][gen+1'b1];

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_ni) req && !gnt && !flush_i |=> req && $stable(
      payload
  ))
  else $error("load write request dropped or changed before grant");

  a_wr_flushed :
  assert property (@(posedge clk) disable iff (!rst_ni) flush_i |=> !req)
  else $error("load write request after a flush");

  a_wr_checked :
  assert property (@(posedge clk) disable iff (!rst_ni) req && !flush_i |-> sb_ok)
  else $error("load write request without its WAW/WAR check");

endmodule
