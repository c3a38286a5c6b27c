// ogv_pkg: shared definitions of Ogive-VFU.
// Function : configuration record and the two shipped configurations, derived
//            geometry helpers, command/response word layout and encodings, FP
//            format descriptors, cause codes, fault sources, register map,
//            micro-instruction and completion-report records.
// Latency  : none (definitions only).
// Handshake: none. The programming model chapter of the specification gives
//            the meaning of every field defined here.
package ogv_pkg;

  // ---------------------------------------------------------------------------
  // Configuration record
  // ---------------------------------------------------------------------------
  typedef struct packed {
    int unsigned nlanes;       // 64-bit lanes; beat = 64 x nlanes bits
    int unsigned nfma;         // FMA pipes
    int unsigned vlen;         // bits per vector register
    int unsigned cmdq_depth;   // command queue entries
    int unsigned cq_depth;     // completion queue entries (instructions in flight)
    int unsigned nrd_out;      // outstanding AXI read bursts
    int unsigned nwr_out;      // outstanding AXI write bursts
    int unsigned nmpu;         // MPU regions
    int unsigned nbank;        // VRF banks per lane, interleaved by beat index
    int unsigned nread_fma;    // VRF read ports per bank for the FMA pipe in phase
    int unsigned uq_depth;     // per-unit instruction queue entries
    int unsigned hb_depth;     // history buffer entries (one beat each), split over the banks
    int unsigned ldb_depth;    // load landing buffer entries (one beat each)
    int unsigned stb_depth;    // store buffer entries (one beat each)
    int unsigned force_macro;  // 1: VRF, history, landing and store buffers in macros
  } cfg_t;

  // Edge-inference (main) configuration.
  localparam cfg_t CFG_EDGE = '{
      nlanes: 4,
      nfma: 2,
      vlen: 512,
      cmdq_depth: 16,
      cq_depth: 16,
      nrd_out: 16,
      nwr_out: 8,
      nmpu: 8,
      nbank: 2,
      nread_fma: 3,
      uq_depth: 4,
      hb_depth: 256,
      ldb_depth: 128,
      stb_depth: 64,
      force_macro: 0
  };

  // Safety-monitor configuration.
  localparam cfg_t CFG_SAFETY = '{
      nlanes: 1,
      nfma: 1,
      vlen: 128,
      cmdq_depth: 4,
      cq_depth: 4,
      nrd_out: 4,
      nwr_out: 2,
      nmpu: 2,
      nbank: 2,
      nread_fma: 3,
      uq_depth: 2,
      hb_depth: 64,
      ldb_depth: 32,
      stb_depth: 16,
      force_macro: 1
  };

  // Top-level selector (a plain integer so that every tool can set it with -G).
  localparam int unsigned CONFIG_EDGE = 0;
  localparam int unsigned CONFIG_SAFETY = 1;

  function automatic cfg_t cfg_select(int unsigned config_id);
    return (config_id == CONFIG_SAFETY) ? CFG_SAFETY : CFG_EDGE;
  endfunction

  // ---------------------------------------------------------------------------
  // Fixed geometry and maxima (record widths do not depend on the configuration)
  // ---------------------------------------------------------------------------
  localparam int unsigned LANE_W = 64;  // bits per lane word
  localparam int unsigned ECC_W = 8;  // SECDED check bits per lane word
  localparam int unsigned LANE_ECC_W = LANE_W + ECC_W;
  localparam int unsigned NVREG = 32;  // architectural vector registers
  localparam int unsigned VREG_W = 5;
  localparam int unsigned MAX_LANES = 8;
  localparam int unsigned MAX_BPR = 4;  // beats per register, maximum
  localparam int unsigned MAX_LMUL = 8;
  localparam int unsigned MAX_GRP_BEATS = MAX_LMUL * MAX_BPR;  // beats in a register group
  localparam int unsigned GRP_BEAT_W = $clog2(MAX_GRP_BEATS + 1);
  localparam int unsigned SLOT_W = $clog2(NVREG * MAX_BPR);  // register beat index
  localparam int unsigned VL_W = 12;  // VL up to 2048
  localparam int unsigned ELEM_IDX_W = 16;  // element index in reports
  localparam int unsigned MAX_CQ = 16;
  localparam int unsigned TAG_IDX_W = $clog2(MAX_CQ);
  localparam int unsigned HOST_TAG_W = 16;
  localparam int unsigned SEQ_W = 16;

  // AXI widths. Data width is 64 x nlanes (see axi_data_w()).
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_MAX_BURST = 8;  // beats per burst
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned CMD_W = 64;  // s_cmd TDATA
  localparam int unsigned RSP_W = 128;  // m_rsp TDATA

  // Derived geometry of a configuration.
  function automatic int unsigned beat_w(cfg_t c);
    return LANE_W * c.nlanes;
  endfunction
  function automatic int unsigned bpr(cfg_t c);  // beats per register
    return c.vlen / (LANE_W * c.nlanes);
  endfunction
  function automatic int unsigned nslot(cfg_t c);  // register beats in the VRF
    return NVREG * bpr(c);
  endfunction
  function automatic int unsigned bank_depth(cfg_t c);  // words per bank per lane
    return nslot(c) / c.nbank;
  endfunction
  function automatic int unsigned axi_data_w(cfg_t c);
    return LANE_W * c.nlanes;
  endfunction
  function automatic int unsigned axi_strb_w(cfg_t c);
    return axi_data_w(c) / 8;
  endfunction

  // Elaboration-time check of a configuration; returns 1 when legal.
  function automatic bit cfg_legal(cfg_t c);
    bit ok;
    ok = 1'b1;
    if (!(c.nlanes inside {1, 2, 4, 8})) ok = 1'b0;
    if (c.nfma < 1 || c.nfma > 2) ok = 1'b0;
    if (c.vlen % (LANE_W * c.nlanes) != 0) ok = 1'b0;
    if (bpr(c) < 1 || bpr(c) > MAX_BPR) ok = 1'b0;
    if (bpr(c) % c.nbank != 0) ok = 1'b0;
    if (c.cq_depth < 2 || c.cq_depth > MAX_CQ) ok = 1'b0;
    if ((c.cq_depth & (c.cq_depth - 1)) != 0) ok = 1'b0;
    if (c.cmdq_depth < 2) ok = 1'b0;
    if (c.nrd_out < 1 || c.nrd_out > (1 << AXI_ID_W)) ok = 1'b0;
    if (c.nwr_out < 1 || c.nwr_out > (1 << AXI_ID_W)) ok = 1'b0;
    if (c.nmpu < 1 || c.nmpu > 16) ok = 1'b0;
    if (c.nbank != 2) ok = 1'b0;
    if (c.nread_fma != 3) ok = 1'b0;
    if (c.ldb_depth < AXI_MAX_BURST) ok = 1'b0;
    if (c.stb_depth < AXI_MAX_BURST) ok = 1'b0;
    // history buffer: a power of two per bank holding one largest group
    if ((c.hb_depth / c.nbank) * c.nbank != c.hb_depth) ok = 1'b0;
    if ((c.hb_depth / c.nbank) < (MAX_LMUL * bpr(c)) / c.nbank) ok = 1'b0;
    if (((c.hb_depth / c.nbank) & ((c.hb_depth / c.nbank) - 1)) != 0) ok = 1'b0;
    return ok;
  endfunction

  // ---------------------------------------------------------------------------
  // Element formats and rounding
  // ---------------------------------------------------------------------------
  // FP format of an operand (command FMT field).
  typedef enum logic [1:0] {
    FMT_FP64 = 2'd0,
    FMT_FP32 = 2'd1,
    FMT_FP16 = 2'd2,
    FMT_BF16 = 2'd3
  } fp_fmt_e;

  // Element type for conversions (command STYPE/DTYPE fields).
  typedef enum logic [2:0] {
    TYP_FP64 = 3'd0,
    TYP_FP32 = 3'd1,
    TYP_FP16 = 3'd2,
    TYP_BF16 = 3'd3,
    TYP_I32  = 3'd4,
    TYP_U32  = 3'd5,
    TYP_I64  = 3'd6,
    TYP_U64  = 3'd7
  } elem_type_e;

  // Selected element width (vector configuration).
  typedef enum logic [1:0] {
    SEW_8  = 2'd0,  // loads, stores and FP8 operations only
    SEW_16 = 2'd1,
    SEW_32 = 2'd2,
    SEW_64 = 2'd3
  } sew_e;

  // Register group multiplier (vector configuration).
  typedef enum logic [1:0] {
    LMUL_1 = 2'd0,
    LMUL_2 = 2'd1,
    LMUL_4 = 2'd2,
    LMUL_8 = 2'd3
  } lmul_e;

  // IEEE 754 rounding modes; RM_DYN in a command selects the dynamic mode.
  typedef enum logic [2:0] {
    RM_RNE = 3'd0,  // to nearest, ties to even
    RM_RTZ = 3'd1,  // toward zero
    RM_RDN = 3'd2,  // toward negative infinity
    RM_RUP = 3'd3,  // toward positive infinity
    RM_RMM = 3'd4,  // to nearest, ties away from zero
    RM_DYN = 3'd7   // command field only: use the dynamic rounding mode
  } rm_e;

  // Floating-point exception flags, one bit each (flags_t bit positions).
  localparam int unsigned FLAG_NX = 0;  // inexact
  localparam int unsigned FLAG_UF = 1;  // underflow
  localparam int unsigned FLAG_OF = 2;  // overflow
  localparam int unsigned FLAG_DZ = 3;  // divide by zero
  localparam int unsigned FLAG_NV = 4;  // invalid operation
  localparam int unsigned NFLAGS = 5;
  typedef logic [NFLAGS-1:0] flags_t;

  // Per-beat operation of an FMA lane. The pipe maps the command function onto
  // result = (neg_prod ? -1 : 1) * a * b + (neg_add ? -1 : 1) * c, or the
  // rounded product alone when no_add is set.
  typedef struct packed {
    fp_fmt_e fmt;       // source format (FP16/BF16: one element per 32-bit half)
    logic    widen;     // 16-bit sources, FP32 result
    rm_e     rm;        // resolved rounding mode
    logic    neg_prod;  // negate the product
    logic    neg_add;   // negate the addend
    logic    no_add;    // multiply only: the addend is absent
  } fma_op_t;

  // FP8 formats (OCP OFP8): command bits F8A and F8B, and the lane's FDOT4
  // control. With en set the lane computes one FDOT4 per 32-bit half: four
  // products of the bytes of a (fmt_a) and b (fmt_b) plus the FP32 addend.
  typedef enum logic {
    FP8_E4M3 = 1'b0,  // bias 7, no infinity, NaN only at S.1111.111
    FP8_E5M2 = 1'b1   // bias 15, IEEE 754 infinities and NaNs
  } fp8_fmt_e;

  typedef struct packed {
    logic     en;     // FDOT4 beat (op fmt FP32, no negation, addend present)
    fp8_fmt_e fmt_a;  // format of a (vs1 or the scalar)
    fp8_fmt_e fmt_b;  // format of b (vs2)
  } fma_dot_t;

  function automatic int unsigned fmt_exp_w(fp_fmt_e f);
    case (f)
      FMT_FP64: return 11;
      FMT_FP32: return 8;
      FMT_FP16: return 5;
      default:  return 8;  // BF16
    endcase
  endfunction
  function automatic int unsigned fmt_man_w(fp_fmt_e f);
    case (f)
      FMT_FP64: return 52;
      FMT_FP32: return 23;
      FMT_FP16: return 10;
      default:  return 7;  // BF16
    endcase
  endfunction
  function automatic int unsigned fmt_width(fp_fmt_e f);
    case (f)
      FMT_FP64: return 64;
      FMT_FP32: return 32;
      default:  return 16;
    endcase
  endfunction

  // Canonical quiet NaNs (the NaN policy: every NaN result is canonical).
  localparam logic [63:0] QNAN_FP64 = 64'h7FF8_0000_0000_0000;
  localparam logic [31:0] QNAN_FP32 = 32'h7FC0_0000;
  localparam logic [15:0] QNAN_FP16 = 16'h7E00;
  localparam logic [15:0] QNAN_BF16 = 16'h7FC0;

  // ---------------------------------------------------------------------------
  // Command word (64 bits, first beat of a command frame)
  // ---------------------------------------------------------------------------
  // Common fields (all classes)
  localparam int unsigned CMD_CLASS_LSB = 0;  // [3:0]
  localparam int unsigned CMD_CLASS_W = 4;
  localparam int unsigned CMD_FUNCT_LSB = 4;  // [9:4]
  localparam int unsigned CMD_FUNCT_W = 6;
  localparam int unsigned CMD_SUPPRESS = 32;  // suppress the OK response
  localparam int unsigned CMD_IRQ = 33;  // completion interrupt when it commits
  localparam int unsigned CMD_HTAG_LSB = 48;  // [63:48] host tag, echoed
  // Vector classes (FMA, DIV, MISC, LOAD, STORE)
  localparam int unsigned CMD_VD_LSB = 10;  // [14:10] destination (store: data source)
  localparam int unsigned CMD_VS1_LSB = 15;  // [19:15]
  localparam int unsigned CMD_VS2_LSB = 20;  // [24:20]
  localparam int unsigned CMD_RM_LSB = 25;  // [27:25] rm_e
  localparam int unsigned CMD_FMT_LSB = 28;  // [29:28] fp_fmt_e
  localparam int unsigned CMD_VSCALAR = 30;  // vs1 replaced by the scalar beat
  localparam int unsigned CMD_WIDEN = 31;  // widening 16-bit -> FP32
  localparam int unsigned CMD_DTYPE_LSB = 34;  // [36:34] MISC convert: destination type
  localparam int unsigned CMD_STYPE_LSB = 37;  // [39:37] MISC convert: source type
  localparam int unsigned CMD_RSVD_LSB = 40;  // [47:40] reserved, must be zero
  localparam int unsigned CMD_RSVD_W = 8;
  // LOAD and STORE: segmented and fault-only-first accesses (part of the
  // reserved field above; bits not used by a class stay reserved).
  localparam int unsigned CMD_NF_LSB = 40;  // [42:40] NF - 1 (0: one field)
  localparam int unsigned CMD_NF_W = 3;
  localparam int unsigned CMD_FOF = 43;  // LOAD LS_UNIT: fault-only-first
  localparam int unsigned MAX_NF = 8;  // fields of a segment, at most
  localparam int unsigned NF_W = 3;  // NF - 1
  // FP8 command bits (part of the field above; zero where not defined)
  localparam int unsigned CMD_F8A = 44;  // FDOT4 a / CVT FP8 side: fp8_fmt_e
  localparam int unsigned CMD_F8B = 45;  // FDOT4 b: fp8_fmt_e
  localparam int unsigned CMD_F8CVT = 46;  // MISC CVT: one side is FP8
  localparam int unsigned CMD_SAT = 47;  // MISC CVT to FP8: overflow saturates
  // Configuration class
  localparam int unsigned CMD_SEW_LSB = 10;  // SETVL [11:10] sew_e
  localparam int unsigned CMD_LMUL_LSB = 12;  // SETVL [13:12] lmul_e
  localparam int unsigned CMD_AVL_LSB = 16;  // SETVL [31:16] application vector length
  localparam int unsigned CMD_AVL_W = 16;
  localparam int unsigned CMD_SETRM_LSB = 10;  // SETRM [12:10] rm_e (RM_DYN illegal)
  localparam int unsigned CMD_TRAPEN_LSB = 10;  // SETTRAP [14:10] flags_t of enabled traps

  typedef enum logic [3:0] {
    CLS_CFG   = 4'd0,
    CLS_FMA   = 4'd1,
    CLS_DIV   = 4'd2,
    CLS_MISC  = 4'd3,
    CLS_LOAD  = 4'd4,
    CLS_STORE = 4'd5
  } cmd_class_e;

  // Configuration functions (executed by the command front end, in order).
  typedef enum logic [5:0] {
    CFG_SETVL    = 6'd0,  // grant VL = min(AVL, VLMAX); response returns it
    CFG_SETRM    = 6'd1,  // set the dynamic rounding mode
    CFG_SETTRAP  = 6'd2,  // set the trap enables
    CFG_CLRTRAP  = 6'd3,  // leave the trapped state
    CFG_FENCE    = 6'd4,  // completes after all older work, store responses included
    CFG_GETFLAGS = 6'd5,  // response returns the accrued flags
    CFG_CLRFLAGS = 6'd6   // clear the accrued flags
  } cfg_funct_e;

  // FMA-pipe functions. a = vs1 (or the scalar), b = vs2, d = vd.
  typedef enum logic [5:0] {
    FMA_ADD   = 6'd0,   // d = b + a
    FMA_SUB   = 6'd1,   // d = b - a
    FMA_RSUB  = 6'd2,   // d = a - b
    FMA_MUL   = 6'd3,   // d = b * a
    FMA_MACC  = 6'd4,   // d = +(a * b) + d
    FMA_NMACC = 6'd5,   // d = -(a * b) - d
    FMA_MSAC  = 6'd6,   // d = +(a * b) - d
    FMA_NMSAC = 6'd7,   // d = -(a * b) + d
    FMA_MADD  = 6'd8,   // d = +(a * d) + b
    FMA_NMADD = 6'd9,   // d = -(a * d) - b
    FMA_MSUB  = 6'd10,  // d = +(a * d) - b
    FMA_NMSUB = 6'd11,  // d = -(a * d) + b
    FMA_FDOT4 = 6'd16   // d = d + sum of four FP8 products (FP32 d, FP8 a and b)
  } fma_funct_e;

  // FMA-pipe reductions of the group vs2 with the seed vs1[0] into vd[0]
  // (programming model, Reductions).
  localparam logic [5:0] FMA_REDUSUM = 6'd12;  // unordered sum, the tree order
  localparam logic [5:0] FMA_REDOSUM = 6'd13;  // ordered sum
  localparam logic [5:0] FMA_REDMAX = 6'd14;  // maximumNumber, the tree order
  localparam logic [5:0] FMA_REDMIN = 6'd15;  // minimumNumber, the tree order

  // Divide/square-root functions.
  typedef enum logic [5:0] {
    DIV_DIV  = 6'd0,  // d = b / a
    DIV_RDIV = 6'd1,  // d = a / b
    DIV_SQRT = 6'd2   // d = sqrt(b)
  } div_funct_e;

  // Misc/convert functions.
  typedef enum logic [5:0] {
    MISC_MIN   = 6'd0,   // d = minimumNumber(b, a)
    MISC_MAX   = 6'd1,   // d = maximumNumber(b, a)
    MISC_SGNJ  = 6'd2,   // d = |b| with sign of a
    MISC_SGNJN = 6'd3,   // d = |b| with inverted sign of a
    MISC_SGNJX = 6'd4,   // d = b with sign(b) xor sign(a)
    MISC_FEQ   = 6'd5,   // d = all ones if b == a else zero (quiet)
    MISC_FLT   = 6'd6,   // d = all ones if b < a else zero (signaling)
    MISC_FLE   = 6'd7,   // d = all ones if b <= a else zero (signaling)
    MISC_CLASS = 6'd8,   // d = 10-bit class mask of b, zero extended
    MISC_MVVF  = 6'd9,   // d = scalar broadcast
    MISC_MVVV  = 6'd10,  // d = b
    MISC_MVFS  = 6'd11,  // response result = element 0 of b
    MISC_CVT   = 6'd12   // d = convert(b) from STYPE to DTYPE, through the rounder
  } misc_funct_e;

  // Load and store functions.
  typedef enum logic [5:0] {
    LS_UNIT    = 6'd0,  // unit stride; scalar beat: base address
    LS_STRIDED = 6'd1,  // scalar beats: base address, byte stride
    LS_INDEXED = 6'd2   // scalar beat: base address; vs2 holds byte offsets
  } ls_funct_e;

  // ---------------------------------------------------------------------------
  // Response word (128 bits, one beat per command)
  // ---------------------------------------------------------------------------
  localparam int unsigned RSP_STATUS_LSB = 0;  // [2:0]   rsp_status_e
  localparam int unsigned RSP_FLAGS_LSB = 3;  // [7:3]   flags_t of this command
  localparam int unsigned RSP_CAUSE_LSB = 8;  // [11:8]  cause_e
  localparam int unsigned RSP_HTAG_LSB = 16;  // [31:16] host tag
  localparam int unsigned RSP_ELEM_LSB = 32;  // [47:32] lowest faulting element index
  localparam int unsigned RSP_SEQ_LSB = 48;  // [63:48] command sequence number
  localparam int unsigned RSP_RESULT_LSB = 64;  // [127:64] granted VL or scalar result

  typedef enum logic [2:0] {
    ST_OK        = 3'd0,
    ST_TRAP      = 3'd1,
    ST_MCHECK    = 3'd2,
    ST_FLUSHED   = 3'd3,
    ST_BUS_ERROR = 3'd4   // asynchronous: write error after a store committed
  } rsp_status_e;

  typedef enum logic [3:0] {
    CAUSE_NONE         = 4'd0,
    CAUSE_ILLEGAL      = 4'd1,   // malformed or unsupported command
    CAUSE_FP           = 4'd2,   // FP exception with its trap enabled
    CAUSE_LOAD_PERM    = 4'd3,   // MPU: no read permission
    CAUSE_STORE_PERM   = 4'd4,   // MPU: no write permission
    CAUSE_MISALIGNED   = 4'd5,   // element address not aligned to the element width
    CAUSE_LOAD_SLVERR  = 4'd6,
    CAUSE_LOAD_DECERR  = 4'd7,
    CAUSE_STORE_SLVERR = 4'd8,   // BUS_ERROR responses
    CAUSE_STORE_DECERR = 4'd9,
    CAUSE_ECC_UE       = 4'd10,  // machine check: uncorrectable VRF error
    CAUSE_RESIDUE      = 4'd11,  // machine check: residue mismatch
    CAUSE_WATCHDOG     = 4'd12,  // machine check: command watchdog
    CAUSE_AXI_TIMEOUT  = 4'd13,  // machine check: AXI transaction timeout
    CAUSE_LANE_CMP     = 4'd14   // machine check: lane-compare mismatch
  } cause_e;

  // ---------------------------------------------------------------------------
  // Fault sources (safety manager) and fault levels
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    FSRC_RESIDUE  = 3'd0,
    FSRC_ECC_CE   = 3'd1,
    FSRC_ECC_UE   = 3'd2,
    FSRC_WATCHDOG = 3'd3,
    FSRC_AXI_TMO  = 3'd4,
    FSRC_LANE_CMP = 3'd5
  } fault_src_e;
  localparam int unsigned NFSRC = 6;

  typedef enum logic [1:0] {
    FLVL_NONE      = 2'd0,
    FLVL_CORRECTED = 2'd1,
    FLVL_DATA      = 2'd2,
    FLVL_LOSS      = 2'd3
  } fault_level_e;

  // Residue-checked base blocks (position in a fault report's block field).
  typedef enum logic [3:0] {
    BLK_FORMAT   = 4'd0,
    BLK_ALIGN    = 4'd1,
    BLK_MUL      = 4'd2,
    BLK_ADD      = 4'd3,
    BLK_NORM     = 4'd4,
    BLK_ROUND    = 4'd5,
    BLK_DIV      = 4'd6,
    BLK_CVT      = 4'd7,   // converter rounder
    BLK_ALIGN2   = 4'd8,   // aligner, second (fine) stage; BLK_ALIGN is the first
    BLK_LZA      = 4'd9,   // leading-zero anticipator (leading-one position check)
    BLK_CVT_NORM = 4'd10,  // converter: integer-to-FP normalization shift
    BLK_CVT_INT  = 4'd11   // converter: FP-to-integer shift, increment and sign
  } res_block_e;
  localparam int unsigned NRBLK = 12;  // residue block codes (per-block counters)
  localparam int unsigned RESIDUE_MOD = 15;
  localparam int unsigned RESIDUE_W = 4;

  // Checkers per 32-bit sub-datapath of an FMA lane, and their order in a
  // lane's (and a pipe's) checker vector: index sub * FMA_NCHK_SUB + i.
  localparam int unsigned FMA_NCHK_SUB = 8;
  localparam int unsigned FMA_NCHK_LANE = 2 * FMA_NCHK_SUB;

  // Block of checker i (0 to FMA_NCHK_SUB - 1) of a sub-datapath.
  function automatic res_block_e fma_chk_block(int unsigned i);
    case (i)
      0:       return BLK_FORMAT;
      1:       return BLK_ALIGN;
      2:       return BLK_ALIGN2;
      3:       return BLK_MUL;
      4:       return BLK_ADD;
      5:       return BLK_LZA;
      6:       return BLK_NORM;
      default: return BLK_ROUND;
    endcase
  endfunction

  // Residue error injection into one FMA lane: armed by a one-cycle valid,
  // applied once at the next active check of that block and sub-datapath.
  typedef struct packed {
    logic       valid;
    res_block_e block;
    logic       sub;
  } res_inj_t;

  // ---------------------------------------------------------------------------
  // Execution units and tags
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    UNIT_NONE  = 3'd0,  // completes at issue (configuration, FLUSHED, ILLEGAL)
    UNIT_FMA   = 3'd1,
    UNIT_DIV   = 3'd2,
    UNIT_MISC  = 3'd3,
    UNIT_LOAD  = 3'd4,
    UNIT_STORE = 3'd5
  } unit_e;

  // Completion-queue tag: index plus a wrap bit for age comparison.
  typedef struct packed {
    logic                 wrap;
    logic [TAG_IDX_W-1:0] idx;
  } tag_t;

  // a is older than b (both in flight, same queue of depth cq_depth).
  function automatic logic tag_older(tag_t a, tag_t b);
    return (a.wrap == b.wrap) ? (a.idx < b.idx) : (a.idx > b.idx);
  endfunction

  typedef logic [SLOT_W-1:0] slot_t;
  // Scoreboard generation of a register beat: NGEN generations per beat,
  // numbered modulo NGEN. Buses and write ports carry only the generation's
  // low bit (its parity); the scoreboard rules keep that unambiguous (see the
  // scoreboard and issue chapter).
  localparam int unsigned GEN_W = 2;
  localparam int unsigned NGEN = 1 << GEN_W;
  typedef logic [GEN_W-1:0] gen_t;
  typedef gen_t [MAX_GRP_BEATS-1:0] grp_par_t;  // per-beat generation of a group

  // Bounded wait of the arbitrated VRF writers (see the writeback chapter): a
  // bank whose arbitrated writer has been refused WB_WAIT_LIMIT consecutive
  // cycles holds back the launch of fixed-latency beats into it; every
  // fixed-latency writer writes at most WB_HOLD_DRAIN cycles after its launch
  // (the first pass of a lane-compare diagnosed FP16/BF16 beat, the longest).
  localparam int unsigned WB_WAIT_LIMIT = 4;
  localparam int unsigned WB_HOLD_DRAIN = 14;
  // Arbitrated writers (load data, divide unit, misc and convert pipe). Each
  // is granted after at most WB_WAIT_BOUND refused cycles: the wait limit, the
  // drain of the beats launched before the hold, one grant of every other
  // arbitrated writer.
  localparam int unsigned WB_NARB = 3;
  localparam int unsigned WB_WAIT_BOUND = WB_WAIT_LIMIT + WB_HOLD_DRAIN + WB_NARB - 1;

  // ---------------------------------------------------------------------------
  // Micro-instruction (decoded by the front end, completed by issue)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    // identity
    tag_t                   tag;         // completion-queue tag (assigned at issue)
    logic [SEQ_W-1:0]       seq;         // command sequence number
    logic [HOST_TAG_W-1:0]  host_tag;
    logic                   suppress;    // suppress the OK response
    logic                   irq;         // completion interrupt
    // what
    unit_e                  unit;
    cmd_class_e             cls;
    logic [CMD_FUNCT_W-1:0] funct;
    fp_fmt_e                fmt;         // source FP format
    elem_type_e             stype;       // convert source type
    elem_type_e             dtype;       // convert destination type
    logic                   widen;
    logic                   vscalar;
    fp8_fmt_e               f8a;         // FDOT4 a, CVT FP8 side: FP8 format (bit F8A)
    fp8_fmt_e               f8b;         // FDOT4: FP8 format of b (command bit F8B)
    logic                   f8cvt;       // MISC CVT: the TYP_FP64 side is FP8 (format f8a)
    logic                   sat;         // MISC CVT to FP8: overflow saturates
    rm_e                    rm;          // resolved rounding mode (never RM_DYN)
    flags_t                 trap_en;
    // operands
    logic [VREG_W-1:0]      vd;
    logic [VREG_W-1:0]      vs1;
    logic [VREG_W-1:0]      vs2;
    logic                   rd_vd;       // vd is read (accumulate forms, store data)
    logic                   rd_vs1;
    logic                   rd_vs2;
    logic                   wr_vd;       // vd is written
    logic [LANE_W-1:0]      scalar;      // FP scalar (replicated per element by the unit)
    logic [LANE_W-1:0]      addr;        // base address
    logic [LANE_W-1:0]      stride;      // byte stride
    // vector configuration stamped at decode
    sew_e                   sew;
    lmul_e                  lmul;
    logic [VL_W-1:0]        vl;
    // derived at decode
    logic [GRP_BEAT_W-1:0]  src_beats;   // beats of a source group touched (ceil(VL*SEW/BEAT))
    logic [GRP_BEAT_W-1:0]  dst_beats;   // beats of the destination group touched
    // scoreboard generation per beat (captured at issue)
    grp_par_t               par_vd;      // generation of vd before this instruction
    grp_par_t               par_vs1;
    grp_par_t               par_vs2;
    // completion shortcuts (UNIT_NONE)
    rsp_status_e            pre_status;  // ST_OK, ST_TRAP (illegal) or ST_FLUSHED
    cause_e                 pre_cause;
    logic [LANE_W-1:0]      pre_result;  // granted VL, accrued flags
    // segmented and fault-only-first accesses (LOAD, STORE)
    logic [NF_W-1:0]        nf;          // NF - 1: fields per segment
    logic                   fof;         // fault-only-first load
  } uop_t;

  // A held uop rewritten at a flush: it still allocates and completes
  // FLUSHED, with no read, write or result (the front end's output stage and
  // both entries of the issue register).
  function automatic uop_t uop_flushed(uop_t u);
    uop_t f;
    f            = u;
    f.unit       = UNIT_NONE;
    f.rd_vd      = 1'b0;
    f.rd_vs1     = 1'b0;
    f.rd_vs2     = 1'b0;
    f.wr_vd      = 1'b0;
    f.pre_status = ST_FLUSHED;
    f.pre_cause  = CAUSE_NONE;
    f.pre_result = '0;
    return f;
  endfunction

  // ---------------------------------------------------------------------------
  // Completion report (unit -> commit)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    tag_t                  tag;
    flags_t                flags;   // OR of element flags
    logic                  trap;    // precise trap (enabled FP flag, access fault)
    logic                  mcheck;  // machine check
    cause_e                cause;
    logic [ELEM_IDX_W-1:0] elem;    // lowest faulting element index
    logic [LANE_W-1:0]     result;  // scalar result where the command has one
  } cpl_t;

  // Asynchronous bus error (LSU -> commit), after a store committed.
  typedef struct packed {
    logic [HOST_TAG_W-1:0] host_tag;
    logic [SEQ_W-1:0]      seq;
    cause_e                cause;
  } buserr_t;

  // Committed configuration update (commit -> front end), used to restore the
  // speculative configuration after a flush.
  typedef struct packed {
    logic [VL_W-1:0] vl;
    sew_e            sew;
    lmul_e           lmul;
    rm_e             rm;
    flags_t          trap_en;
  } vcfg_t;

  // Fault report (any checker -> safety manager).
  typedef struct packed {
    fault_src_e src;
    logic [1:0] pipe;   // FMA pipe, or 3 for divide/convert
    logic [2:0] lane;
    res_block_e block;
    logic       sub;    // 32-bit sub-datapath (0 wide/low, 1 narrow/high)
  } fault_info_t;

  // ---------------------------------------------------------------------------
  // Register map (AXI4-Lite, 32-bit registers, byte addresses)
  // ---------------------------------------------------------------------------
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;  // RO
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION = 12'h004;  // RO
  localparam logic [AXIL_ADDR_W-1:0] REG_CFG0 = 12'h008;  // RO
  localparam logic [AXIL_ADDR_W-1:0] REG_CFG1 = 12'h00C;  // RO
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 12'h010;  // RW
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h014;  // RO
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_EN = 12'h018;  // RW
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h01C;  // W1C
  localparam logic [AXIL_ADDR_W-1:0] REG_WDOG_LIMIT = 12'h020;  // RW, shadowed
  localparam logic [AXIL_ADDR_W-1:0] REG_AXI_TIMEOUT = 12'h024;  // RW, shadowed
  localparam logic [AXIL_ADDR_W-1:0] REG_AXI_ATTR = 12'h028;  // RW, shadowed
  localparam logic [AXIL_ADDR_W-1:0] REG_PERF_CYCLES = 12'h040;  // RO
  localparam logic [AXIL_ADDR_W-1:0] REG_PERF_CMDS = 12'h044;  // RO
  localparam logic [AXIL_ADDR_W-1:0] REG_PERF_FMA = 12'h048;  // RO
  localparam logic [AXIL_ADDR_W-1:0] REG_PERF_RBEATS = 12'h04C;  // RO
  localparam logic [AXIL_ADDR_W-1:0] REG_PERF_STALL = 12'h050;  // RO
  // VRF scrubber registers (register file chapter, Scrubber)
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRUB_CTRL = 12'h030;  // RW, shadowed
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRUB_INTERVAL = 12'h034;  // RW, shadowed
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRUB_STATUS = 12'h060;  // RO
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRUB_CE = 12'h064;  // RO
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRUB_UE = 12'h068;  // RO
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRUB_UE_SLOT = 12'h06C;  // RO
  localparam logic [AXIL_ADDR_W-1:0] REG_MPU_BASE0 = 12'h100;  // region i at +16*i
  localparam int unsigned MPU_STRIDE = 16;  // BASE +0, LIMIT +4, ATTR +8
  localparam logic [AXIL_ADDR_W-1:0] REG_SAF_SYND = 12'h200;  // W1C
  localparam logic [AXIL_ADDR_W-1:0] REG_SAF_FIRST = 12'h204;  // RO
  localparam logic [AXIL_ADDR_W-1:0] REG_SAF_LEVEL = 12'h208;  // RO
  localparam logic [AXIL_ADDR_W-1:0] REG_SAF_INJECT = 12'h20C;  // RW
  localparam logic [AXIL_ADDR_W-1:0] REG_SAF_CNT0 = 12'h240;  // source i at +4*i
  localparam logic [AXIL_ADDR_W-1:0] REG_SAF_RCNT0 = 12'h2C0;  // residue block b at +4*b
  localparam logic [AXIL_ADDR_W-1:0] REG_LC_CTRL = 12'h280;  // RW
  localparam logic [AXIL_ADDR_W-1:0] REG_LC_STATUS = 12'h284;  // RO
  localparam logic [AXIL_ADDR_W-1:0] REG_LC_PASSCNT = 12'h288;  // RO, any write clears
  localparam logic [AXIL_ADDR_W-1:0] REG_LC_RESULT = 12'h28C;  // RO
  localparam logic [AXIL_ADDR_W-1:0] REG_CG_CTRL = 12'h038;  // RW
  localparam logic [AXIL_ADDR_W-1:0] REG_PERF_GATED0 = 12'h080;  // region r at +4*r

  localparam logic [31:0] OGV_ID = 32'h4F47_5646;  // "OGVF"
  // release 2.0: VERSION [31:16] major 2, [15:8] minor 0, [7:0] patch 0
  localparam logic [31:0] OGV_VERSION = 32'h0002_0000;  // 2.0.0

  // REG_CTRL bits
  localparam int unsigned CTRL_SHADOW_APPLY = 0;  // write 1: apply shadowed registers
  // REG_STATUS bits
  localparam int unsigned STAT_IDLE = 0;
  localparam int unsigned STAT_TRAPPED = 1;
  localparam int unsigned STAT_SHADOW_PEND = 2;
  localparam int unsigned STAT_WATCHDOG = 3;
  localparam int unsigned STAT_AXI_TIMEOUT = 4;
  localparam int unsigned STAT_ECC_CE = 5;
  localparam int unsigned STAT_ECC_UE = 6;
  localparam int unsigned STAT_QUIESCED = 7;
  // REG_CG_CTRL bits
  localparam int unsigned CG_CTRL_DIS = 0;  // 1: every gated region's clock runs
  // REG_IRQ_EN / REG_IRQ_STATUS bits
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_FAULT = 1;

  // VRF scrubber register fields and the register block <-> VRF view of them
  // (ogv_scrub_if).
  localparam int unsigned SCRUB_CTRL_EN = 0;  // REG_SCRUB_CTRL bit 0
  localparam int unsigned SCRUB_IVL_W = 16;  // REG_SCRUB_INTERVAL [15:0]
  localparam logic [SCRUB_IVL_W-1:0] SCRUB_IVL_RESET = 16'd256;
  localparam int unsigned SCRUB_POS_W = 16;  // REG_SCRUB_STATUS [15:0]
  localparam int unsigned SCRUB_PASS_LSB = 16;  // REG_SCRUB_STATUS [31:16]
  localparam int unsigned SCRUB_PASS_W = 16;
  localparam int unsigned SCRUB_CNT_W = 32;  // REG_SCRUB_CE, REG_SCRUB_UE
  localparam int unsigned SCRUB_UE_VALID = 31;  // REG_SCRUB_UE_SLOT bit 31

  // Applied scrubber configuration (register block -> VRF).
  typedef struct packed {
    logic                   en;        // scrubber enabled
    logic [SCRUB_IVL_W-1:0] interval;  // cycles between walk reads (min applied in the VRF)
  } scrub_cfg_t;

  // Scrubber status (VRF -> register block), from the scrubber's flops.
  typedef struct packed {
    logic [SCRUB_POS_W-1:0]  pos;       // slot the walk reads next
    logic [SCRUB_PASS_W-1:0] passes;    // completed passes, saturating
    logic [SCRUB_CNT_W-1:0]  ce_cnt;    // walk reads with a corrected word, saturating
    logic [SCRUB_CNT_W-1:0]  ue_cnt;    // walk reads with an uncorrectable word, saturating
    logic [SCRUB_POS_W-1:0]  ue_slot;   // slot of the last uncorrectable walk read
    logic                    ue_valid;  // ue_slot holds a slot
  } scrub_status_t;

  // Configuration from the register block into the core domain.
  typedef struct packed {
    logic [31:0] wdog_limit;   // cycles; 0 disables the watchdog
    logic [31:0] axi_timeout;  // cycles; 0 disables the AXI timeout
    logic [3:0]  arcache;
    logic [3:0]  awcache;
    logic [2:0]  arprot;
    logic [2:0]  awprot;
  } core_cfg_t;

  // MPU region (register block -> LSU), applied with the shadowed set.
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] base;   // first byte
    logic [AXI_ADDR_W-1:0] limit;  // last byte (inclusive)
    logic                  en;
    logic                  rd;     // read permitted
    logic                  wr;     // write permitted
  } mpu_region_t;

  // ---------------------------------------------------------------------------
  // Clock gating: regions (PERF_GATED index) and the hold time
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    CGR_FMA0 = 3'd0,  // FMA pipe 0
    CGR_FMA1 = 3'd1,  // FMA pipe 1 (absent with one pipe)
    CGR_DIV  = 3'd2,  // divide and square-root unit
    CGR_MISC = 3'd3,  // misc and convert pipe
    CGR_LD   = 3'd4,  // LSU load data path
    CGR_ST   = 3'd5,  // LSU store data path (store and element-address buffers)
    CGR_HB   = 3'd6   // history-buffer bank storage
  } cg_region_e;
  localparam int unsigned NCGR = 7;
  localparam int unsigned CG_HOLD = 8;  // cycles a region runs after its last busy or wake
  localparam int unsigned CG_HOLD_W = $clog2(CG_HOLD + 1);

  // Status from the core domain to the register block.
  typedef struct packed {
    logic                  idle;
    logic                  trapped;
    logic                  wdog_expired;
    logic                  axi_timeout;
    logic                  ecc_ce;
    logic                  ecc_ue;
    logic [31:0]           perf_cycles;
    logic [31:0]           perf_cmds;
    logic [31:0]           perf_fma_beats;
    logic [31:0]           perf_rbeats;
    logic [31:0]           perf_stall;
    logic                  quiesced;        // quiesce acknowledged
    logic [NCGR-1:0][31:0] perf_gated;      // gated cycles per region
  } core_status_t;

endpackage
