// ogv_fma_beat_if: step launch from an FMA sequencer to its pipe, and the
//            pipe's in-flight view back to every sequencer.
// Function : a step is one lane pass of one destination beat. The sequencer
//            drives the read slots and generations, the destination, the
//            operation and the active 16-bit units of the beat; the first
//            pass (pass_a) of a multi-pass beat (16-bit, lane compare) only
//            holds its result, later passes (pass_b, operands from the pipe's
//            hold) follow two cycles apart and the last one writes. Back:
//            per stage record C1..C8 whether it writes, its destination slot
//            and generation, the cycles until that write, whether its result
//            is on the early forwarding bus the cycle before, and whether it is
//            a 16-bit first pass not diagnosed (elements 0 and 1 of every lane
//            word on the pipe's own half-result buses at C7 and C8).
// Latency  : the step enters the operand stage (C1) the cycle after valid.
// Handshake: valid only; the pipe never stalls.
interface ogv_fma_beat_if #(
    parameter ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE
);
  localparam int unsigned NL = CFG.nlanes;
  localparam int unsigned NST = ogv_issue_pkg::FMA_NST;
  localparam int unsigned NRD = ogv_issue_pkg::NRD;
  localparam int unsigned DW = ogv_issue_pkg::DIST_W;
  typedef ogv_fma_red_pkg::red_step_t red_t;

  // sequencer -> pipe
  logic valid;  // a step starts (C0)
  logic phase;  // free-running bank phase
  logic pass_a;  // first of several passes
  logic pass_b;  // a later pass
  logic lc;  // lane-compare diagnosed instruction
  logic [NRD-1:0] rd_en;  // VRF read: vs1, vs2, vd
  ogv_pkg::slot_t [NRD-1:0] rd_slot;
  ogv_pkg::gen_t [NRD-1:0] rd_par;  // generation read (two bits)
  logic src_hold;  // widening: sources held
  logic half;  // widening: source half
  logic wr;  // the beat is written
  ogv_pkg::slot_t wr_slot;
  logic wr_par;  // generation written
  ogv_pkg::tag_t tag;
  logic last;  // last beat of the instruction
  logic [ogv_pkg::CMD_FUNCT_W-1:0] funct;
  ogv_pkg::fp_fmt_e fmt;
  logic widen;
  logic vscalar;
  ogv_pkg::fp8_fmt_e f8a;  // FDOT4 FP8 formats
  ogv_pkg::fp8_fmt_e f8b;
  ogv_pkg::rm_e rm;
  ogv_pkg::flags_t trap_en;
  logic [ogv_pkg::LANE_W-1:0] scalar;
  logic [4*NL-1:0] act16;  // active 16-bit units
  logic [ogv_pkg::ELEM_IDX_W-1:0] elem_base;  // index of element 0 of the beat
  red_t red;  // reduction step fields
  logic nocnt;  // not counted in the pipe load
  logic ldec;  // a queued lane cycle counted down
  // pipe -> sequencers
  logic [NST-1:0] flt_valid;  // stage holds a step
  logic [NST-1:0] flt_wr;  // ... that writes a beat
  ogv_pkg::slot_t [NST-1:0] flt_slot;
  logic [NST-1:0] flt_par;
  logic [NST-1:0][DW-1:0] flt_dist;  // cycles until the write
  logic [NST-1:0] flt_early;  // early bus the cycle before
  logic [NST-1:0] flt_half;  // 16-bit first pass (half result)

  modport seq(
      output valid,
      output phase,
      output pass_a,
      output pass_b,
      output lc,
      output rd_en,
      output rd_slot,
      output rd_par,
      output src_hold,
      output half,
      output wr,
      output wr_slot,
      output wr_par,
      output tag,
      output last,
      output funct,
      output fmt,
      output widen,
      output vscalar,
      output f8a,
      output f8b,
      output rm,
      output trap_en,
      output scalar,
      output act16,
      output elem_base,
      output red,
      output nocnt,
      output ldec,
      input flt_valid,
      input flt_wr,
      input flt_slot,
      input flt_par,
      input flt_dist,
      input flt_early,
      input flt_half
  );
  modport pipe(
      input valid,
      input phase,
      input pass_a,
      input pass_b,
      input lc,
      input rd_en,
      input rd_slot,
      input rd_par,
      input src_hold,
      input half,
      input wr,
      input wr_slot,
      input wr_par,
      input tag,
      input last,
      input funct,
      input fmt,
      input widen,
      input vscalar,
      input f8a,
      input f8b,
      input rm,
      input trap_en,
      input scalar,
      input act16,
      input elem_base,
      input red,
      input nocnt,
      input ldec,
      output flt_valid,
      output flt_wr,
      output flt_slot,
      output flt_par,
      output flt_dist,
      output flt_early,
      output flt_half
  );
endinterface
