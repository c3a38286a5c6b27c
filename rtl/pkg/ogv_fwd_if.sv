// ogv_fwd_if: result (forwarding) bus of a pipe.
// Function : the beat a pipe produces this cycle, with its destination slot
//            and generation, to the operand stages of every pipe. PAR_W: bits
//            of the generation on the bus (the FMA pipes carry its parity, the
//            misc pipe the whole two-bit generation).
// Latency  : valid in the cycle named by the producing pipe's stage map.
// Handshake: valid only (broadcast).
interface ogv_fwd_if #(
    parameter ogv_pkg::cfg_t CFG   = ogv_pkg::CFG_EDGE,
    parameter int unsigned   PAR_W = 1
);
  localparam int unsigned BW = ogv_pkg::beat_w(CFG);
  localparam int unsigned NL = CFG.nlanes;

  logic                       valid;
  ogv_pkg::slot_t             slot;
  logic           [PAR_W-1:0] par;
  logic           [   BW-1:0] data;
  logic           [   NL-1:0] lane_we;

  modport src(output valid, output slot, output par, output data, output lane_we);
  modport dst(input valid, input slot, input par, input data, input lane_we);
endinterface
