// ogv_vrf_bank_if: one VRF bank's write port (writeback network -> VRF).
// Function : at most one bank write per cycle: word address (slot / nbank),
//            per-lane encoded 72-bit code words (ogv_vrf_pkg::word_t: data in
//            the low 64 bits, SECDED check bits above) and per-lane write
//            enables. The VRF may XOR an injected error into a lane word.
//            save asks the VRF to read the old word of addr on the bank's
//            history port; old_word returns it raw and old_rep its mark per
//            lane (a read that the ECC report covers found the lane word
//            uncorrectable after it was last written: it has been reported).
//            rst marks a history restore write: it puts back the marks of
//            the save, rst_mark on the lanes rst_mark_we (those the saving
//            write wrote), keeps the other marks (those lane words were never
//            overwritten), and old_rep returns the marks before it.
// Latency  : the RAM is written at the end of the cycle in which valid is
//            high; a read requested in the next cycle returns the new word.
//            old_word and old_rep are valid the cycle after save, old_rep
//            also the cycle after rst (the word and marks before the write of
//            that cycle; the mark includes a report formed in that cycle).
// Handshake: valid only (the writeback network has already arbitrated).
interface ogv_vrf_bank_if #(
    parameter ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE
);
  localparam int unsigned NL = CFG.nlanes;
  localparam int unsigned DEPTH = ogv_pkg::bank_depth(CFG);
  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                        valid;
  logic               [AW-1:0] addr;
  ogv_vrf_pkg::word_t [NL-1:0] wdata;
  logic               [NL-1:0] lane_we;
  logic                        save;  // read the old word of addr (history port)
  logic                        rst;  // restore write: put back the saved marks
  logic               [NL-1:0] rst_mark_we;  // lanes whose mark the restore sets
  logic               [NL-1:0] rst_mark;  // their marks at the save
  ogv_vrf_pkg::word_t [NL-1:0] old_word;  // raw old word, the cycle after save
  logic               [NL-1:0] old_rep;  // its lane words already reported uncorrectable

  modport wb(
      output valid,
      output addr,
      output wdata,
      output lane_we,
      output save,
      output rst,
      output rst_mark_we,
      output rst_mark,
      input old_word,
      input old_rep
  );
  modport vrf(
      input valid,
      input addr,
      input wdata,
      input lane_we,
      input save,
      input rst,
      input rst_mark_we,
      input rst_mark,
      output old_word,
      output old_rep
  );
endinterface
