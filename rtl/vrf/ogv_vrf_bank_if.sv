// ogv_vrf_bank_if: one VRF bank's write port (writeback network -> VRF).
// Function : at most one bank write per cycle: word address (slot / nbank),
//            per-lane encoded 72-bit code words (ogv_vrf_pkg::word_t: data in
//            the low 64 bits, SECDED check bits above) and per-lane write
//            enables. The VRF may XOR an injected error into a lane word.
// Latency  : the RAM is written at the end of the cycle in which valid is
//            high; a read requested in the next cycle returns the new word.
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

  modport wb(output valid, output addr, output wdata, output lane_we);
  modport vrf(input valid, input addr, input wdata, input lane_we);
endinterface
