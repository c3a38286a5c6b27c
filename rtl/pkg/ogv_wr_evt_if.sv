// ogv_wr_evt_if: VRF write event (writeback network -> scoreboard, history).
// Function : names the register beat (slot), generation and instruction tag of
//            a write that the VRF performs this cycle.
// Latency  : a read issued in the next cycle sees the written data.
// Handshake: valid only (one event per bank per cycle).
interface ogv_wr_evt_if;
  logic           valid;
  ogv_pkg::slot_t slot;
  logic           par;
  ogv_pkg::tag_t  tag;

  modport src(output valid, output slot, output par, output tag);
  modport dst(input valid, input slot, input par, input tag);
endinterface
