// ogv_vrf_pkg: definitions of the vector register file and writeback network.
// Function : layout of a stored lane word (64 data bits, 8 SECDED check bits),
//            the ECC error-injection request, the shared read-port client list,
//            the scrubber's constants and the bank of a register beat (slot).
// Latency  : none (definitions only).
// Handshake: vrf_inj_t.valid is a one-cycle request; see ogv_vrf.
package ogv_vrf_pkg;

  // Stored lane word: data in [LANE_W-1:0], check bits above.
  localparam int unsigned WORD_W = ogv_pkg::LANE_ECC_W;
  localparam int unsigned DATA_LSB = 0;
  localparam int unsigned CHECK_LSB = ogv_pkg::LANE_W;
  typedef logic [WORD_W-1:0] word_t;

  // Lane index as carried in fault reports and injection requests.
  localparam int unsigned LANE_IDX_W = $clog2(ogv_pkg::MAX_LANES);

  // ECC error injection (safety manager -> VRF). A request arms the injection;
  // the flip mask is XORed into the stored 72 bits of the next word written in
  // that lane (either bank), once. One bit set: single-bit error; two: double.
  typedef struct packed {
    logic                  valid;  // one-cycle request; replaces a pending one
    logic [LANE_IDX_W-1:0] lane;   // lane index (ignored when not below nlanes)
    word_t                 flip;   // bits to flip in the stored code word
  } vrf_inj_t;

  // Injection request for a single-bit (data bit 0) or double-bit (data bits 0
  // and 1) error in a lane, e.g. from the safety manager's injection target.
  function automatic vrf_inj_t ecc_inj(logic valid, logic double_err, logic [LANE_IDX_W-1:0] lane);
    vrf_inj_t r;
    r.valid = valid;
    r.lane  = lane;
    r.flip  = double_err ? word_t'(2'b11) : word_t'(1'b1);
    return r;
  endfunction

  // Shared read-port clients, in arbitration index order (round-robin).
  localparam int unsigned SH_STORE = 0;  // store data
  localparam int unsigned SH_LOAD = 1;  // load merge / old value
  localparam int unsigned SH_DIV = 2;  // divide unit operands and old value
  localparam int unsigned SH_MISC = 3;  // misc and convert pipe operands, tail merge
  localparam int unsigned NSH = 4;  // shared-port clients

  // Scrubber (register file chapter, Scrubber).
  localparam int unsigned SCRUB_MIN_INTERVAL = 16;  // shortest interval; smaller values act as it
  localparam int unsigned SCRUB_WAIT_LIMIT = 8;  // refused cycles before a scrub read takes a port
  localparam int unsigned SCRUB_QDEPTH = 4;  // read-correct write-back queue entries
  // A held shared-port request is granted within NSH cycles of the round
  // robin plus the one cycle a forced scrub read may take from it.
  localparam int unsigned SH_WAIT_BOUND = NSH + 1;

  // FMA read-port operands of a pipe (port index 3p+k).
  localparam int unsigned OPND_A = 0;  // vs1
  localparam int unsigned OPND_B = 1;  // vs2
  localparam int unsigned OPND_D = 2;  // vd (old value)

  // Bank of a register beat: slot % nbank with nbank = 2, the low slot bit;
  // the word address in the bank is the slot bits above it (slot / 2).
  localparam int unsigned BANK_BIT = 0;
  localparam int unsigned ADDR_LSB = BANK_BIT + 1;  // word address within the bank

endpackage
