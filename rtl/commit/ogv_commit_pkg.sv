// ogv_commit_pkg: definitions private to the commit unit.
// Function : the completion-queue entry fields (identity written at
//            allocation, result written at allocation or completion), the
//            entry kinds that need commit-time actions, the response-word
//            packing of the programming model, and the destinations of the
//            replicated flush register (also used by the top level's wiring).
// Latency  : none (definitions only).
// Handshake: none.
package ogv_commit_pkg;

  // What commit does besides answering, per entry. Only configuration
  // commands with an OK pre-status get a configuration kind.
  typedef enum logic [2:0] {
    K_VEC      = 3'd0,  // vector instruction or a command without action
    K_STORE    = 3'd1,  // store: arms the FENCE guard at commit
    K_SETVL    = 3'd2,  // configuration update, result = granted VL
    K_VCFG     = 3'd3,  // SETRM, SETTRAP: configuration update
    K_CLRTRAP  = 3'd4,  // leaves the trapped state
    K_FENCE    = 3'd5,  // waits for committed stores to finish
    K_GETFLAGS = 3'd6,  // result = accrued flags
    K_CLRFLAGS = 3'd7   // clears the accrued flags
  } cq_kind_e;

  // Identity of an entry (written at allocation).
  typedef struct packed {
    logic [ogv_pkg::SEQ_W-1:0]      seq;
    logic [ogv_pkg::HOST_TAG_W-1:0] host_tag;
    logic                           suppress;
    logic                           irq;
    cq_kind_e                       kind;
    logic                           fof;       // fault-only-first load: VL broadcast at commit
  } cq_id_t;

  // Outcome of an entry. For configuration kinds, result holds the committed
  // configuration after the command (ogv_pkg::vcfg_t in its low bits).
  typedef struct packed {
    ogv_pkg::flags_t                flags;
    logic                           trap;
    logic                           mcheck;
    ogv_pkg::cause_e                cause;
    logic [ogv_pkg::ELEM_IDX_W-1:0] elem;
    logic [ogv_pkg::LANE_W-1:0]     result;
  } cq_res_t;

  localparam int unsigned VCFG_W = $bits(ogv_pkg::vcfg_t);

  // Destinations of the flush: one flop of the commit unit each, so that no
  // unit's input-to-output path carries another unit's fan-out of the
  // flush. FMA pipe p takes copy FL_FMA + p.
  localparam int unsigned FL_CMD = 0;  // front end
  localparam int unsigned FL_ISSUE = 1;  // issue unit: clears its state
  localparam int unsigned FL_ISSUE_OUT = 2;  // issue unit: gates its outputs
  localparam int unsigned FL_MISC = 3;  // misc and convert pipe
  localparam int unsigned FL_WB = 4;  // writeback network
  localparam int unsigned FL_LSU = 5;  // load-store unit
  localparam int unsigned FL_DIV = 6;  // divide and square-root unit
  localparam int unsigned FL_SAFETY = 7;  // safety manager (lane-compare diagnostic)
  localparam int unsigned FL_FMA = 8;  // FMA pipe 0; FMA pipe p at FL_FMA + p

  function automatic int unsigned nflush(int unsigned nfma);
    return FL_FMA + nfma;
  endfunction

  function automatic logic cfg_kind(cq_kind_e k);
    return k inside {K_SETVL, K_VCFG, K_CLRTRAP, K_FENCE, K_GETFLAGS, K_CLRFLAGS};
  endfunction

  // Response word of the programming model.
  function automatic logic [ogv_pkg::RSP_W-1:0] rsp_word(
      ogv_pkg::rsp_status_e status, ogv_pkg::flags_t flags, ogv_pkg::cause_e cause,
      logic [ogv_pkg::HOST_TAG_W-1:0] htag, logic [ogv_pkg::ELEM_IDX_W-1:0] elem,
      logic [ogv_pkg::SEQ_W-1:0] seq, logic [ogv_pkg::LANE_W-1:0] result);
    logic [ogv_pkg::RSP_W-1:0] r;
    r                                                        = '0;
    r[ogv_pkg::RSP_STATUS_LSB+:$bits(ogv_pkg::rsp_status_e)] = status;
    r[ogv_pkg::RSP_FLAGS_LSB+:ogv_pkg::NFLAGS]               = flags;
    r[ogv_pkg::RSP_CAUSE_LSB+:$bits(ogv_pkg::cause_e)]       = cause;
    r[ogv_pkg::RSP_HTAG_LSB+:ogv_pkg::HOST_TAG_W]            = htag;
    r[ogv_pkg::RSP_ELEM_LSB+:ogv_pkg::ELEM_IDX_W]            = elem;
    r[ogv_pkg::RSP_SEQ_LSB+:ogv_pkg::SEQ_W]                  = seq;
    r[ogv_pkg::RSP_RESULT_LSB+:ogv_pkg::LANE_W]              = result;
    return r;
  endfunction

endpackage
