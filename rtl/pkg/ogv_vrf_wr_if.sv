// ogv_vrf_wr_if: one writer's VRF write request (writeback network input).
// Function : a writer presents one beat for a register beat (slot) with
//            per-lane write enables; lane words it does not own are already
//            merged with the old value by the writer (ECC covers whole words).
//            par is the scoreboard generation the write completes; tag names
//            the writing instruction (history buffer, lane compare). old_ue
//            marks the lane words whose old value this instruction read from
//            the VRF (merge read or source) and found uncorrectable: the VRF
//            has reported that error, so the history buffer does not report
//            it again when it restores the saved copy.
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
  logic           [NL-1:0] old_ue;  // per lane: old word read and reported uncorrectable

  modport client(
      output req,
      output slot,
      output par,
      output tag,
      output wdata,
      output lane_we,
      output old_ue,
      input gnt
  );
  modport wb(
      input req,
      input slot,
      input par,
      input tag,
      input wdata,
      input lane_we,
      input old_ue,
      output gnt
  );
endinterface
