// ogv_wr_evt_if: VRF write event (writeback network -> scoreboard, history).
// Function : names the register beat (slot), generation and instruction tag of
//            a write that the VRF performs this cycle. hold: an arbitrated
//            writer of this bank has waited its limit; no fixed-latency beat
//            that writes the bank may launch while it is high (registered).
// Latency  : a read issued in the next cycle sees the written data.
// Handshake: valid only (one event per bank per cycle).
interface ogv_wr_evt_if;
  logic           valid;
  ogv_pkg::slot_t slot;
  logic           par;
  ogv_pkg::tag_t  tag;
  logic           hold;

  modport src(output valid, output slot, output par, output tag, output hold);
  modport dst(input valid, input slot, input par, input tag, input hold);
endinterface
