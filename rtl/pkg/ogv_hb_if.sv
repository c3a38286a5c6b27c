// ogv_hb_if: history buffer between the writeback network and commit.
// Function : commit gives, per completion-queue index, whether the writes of
//            that instruction save the old word (save). The writeback network
//            pushes per bank the slot, tag, raw old word and lane enables of
//            every saving write; commit writes restored words back per bank
//            through the network (raw 72-bit lane words, check bits as stored,
//            with the marks to put back: rst_mark on the lanes rst_mark_we
//            that the saving write wrote). push_rep and rst_rep are the VRF's
//            marks (bank_wr.old_rep) of the saved word at the save and of the
//            word a restore overwrites: lane words whose error a read has
//            already reported; their restore makes no second report.
// Latency  : a push is valid the cycle after the saving write's grant; a
//            restore write is performed in the cycle it is valid, rst_rep is
//            valid the cycle after it.
// Handshake: valid only: at most one push and one restore write per bank per
//            cycle; restore writes are never refused (no other writer is
//            active during a restore).
interface ogv_hb_if #(
    parameter ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE
);
  localparam int unsigned NB = CFG.nbank;
  localparam int unsigned NL = CFG.nlanes;
  localparam int unsigned WW = ogv_pkg::LANE_ECC_W;

  // commit -> writeback network
  logic [ogv_pkg::MAX_CQ-1:0] save;  // per queue index: writes save
  logic [NB-1:0] rst_valid;  // restore write per bank
  ogv_pkg::slot_t [NB-1:0] rst_slot;
  logic [NB-1:0][NL-1:0][WW-1:0] rst_word;
  logic [NB-1:0][NL-1:0] rst_mark_we;  // restore: lanes the saving write wrote
  logic [NB-1:0][NL-1:0] rst_mark;  // ... their marks at the save
  // writeback network -> commit
  logic [NB-1:0] push_valid;  // saved old word per bank
  ogv_pkg::slot_t [NB-1:0] push_slot;
  ogv_pkg::tag_t [NB-1:0] push_tag;
  logic [NB-1:0][NL-1:0][WW-1:0] push_word;
  logic [NB-1:0][NL-1:0] push_we;  // lane enables of the save's write
  logic [NB-1:0][NL-1:0] push_rep;  // error already reported
  logic [NB-1:0][NL-1:0] rst_rep;  // marks the restore overwrote

  modport commit(
      output save,
      output rst_valid,
      output rst_slot,
      output rst_word,
      output rst_mark_we,
      output rst_mark,
      input push_valid,
      input push_slot,
      input push_tag,
      input push_word,
      input push_we,
      input push_rep,
      input rst_rep
  );
  modport wb(
      input save,
      input rst_valid,
      input rst_slot,
      input rst_word,
      input rst_mark_we,
      input rst_mark,
      output push_valid,
      output push_slot,
      output push_tag,
      output push_word,
      output push_we,
      output push_rep,
      output rst_rep
  );
endinterface
