// ogv_lsu_seg_gather_chk: bound checker inside the store gather.
// Function : concurrent assertion on ogv_lsu_st_seg: a field beat is written
//            into a half only when the half is free or its last stream beat
//            is read in that cycle (the write lands at the clock edge, after
//            the read).
// Latency  : none (checker).
// Handshake: none.
module ogv_lsu_seg_gather_chk (
    input logic       clk,
    input logic       rst_ni,
    input logic       flush_i,
    input logic       we,
    input logic       wh,
    input logic [1:0] full,
    input logic       he,
    input logic       emit_end
);

  a_land_free :
  assert property (@(posedge clk) disable iff (!rst_ni || flush_i)
      we |-> !full[wh] || (emit_end && (he == wh)))
  else $error("field beat written into a gather half still being emitted");

endmodule
