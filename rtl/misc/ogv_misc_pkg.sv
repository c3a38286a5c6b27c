// ogv_misc_pkg: definitions of the misc and convert pipe.
// Function : latencies, result-queue depth, element-type helpers of the
//            conversions (width, integer or FP, format), the FP8 conversion
//            control and the conversion geometry (width ratio and passes per
//            destination beat).
// Latency  : none (definitions only).
// Handshake: none. The misc and convert pipe chapter of the specification
//            gives the meaning of every figure defined here.
package ogv_misc_pkg;

  // Converter core stages: inputs of cycle t give the outputs of t + CVT_LAT.
  localparam int unsigned CVT_LAT = 3;
  // Cycles from the grant of a pass's last read to its write request and
  // grant (empty result queue, immediate grant): short operations, converts.
  localparam int unsigned SHORT_LAT = 3;
  localparam int unsigned CVT_WR_LAT = SHORT_LAT + CVT_LAT;
  // Result queue entries (completed destination beats waiting for a write).
  // A beat holds its credit from the decision of its pass-launching step to
  // the write grant of its entry: four cycles with immediate grants, so five
  // entries keep a stream of single-read beats at one per cycle.
  localparam int unsigned RQ_DEPTH = 5;

  // Residue checkers of a converter slot (k = 0 rounder, 1 integer-to-FP
  // normalizer, 2 FP-to-integer path) and of a converter core (two slots):
  // checker k of slot s is index s * CVT_NCHK_SLOT + k.
  localparam int unsigned CVT_NCHK_SLOT = 3;
  localparam int unsigned CVT_NCHK = 2 * CVT_NCHK_SLOT;
  localparam int unsigned CHK_RND = 0;
  localparam int unsigned CHK_NORM = 1;
  localparam int unsigned CHK_INT = 2;

  // Block code of converter checker k (0 to CVT_NCHK_SLOT - 1).
  function automatic ogv_pkg::res_block_e cvt_chk_block(int unsigned k);
    case (k)
      CHK_RND:  return ogv_pkg::BLK_CVT;
      CHK_NORM: return ogv_pkg::BLK_CVT_NORM;
      default:  return ogv_pkg::BLK_CVT_INT;
    endcase
  endfunction

  // Element width in bits of a conversion type.
  function automatic int unsigned type_width(ogv_pkg::elem_type_e t);
    case (t)
      ogv_pkg::TYP_FP64, ogv_pkg::TYP_I64, ogv_pkg::TYP_U64: return 64;
      ogv_pkg::TYP_FP16, ogv_pkg::TYP_BF16:                  return 16;
      default:                                               return 32;
    endcase
  endfunction

  // log2 of the element width in bits (4, 5 or 6; FP8: side_wlog).
  function automatic logic [2:0] type_wlog(ogv_pkg::elem_type_e t);
    case (t)
      ogv_pkg::TYP_FP64, ogv_pkg::TYP_I64, ogv_pkg::TYP_U64: return 3'd6;
      ogv_pkg::TYP_FP16, ogv_pkg::TYP_BF16:                  return 3'd4;
      default:                                               return 3'd5;
    endcase
  endfunction

  function automatic logic type_is_int(ogv_pkg::elem_type_e t);
    return t inside {ogv_pkg::TYP_I32, ogv_pkg::TYP_U32, ogv_pkg::TYP_I64, ogv_pkg::TYP_U64};
  endfunction

  function automatic logic type_is_signed(ogv_pkg::elem_type_e t);
    return t inside {ogv_pkg::TYP_I32, ogv_pkg::TYP_I64};
  endfunction

  // FP8 side of a conversion (command bits F8CVT, F8A, SAT): with en set,
  // the type field that is TYP_FP64 names the FP8 element of format fmt.
  typedef struct packed {
    logic              en;   // one side is FP8
    ogv_pkg::fp8_fmt_e fmt;  // its format
    logic              sat;  // narrowing to FP8: overflow saturates
  } cvt_f8_t;

  // log2 of the element width of a conversion side (3 for the FP8 side).
  function automatic logic [2:0] side_wlog(ogv_pkg::elem_type_e t, logic f8);
    if (f8 && (t == ogv_pkg::TYP_FP64)) return 3'd3;
    return type_wlog(t);
  endfunction

  // FP format of an FP type (the low two bits of its encoding).
  function automatic ogv_pkg::fp_fmt_e type_fmt(ogv_pkg::elem_type_e t);
    case (t)
      ogv_pkg::TYP_FP64: return ogv_pkg::FMT_FP64;
      ogv_pkg::TYP_FP32: return ogv_pkg::FMT_FP32;
      ogv_pkg::TYP_FP16: return ogv_pkg::FMT_FP16;
      ogv_pkg::TYP_BF16: return ogv_pkg::FMT_BF16;
      default:           return ogv_pkg::FMT_FP32;  // integer types: not used
    endcase
  endfunction

  // Element width log2 of an FP format and of an element width code.
  function automatic logic [2:0] fmt_wlog(ogv_pkg::fp_fmt_e f);
    case (f)
      ogv_pkg::FMT_FP64: return 3'd6;
      ogv_pkg::FMT_FP32: return 3'd5;
      default:           return 3'd4;
    endcase
  endfunction

  // Rounding decision of the single-rounding rounder (rounder chapter):
  // increment the magnitude at its LSB.
  function automatic logic round_up(ogv_pkg::rm_e rm, logic sign, logic lsb, logic guard,
                                    logic sticky);
    case (rm)
      ogv_pkg::RM_RNE: return guard & (sticky | lsb);
      ogv_pkg::RM_RDN: return sign & (guard | sticky);
      ogv_pkg::RM_RUP: return !sign & (guard | sticky);
      ogv_pkg::RM_RMM: return guard;
      default:         return 1'b0;  // RM_RTZ
    endcase
  endfunction

  // Kind of a sequencer step (one shared-port read or none).
  typedef enum logic [1:0] {
    STEP_NONE = 2'd0,  // no read (scalar broadcast, no-write step)
    STEP_OLD  = 2'd1,  // old destination beat for the tail merge (not counted)
    STEP_A    = 2'd2,  // beat of VS1 (counted)
    STEP_B    = 2'd3   // beat of VS2 (counted); launches a pass
  } step_e;

  // One pass through a lane datapath (short operation or converter), with
  // what the gather stage, the result queue and the completion need. Lane
  // fields are sized for MAX_LANES; a configuration uses the low NLANES.
  typedef struct packed {
    ogv_pkg::tag_t                      tag;
    logic                               cvt;         // converter pass
    logic [ogv_pkg::CMD_FUNCT_W-1:0]    funct;
    ogv_pkg::fp_fmt_e                   fmt;
    ogv_pkg::sew_e                      sew;
    ogv_pkg::elem_type_e                stype;
    ogv_pkg::elem_type_e                dtype;
    ogv_pkg::rm_e                       rm;
    ogv_pkg::flags_t                    trap_en;
    cvt_f8_t                            f8;          // FP8 side of a conversion
    logic                               widen;
    logic                               narrow;
    logic                               h16;         // 16-bit to 16-bit
    logic                               b8;          // FP8 with FP16/BF16 (two passes a beat)
    logic [1:0]                         rl;          // log2 of the width ratio
    logic [1:0]                         k;           // pass within the beat
    logic [1:0]                         jm;          // destination beat mod ratio
    logic                               has_a;       // the beat read VS1
    logic                               first;       // first pass of the uop
    logic                               beat_done;   // completes a destination beat
    logic                               instr_done;  // last pass of the uop
    logic                               write;       // the beat is written
    logic                               need_old;    // tail merge with old value
    logic                               mvfs;        // result to the completion
    ogv_pkg::slot_t                     slot;        // destination beat
    ogv_pkg::gen_t                      par;         // generation written (p + 1)
    logic [ogv_pkg::MAX_LANES*8-1:0]    keep;        // new bytes
    logic [ogv_pkg::ELEM_IDX_W-1:0]     base;        // element index of lane 0
    logic [2:0]                         stride_log;  // index step per lane
    logic [ogv_pkg::MAX_LANES-1:0][3:0] act;         // active elements
    logic                               ue;          // uncorrectable operand or old value
  } pass_t;

endpackage
