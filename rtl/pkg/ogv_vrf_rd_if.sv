// ogv_vrf_rd_if: one VRF read port (one beat of NLANES lane words).
// Function : a client names a register beat (slot); the VRF returns it
//            SECDED-corrected with per-lane error status.
// Latency  : rdata, ce and ue are valid the cycle after a granted request
//            (synchronous RAM). A read returns every write of earlier cycles;
//            a write in the same cycle is not seen.
// Handshake: req/gnt in the request cycle. FMA-pipe ports are granted always
//            (the bank phase guarantees it), requested by the issue unit
//            (client_req) and read by the pipe (client_data). Shared ports
//            are arbitrated: the client drives req and slot from its own
//            registers and holds them until gnt, the VRF grants from them in
//            the same cycle, and the client uses gnt only into its own
//            registers.
interface ogv_vrf_rd_if #(
    parameter ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE
);
  localparam int unsigned BW = ogv_pkg::beat_w(CFG);
  localparam int unsigned NL = CFG.nlanes;

  logic                    req;
  logic                    gnt;
  ogv_pkg::slot_t          slot;
  logic           [BW-1:0] rdata;  // corrected data
  logic           [NL-1:0] ce;  // lane word had a corrected single-bit error
  logic           [NL-1:0] ue;  // lane word had an uncorrectable error

  modport client(output req, output slot, input gnt, input rdata, input ce, input ue);
  // An FMA pipe's port is split: the issue unit (the pipe's sequencer)
  // drives the request in the launch cycle, the pipe takes the data.
  modport client_req(output req, output slot, input gnt);
  modport client_data(input rdata, input ce, input ue);
  modport vrf(input req, input slot, output gnt, output rdata, output ce, output ue);
endinterface
