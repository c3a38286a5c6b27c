// ogv_safety_pkg: definitions of the safety manager and its register view.
// Function : error-injection request (one-shot struct to the units), the
//            SAF_* and LC_* register field positions, and the fault level of
//            each fault source.
// Latency  : none (definitions only).
// Handshake: none. doc/registers.rst gives the register map.
package ogv_safety_pkg;

  // Error-injection target (REG_SAF_INJECT.TARGET).
  typedef enum logic [1:0] {
    INJ_RESIDUE    = 2'd0,  // flip a residue at pipe/lane/block/sub once
    INJ_ECC_SINGLE = 2'd1,  // flip one data bit of the next VRF write of lane
    INJ_ECC_DOUBLE = 2'd2,  // flip two data bits of the next VRF write of lane
    INJ_LANE_DATA  = 2'd3   // flip one result bit of pipe/lane/sub in a lane-compare pass
  } inj_target_e;

  // One-shot injection request: valid for one clk cycle per arming write.
  typedef struct packed {
    logic                valid;
    inj_target_e         target;
    logic [1:0]          pipe;    // FMA pipe, or 3 for divide/convert
    logic [2:0]          lane;
    ogv_pkg::res_block_e block;
    logic                sub;     // 32-bit sub-datapath
  } inject_t;

  // REG_SAF_INJECT fields
  localparam int unsigned INJ_ARM = 0;
  localparam int unsigned INJ_TARGET_LSB = 1;  // [2:1]
  localparam int unsigned INJ_PIPE_LSB = 4;  // [5:4]
  localparam int unsigned INJ_LANE_LSB = 8;  // [10:8]
  localparam int unsigned INJ_BLOCK_LSB = 12;  // [15:12]
  localparam int unsigned INJ_SUB = 16;

  // REG_SAF_FIRST fields
  localparam int unsigned FIRST_SRC_LSB = 0;  // [2:0] fault_src_e
  localparam int unsigned FIRST_PIPE_LSB = 4;  // [5:4]
  localparam int unsigned FIRST_LANE_LSB = 8;  // [10:8]
  localparam int unsigned FIRST_BLOCK_LSB = 12;  // [15:12]
  localparam int unsigned FIRST_SUB = 16;
  localparam int unsigned FIRST_VALID = 31;

  // REG_LC_CTRL / REG_LC_STATUS fields
  localparam int unsigned LC_ARM = 0;  // CTRL: write 1 arms the diagnostic once
  localparam int unsigned LC_BUSY = 0;  // STATUS: diagnostic armed or running
  localparam int unsigned LC_DONE = 1;  // STATUS: last diagnostic finished
  localparam int unsigned LC_MISMATCH = 2;  // STATUS: last diagnostic mismatched
  localparam int unsigned LC_NOT_DIAG = 3;  // STATUS: last instruction not diagnosable
  localparam int unsigned LC_STATUS_W = 4;

  // Result summary of a diagnosed instruction (FMA pipe -> safety manager,
  // valid with lc_end) and the REG_LC_RESULT fields.
  localparam int unsigned LC_PASSES_W = 8;
  typedef struct packed {
    logic [LC_PASSES_W-1:0] passes;   // passes compared (saturating)
    logic [2:0]             ppb;      // passes per beat: 2 or 4
    logic [3:0]             beat;     // first mismatching pass: destination beat mod 16
    logic [2:0]             pair;     // ... even lane of its lowest mismatching pair
    logic [1:0]             pass;     // ... its pass number within the beat
    logic                   res_mis;  // ... the pair's results differed
    logic                   flg_mis;  // ... the pair's flags differed
  } lc_res_t;

  localparam int unsigned LCR_PASSES_LSB = 0;  // [7:0]
  localparam int unsigned LCR_BEAT_LSB = 8;  // [11:8]
  localparam int unsigned LCR_PAIR_LSB = 12;  // [14:12]
  localparam int unsigned LCR_PASS_LSB = 16;  // [17:16]
  localparam int unsigned LCR_RES = 18;
  localparam int unsigned LCR_FLAGS = 19;
  localparam int unsigned LCR_PPB_LSB = 20;  // [22:20]
  localparam int unsigned LCR_VALID = 31;

  // Last result held by the safety manager (REG_LC_RESULT).
  typedef struct packed {
    logic    valid;  // a diagnosed instruction completed since the last arming
    lc_res_t res;
  } lc_last_t;

  localparam int unsigned LC_PCNT_W = 16;  // REG_LC_PASSCNT, saturating

  // Lane-compare diagnostic state (safety manager chapter).
  typedef enum logic [1:0] {
    LC_IDLE  = 2'd0,
    LC_ARMED = 2'd1,  // waiting for the next FMA instruction
    LC_RUN   = 2'd2   // the diagnosed instruction is queued or in a pipe
  } lc_state_e;

  localparam int unsigned CNT_W = 8;  // per-source saturating counter

  // First-error record.
  typedef struct packed {
    logic                 valid;
    ogv_pkg::fault_info_t info;   // info.src is the reporting port's source
  } first_err_t;

  // Fault level of each source (architecture, exceptions and faults).
  function automatic ogv_pkg::fault_level_e src_level(ogv_pkg::fault_src_e src);
    case (src)
      ogv_pkg::FSRC_ECC_CE:   return ogv_pkg::FLVL_CORRECTED;
      ogv_pkg::FSRC_RESIDUE:  return ogv_pkg::FLVL_DATA;
      ogv_pkg::FSRC_ECC_UE:   return ogv_pkg::FLVL_DATA;
      ogv_pkg::FSRC_LANE_CMP: return ogv_pkg::FLVL_DATA;
      default:                return ogv_pkg::FLVL_LOSS;  // watchdog, AXI timeout
    endcase
  endfunction

endpackage
