// ogv_vrf_rd_if: one VRF read port (one beat of NLANES lane words).
// Function : a client names a register beat (slot) and the reading
//            instruction (tag); the VRF returns the beat SECDED-corrected with
//            per-lane error status. orphan: the instruction was flushed in an
//            earlier cycle while the request was held; its errors are not
//            reported (the VRF reports an uncorrectable read once per tag).
// Latency  : rdata, ce and ue are valid the cycle after a granted request
//            (synchronous RAM). A read returns every write of earlier cycles;
//            a write in the same cycle is not seen.
// Handshake: req/gnt in the request cycle. FMA-pipe ports are granted always
//            (the bank phase guarantees it), requested by the issue unit
//            (client_req) and read by the pipe (client_data). Shared ports
//            are arbitrated: the client drives req, slot, tag and orphan from
//            its own registers and holds req, slot and tag until gnt (orphan
//            may rise while held), the VRF grants in the same cycle, and the
//            client uses gnt only into its own registers.
interface ogv_vrf_rd_if #(
    parameter ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE
);
  localparam int unsigned BW = ogv_pkg::beat_w(CFG);
  localparam int unsigned NL = CFG.nlanes;

  logic                    req;
  logic                    gnt;
  ogv_pkg::slot_t          slot;
  ogv_pkg::tag_t           tag;  // the reading instruction's completion-queue tag
  logic                    orphan;  // held request of an instruction flushed earlier
  logic           [BW-1:0] rdata;  // corrected data
  logic           [NL-1:0] ce;  // lane word had a corrected single-bit error
  logic           [NL-1:0] ue;  // lane word had an uncorrectable error

  modport client(
      output req,
      output slot,
      output tag,
      output orphan,
      input gnt,
      input rdata,
      input ce,
      input ue
  );
  // An FMA pipe's port is split: the issue unit (the pipe's sequencer)
  // drives the request in the launch cycle, the pipe takes the data.
  modport client_req(output req, output slot, output tag, output orphan, input gnt);
  modport client_data(input rdata, input ce, input ue);
  modport vrf(
      input req,
      input slot,
      input tag,
      input orphan,
      output gnt,
      output rdata,
      output ce,
      output ue
  );
endinterface
