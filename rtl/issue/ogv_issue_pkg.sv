// ogv_issue_pkg: definitions of the issue unit and the FMA pipe shell.
// Function : the reduced FMA instruction record held in the per-pipe queues,
//            the bank phase rule, FMA pipe timing constants (write distance of
//            a launched step, forwarding points) and the operand-stage helper
//            functions (16-bit pass selection, scalar broadcast, the constant
//            1.0 per format).
// Latency  : none (definitions only).
// Handshake: none.
package ogv_issue_pkg;

  // ---------------------------------------------------------------------------
  // FMA pipe timing (cycles after the launch cycle C0)
  // ---------------------------------------------------------------------------
  localparam int unsigned FMA_NST = 8;  // stage records C1..C8 visible to the sequencers
  localparam int unsigned FMA_WLAT = 8;  // launch to writeback (C8)
  localparam int unsigned FMA_WLAT16 = 10;  // 16-bit first pass to writeback of its beat
  localparam int unsigned FMA_WLAT_LC16 = 14;  // diagnosed FP16/BF16 first pass to writeback
  localparam int unsigned PASS_GAP = 2;  // cycles between the passes of a beat
  localparam int unsigned DIST_W = 4;  // width of a write distance
  localparam int unsigned STEP_W = 6;  // sequencer step counter (up to 2 x 16 steps)
  localparam int unsigned LOAD_W = 10;  // queued lane cycles of a pipe
  localparam int unsigned EST_W = LOAD_W + 1;  // launch estimate of the pipe choice
  localparam int unsigned RD_VS1 = 0;  // read port indices of a pipe
  localparam int unsigned RD_VS2 = 1;
  localparam int unsigned RD_VD = 2;
  localparam int unsigned NRD = 3;

  // ---------------------------------------------------------------------------
  // Instruction record of a per-pipe queue (the fields the FMA path needs)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    ogv_pkg::tag_t                   tag;
    logic [ogv_pkg::CMD_FUNCT_W-1:0] funct;
    ogv_pkg::fp_fmt_e                fmt;
    logic                            widen;
    logic                            vscalar;
    ogv_pkg::fp8_fmt_e               f8a;        // FDOT4 FP8 formats
    ogv_pkg::fp8_fmt_e               f8b;
    ogv_pkg::rm_e                    rm;
    ogv_pkg::flags_t                 trap_en;
    logic [ogv_pkg::VREG_W-1:0]      vd;
    logic [ogv_pkg::VREG_W-1:0]      vs1;
    logic [ogv_pkg::VREG_W-1:0]      vs2;
    logic                            rd_vd;      // vd is a counted source (accumulate)
    logic                            rd_vs1;     // vs1 is a counted source (not scalar)
    logic                            rd_vs2;
    logic [ogv_pkg::LANE_W-1:0]      scalar;
    logic [ogv_pkg::VL_W-1:0]        vl;
    logic [ogv_pkg::GRP_BEAT_W-1:0]  src_beats;
    logic [ogv_pkg::GRP_BEAT_W-1:0]  dst_beats;
    ogv_pkg::grp_par_t               par_vd;
    ogv_pkg::grp_par_t               par_vs1;
    ogv_pkg::grp_par_t               par_vs2;
    logic                            lc;         // lane-compare diagnostic: two passes per beat
  } fma_uop_t;

  function automatic fma_uop_t fma_uop_of(ogv_pkg::uop_t u);
    fma_uop_t f;
    f.tag       = u.tag;
    f.funct     = u.funct;
    f.fmt       = u.fmt;
    f.widen     = u.widen;
    f.vscalar   = u.vscalar;
    f.f8a       = u.f8a;
    f.f8b       = u.f8b;
    f.rm        = u.rm;
    f.trap_en   = u.trap_en;
    f.vd        = u.vd;
    f.vs1       = u.vs1;
    f.vs2       = u.vs2;
    f.rd_vd     = u.rd_vd;
    f.rd_vs1    = u.rd_vs1 && !u.vscalar;
    f.rd_vs2    = u.rd_vs2;
    f.scalar    = u.scalar;
    f.vl        = u.vl;
    f.src_beats = u.src_beats;
    f.dst_beats = u.dst_beats;
    f.par_vd    = u.par_vd;
    f.par_vs1   = u.par_vs1;
    f.par_vs2   = u.par_vs2;
    f.lc        = 1'b0;
    return f;
  endfunction

  // Reductions (FMA functions REDUSUM to REDMIN): one destination beat, the
  // seed read from beat 0 of vs1 only.
  function automatic logic fma_is_red(logic [ogv_pkg::CMD_FUNCT_W-1:0] funct);
    return funct >= ogv_pkg::CMD_FUNCT_W'(ogv_pkg::FMA_REDUSUM) &&
        funct <= ogv_pkg::CMD_FUNCT_W'(ogv_pkg::FMA_REDMIN);
  endfunction

  // Queue cost of a reduction with VL > 0 (the pipe choice's estimate of the
  // cycles it holds its pipe): the ordered sum one dependent-add distance per
  // element, the tree order its source reads and one distance per level.
  // The sequencer counts it down one per cycle without another counted step.
  function automatic logic [LOAD_W-1:0] red_cost(
      logic [ogv_pkg::CMD_FUNCT_W-1:0] funct, logic [ogv_pkg::VL_W-1:0] vl,
      logic [ogv_pkg::GRP_BEAT_W-1:0] beats, int unsigned nl);
    int unsigned c;
    if (funct == ogv_pkg::FMA_REDOSUM) c = 6 * int'(vl) + 8;
    else c = 2 * int'(beats) + 6 * ($clog2(int'(beats) + 1) + $clog2(nl) + 4);
    if (c > (1 << LOAD_W) / 2) c = (1 << LOAD_W) / 2;
    return LOAD_W'(c);
  endfunction

  // Lane-compare diagnostic: every FMA instruction but FP64 with one lane
  // (FMA pipe chapter).
  function automatic logic lc_diagnosable(ogv_pkg::fp_fmt_e fmt, logic widen, int unsigned nl);
    return widen || fmt != ogv_pkg::FMT_FP64 || nl > 1;
  endfunction

  // 16-bit non-widening: every beat runs at least two lane passes (one per
  // 16-bit half of the lane words).
  function automatic logic is_two_pass(ogv_pkg::fp_fmt_e fmt, logic widen);
    return (fmt == ogv_pkg::FMT_FP16 || fmt == ogv_pkg::FMT_BF16) && !widen;
  endfunction

  // Lane passes per step: 1; 2 for a 16-bit beat and for a diagnosed step;
  // 4 for a diagnosed 16-bit beat. Passes start PASS_GAP cycles apart and the
  // last one writes, FMA_WLAT cycles after it starts.
  function automatic logic [2:0] npass(ogv_pkg::fp_fmt_e fmt, logic widen, logic lc);
    if (is_two_pass(fmt, widen) && lc) return 3'd4;
    if (is_two_pass(fmt, widen) || lc) return 3'd2;
    return 3'd1;
  endfunction

  // Launch-to-write distance of a step of npass passes.
  function automatic int unsigned step_wlat(logic [2:0] np);
    return FMA_WLAT + PASS_GAP * (int'(np) - 1);
  endfunction

  // Pass of a multi-pass step that computes 16-bit unit e (0..3) of lane
  // word l (bit 0 of l given): a 16-bit beat takes elements 2h and 2h + 1 of
  // every word in pass h; a diagnosed step computes the copy of lane 2k + s
  // (one lane: of sub-datapath s) in both lanes of the pair (FMA pipe
  // chapter, Lane-compare diagnostic).
  function automatic logic [1:0] unit_pass(logic two16, logic lc, logic one_lane, logic l_odd,
                                           logic [1:0] e);
    if (!lc) return {1'b0, e[1]};
    if (two16) return one_lane ? e : {e[1], l_odd};
    return one_lane ? {1'b0, e[1]} : {1'b0, l_odd};
  endfunction

  // ---------------------------------------------------------------------------
  // Bank phase rule (the one place it is defined). Pipe p may start a beat of
  // bank k only in a cycle where (phase + p) % 2 == k, phase being a
  // free-running bit; the two pipes then never share a bank's FMA read ports,
  // and, the write distance being even, never a bank's write port. With one
  // pipe every bank is allowed in every cycle.
  // ---------------------------------------------------------------------------
  function automatic logic phase_ok(logic bank, logic phase, logic pipe_odd, logic two_pipes);
    if (!two_pipes) return 1'b1;
    return bank == (phase ^ pipe_odd);
  endfunction

  // ---------------------------------------------------------------------------
  // Operand-stage helpers (per 64-bit lane word)
  // ---------------------------------------------------------------------------
  // 1.0 in the lane input layout of a format (16-bit: in bits [15:0] of each
  // 32-bit half).
  function automatic logic [63:0] one_of(ogv_pkg::fp_fmt_e fmt);
    case (fmt)
      ogv_pkg::FMT_FP64: return 64'h3FF0_0000_0000_0000;
      ogv_pkg::FMT_FP32: return 64'h3F80_0000_3F80_0000;
      ogv_pkg::FMT_FP16: return 64'h0000_3C00_0000_3C00;
      default:           return 64'h0000_3F80_0000_3F80;  // BF16
    endcase
  endfunction

  // Scalar broadcast of the low source-width bits to every element of a word.
  function automatic logic [63:0] bcast(ogv_pkg::fp_fmt_e fmt, logic [63:0] s);
    case (fmt)
      ogv_pkg::FMT_FP64: return s;
      ogv_pkg::FMT_FP32: return {2{s[31:0]}};
      default:           return {4{s[15:0]}};
    endcase
  endfunction

  // 16-bit pass selection: pass 0 takes elements 0 and 1 of a lane word,
  // pass 1 elements 2 and 3, into bits [15:0] and [47:32].
  function automatic logic [63:0] pass16(logic [63:0] w, logic pass);
    return pass ? {16'h0, w[63:48], 16'h0, w[47:32]} : {16'h0, w[31:16], 16'h0, w[15:0]};
  endfunction

endpackage
