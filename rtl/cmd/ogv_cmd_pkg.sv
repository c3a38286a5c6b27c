// ogv_cmd_pkg: definitions private to the command front end.
// Function : the command-queue entry (an assembled frame), the frame length
//            rule of the programming model's command-stream table, and the
//            vector configuration state held by the front end.
// Latency  : none (definitions only).
// Handshake: none.
package ogv_cmd_pkg;

  // Scalar beats a frame may carry after its command word.
  localparam int unsigned MAX_SCALARS = 2;
  // Beat counter width in a frame: counts 0..3 and saturates at 3 (too long).
  localparam int unsigned FRAME_CNT_W = 2;

  // One assembled frame as it waits in the command queue.
  typedef struct packed {
    logic                                       malformed;  // early or late TLAST
    logic [ogv_pkg::CMD_W-1:0]                  word;       // command word
    logic [MAX_SCALARS-1:0][ogv_pkg::CMD_W-1:0] scalar;     // scalar beats, [0] first
  } frame_t;

  // Reset state of the vector configuration (programming model: VL 0, SEW 32,
  // LMUL 1, rounding RNE, no trap enabled).
  localparam ogv_pkg::vcfg_t VCFG_RESET = '{
      vl: '0,
      sew: ogv_pkg::SEW_32,
      lmul: ogv_pkg::LMUL_1,
      rm: ogv_pkg::RM_RNE,
      trap_en: '0
  };

  // Number of scalar beats that follow a command word (programming model,
  // command-stream table). Commands of unknown class or function carry none;
  // they are illegal whatever their length.
  function automatic logic [FRAME_CNT_W-1:0] frame_scalars(logic [ogv_pkg::CMD_W-1:0] w);
    logic [ogv_pkg::CMD_CLASS_W-1:0] cls;
    logic [ogv_pkg::CMD_FUNCT_W-1:0] fn;
    logic                            vscal;
    cls   = w[ogv_pkg::CMD_CLASS_LSB+:ogv_pkg::CMD_CLASS_W];
    fn    = w[ogv_pkg::CMD_FUNCT_LSB+:ogv_pkg::CMD_FUNCT_W];
    vscal = w[ogv_pkg::CMD_VSCALAR];
    case (cls)
      ogv_pkg::CLS_FMA: return FRAME_CNT_W'(vscal);
      ogv_pkg::CLS_DIV: return (fn == ogv_pkg::DIV_SQRT) ? FRAME_CNT_W'(0) : FRAME_CNT_W'(vscal);
      ogv_pkg::CLS_MISC: begin
        if (fn <= ogv_pkg::MISC_FLE) return FRAME_CNT_W'(vscal);
        if (fn == ogv_pkg::MISC_MVVF) return FRAME_CNT_W'(1);
        return FRAME_CNT_W'(0);
      end
      ogv_pkg::CLS_LOAD, ogv_pkg::CLS_STORE: begin
        return (fn == ogv_pkg::LS_STRIDED) ? FRAME_CNT_W'(2) : FRAME_CNT_W'(1);
      end
      default:          return FRAME_CNT_W'(0);
    endcase
  endfunction

endpackage
