// ogv_lsu_seg_st_chk: bound checker of the store gather.
// Function : concurrent assertions on the segmented-store path of
//            ogv_lsu_st_ctl: one writer of the store buffer per cycle (direct
//            store data or the gather), a field beat is taken only into a
//            free gather half, and the reader's half agrees with the gather's
//            fill half whenever no field beat is in flight.
// Latency  : none (checker).
// Handshake: none.
module ogv_lsu_seg_st_chk (
    input logic       clk,
    input logic       rst_ni,
    input logic       flush_i,
    input logic       direct_we,
    input logic       gather_we,
    input logic       take,
    input logic       rseg,
    input logic       rdat,
    input logic [1:0] half_full,
    input logic       take_half,
    input logic       fill_half,
    input logic       in_flight
);

  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_ni) !(direct_we && gather_we))
  else $error("store buffer written by the reader and the gather in one cycle");

  a_take_half :
  assert property (@(posedge clk) disable iff (!rst_ni || flush_i)
      take && rseg && rdat |-> !half_full[take_half])
  else $error("field beat taken into a full gather half");

  a_half_sync :
  assert property (@(posedge clk) disable iff (!rst_ni || flush_i)
      !in_flight |-> (take_half == fill_half))
  else $error("reader and gather disagree on the fill half");

endmodule
