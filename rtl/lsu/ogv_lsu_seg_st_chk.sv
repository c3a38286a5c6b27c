// ogv_lsu_seg_st_chk: bound checker of the store gather.
// Function : concurrent assertions on the segmented-store path of
//            ogv_lsu_st_ctl: one writer of the store buffer per cycle (direct
//            store data or the gather), a field beat is taken only into a
//            gather half that the gather allows (half_ok_o of ogv_lsu_st_seg),
//            and the reader's half agrees with the gather's fill half
//            whenever no field beat is in flight. ogv_lsu_seg_gather_chk
//            checks inside the gather where the beat lands.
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
    input logic [1:0] half_ok,
    input logic       take_half,
    input logic       fill_half,
    input logic       in_flight
);

  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_ni) !(direct_we && gather_we))
  else $error("store buffer written by the reader and the gather in one cycle");

  a_take_half :
  assert property (@(posedge clk) disable iff (!rst_ni || flush_i)
      take && rseg && rdat |-> half_ok[take_half])
  else $error("field beat taken into a gather half not yet free");

  a_half_sync :
  assert property (@(posedge clk) disable iff (!rst_ni || flush_i)
      !in_flight |-> (take_half == fill_half))
  else $error("reader and gather disagree on the fill half");

endmodule
