// ogv_vrf_wr_if: one writer's VRF write request (writeback network input).
// Function : a writer presents one beat for a register beat (slot) with
//            per-lane write enables; lane words it does not own are already
//            merged with the old value by the writer (ECC covers whole words).
//            par is the scoreboard generation the write completes; tag names
//            the writing instruction (history buffer, lane compare).
// Latency  : the write is visible to reads from the cycle after gnt.
// Handshake: req/gnt. Fixed-latency pipes reserve their slot at beat launch
//            and are granted in the cycle they present the beat; other writers
//            hold req and the payload until gnt.
interface ogv_vrf_wr_if #(
    parameter ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE
);
  localparam int unsigned BW = ogv_pkg::beat_w(CFG);
  localparam int unsigned NL = CFG.nlanes;

  logic                    req;
  logic                    gnt;
  ogv_pkg::slot_t          slot;
  logic                    par;
  ogv_pkg::tag_t           tag;
  logic           [BW-1:0] wdata;
  logic           [NL-1:0] lane_we;

  modport client(
      output req,
      output slot,
      output par,
      output tag,
      output wdata,
      output lane_we,
      input gnt
  );
  modport wb(input req, input slot, input par, input tag, input wdata, input lane_we, output gnt);
endinterface
