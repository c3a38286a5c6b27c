// ogv_sb_if: per-register-beat scoreboard state and one client's events.
// Function : every register beat (slot) has NGEN generations (numbered modulo
//            NGEN), each with a written flag and a pending-reader count (set
//            at issue). A reader of generation p may read slot s when
//            written[s][p]; a writer of generation p may write slot s when
//            written[s][p-1] and rd_idle[s][p-1] (WAW and WAR; writes of one
//            slot then happen in generation order). wr_ok[s][p]: the writer
//            of generation p has passed those checks (they may no longer hold
//            once younger writers have issued). Clients report each beat they
//            read (rd_valid) so its reader count drops; writes are reported
//            by the writeback network on its own event port.
// Latency  : state reflects events of earlier cycles.
// Handshake: events are valid-only pulses, one per client per cycle.
interface ogv_sb_if #(
    parameter ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE
);
  localparam int unsigned NS = ogv_pkg::nslot(CFG);
  localparam int unsigned NG = ogv_pkg::NGEN;

  logic           [NS-1:0][NG-1:0] written;  // [slot][generation]
  logic           [NS-1:0][NG-1:0] rd_idle;  // [slot][generation]: no pending reader
  logic           [NS-1:0][NG-1:0] wr_ok;  // [slot][generation]: its writer passed WAW/WAR
  logic                            evt_valid;  // client read a beat
  ogv_pkg::slot_t                  evt_slot;
  ogv_pkg::gen_t                   evt_par;  // generation read

  modport sb(
      output written,
      output rd_idle,
      output wr_ok,
      input evt_valid,
      input evt_slot,
      input evt_par
  );
  modport client(
      input written,
      input rd_idle,
      input wr_ok,
      output evt_valid,
      output evt_slot,
      output evt_par
  );
endinterface
