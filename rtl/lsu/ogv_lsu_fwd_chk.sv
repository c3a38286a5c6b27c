// ogv_lsu_fwd_chk: bound checker of the store-data forwarding (ogv_lsu_st_ctl).
// Function : concurrent assertions: a beat is taken from a result bus only
//            when exactly one bus carries its slot and generation parity (the
//            match recomputed here from the bus inputs), the beat is not
//            written, the store buffer has room and the cycle is not a flush
//            cycle; a VRF data grant (the registered request) names a written
//            beat with room; a bus take, a VRF data grant and an index grant
//            are mutually exclusive; every taken beat pulses one read event
//            with its slot and generation in the next cycle (registered), and
//            no event is pulsed without a take in the cycle before; the store
//            buffer is written in the next cycle with the bus data.
// Latency  : none (checker).
// Handshake: none.
module ogv_lsu_fwd_chk #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NFB = ogv_lsu_pkg::nfwd_bus(CFG),
    localparam int unsigned   BW  = ogv_pkg::beat_w(CFG)
) (
    input logic                             clk,
    input logic                             rst_ni,
    input logic                             flush_i,
    // result buses (inputs of the store control)
    input logic           [NFB-1:0]         fwd_valid_i,
    input ogv_pkg::slot_t [NFB-1:0]         fwd_slot_i,
    input ogv_pkg::gen_t  [NFB-1:0]         fwd_gen_i,
    input logic           [NFB-1:0][BW-1:0] fwd_data_i,
    // store-data reader
    input ogv_pkg::slot_t                   dt_slot,
    input ogv_pkg::gen_t                    rd_par,
    input logic                             rd_wr,
    input logic                             space,
    input logic                             rd_want,
    input logic                             fw_take,
    input logic                             vrf_take,
    input logic                             ix_evt,
    input logic                             dv_q,
    input logic                             dv_fwd_q,
    input logic           [ BW-1:0]         sb_wdata,
    // read events
    input logic                             evt_valid_o,
    input ogv_pkg::slot_t                   evt_slot_o,
    input ogv_pkg::gen_t                    evt_par_o
);

  logic [NFB-1:0] hit;
  logic [ BW-1:0] bus_beat;
  logic [ BW-1:0] bus_beat_q;

  always_comb begin
    bus_beat = '0;
    for (int b = 0; b < NFB; b++) begin
      // an FMA bus carries the parity, the misc bus the whole generation
      hit[b] = fwd_valid_i[b] && fwd_slot_i[b] == dt_slot &&
               (b == NFB - 1 ? fwd_gen_i[b] == rd_par : fwd_gen_i[b][0] == rd_par[0]);
      if (hit[b]) bus_beat = fwd_data_i[b];
    end
  end

  always_ff @(posedge clk) begin
    if (fw_take) bus_beat_q <= bus_beat;
  end

  a_fwd_one_bus :
  assert property (@(posedge clk) disable iff (!rst_ni) fw_take |-> $onehot(hit))
  else $error("store data taken from a bus with no or several matching buses");

  a_fwd_unwritten :
  assert property (@(posedge clk) disable iff (!rst_ni) fw_take |-> !rd_wr && space && !flush_i)
  else $error("store data taken from a bus for a written beat, without room or in a flush");

  a_vrf_written :
  assert property (@(posedge clk) disable iff (!rst_ni) vrf_take |-> rd_want && rd_wr)
  else $error("store data granted from the VRF for a beat not written or without room");

  a_fwd_excl :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0({fw_take, vrf_take, ix_evt}))
  else $error("bus take, VRF data grant and index grant in one cycle");

  a_fwd_evt :
  assert property (@(posedge clk) disable iff (!rst_ni)
      fw_take || vrf_take |=> evt_valid_o && evt_slot_o == $past(
      dt_slot
  ) && evt_par_o == $past(
      rd_par
  ))
  else $error("taken store-data beat without its read event in the next cycle");

  a_evt_take :
  assert property (@(posedge clk) disable iff (!rst_ni) evt_valid_o |-> $past(
      fw_take || vrf_take || ix_evt
  ))
  else $error("store read event without a taken beat in the cycle before");

  a_fwd_data :
  assert property (@(posedge clk) disable iff (!rst_ni)
      fw_take ##1 !flush_i |-> dv_q && dv_fwd_q && sb_wdata == bus_beat_q)
  else $error("store buffer not written with the forwarded beat");

endmodule
