// ogv_cmd_dec: command decode and legality (combinational).
// Function : turns the frame at the head of the command queue into an
//            ogv_pkg::uop_t stamped with the speculative vector configuration,
//            applies every legality rule of the programming model, executes
//            the configuration commands (next configuration out) and marks
//            commands FLUSHED while the front end is flushing. Illegal and
//            flushed commands leave as UNIT_NONE with no register access.
// Latency  : combinational; the caller registers the result.
// Handshake: none. tag and par_* are left zero for issue to fill.
module ogv_cmd_dec #(
    parameter ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE
) (
    // decode input
    input  ogv_cmd_pkg::frame_t                      frame_i,
    input  ogv_pkg::vcfg_t                           vcfg_i,      // speculative configuration
    input  logic                                     flushing_i,  // trapped: flush until CLRTRAP
    input  logic                [ogv_pkg::SEQ_W-1:0] seq_i,       // frame sequence number
    // decode output
    output ogv_pkg::uop_t                            uop_o,
    output ogv_pkg::vcfg_t                           vcfg_o,      // configuration after the command
    output logic                                     clrtrap_o    // a legal CLRTRAP (ends flushing)
);

  import ogv_pkg::*;

  localparam int unsigned BEAT_W = LANE_W * CFG.nlanes;
  localparam int unsigned BEAT_LOG = $clog2(BEAT_W);
  localparam int unsigned VLMAX_BASE = CFG.vlen / 16;  // VLMAX at SEW 16, LMUL 1
  localparam int unsigned BITS_W = VL_W + 7;  // VL x 64 and a rounding carry
  localparam int unsigned RM_W = $bits(rm_e);
  localparam int unsigned FMT_W = $bits(fp_fmt_e);
  localparam int unsigned SEW_W = $bits(sew_e);
  localparam int unsigned LMUL_W = $bits(lmul_e);
  localparam int unsigned ETYPE_W = $bits(elem_type_e);
  localparam logic [RM_W-1:0] RM_RSVD5 = RM_W'(5);
  localparam logic [RM_W-1:0] RM_RSVD6 = RM_W'(6);
  // Highest LOAD/STORE function this build decodes (indexed accesses).
  localparam logic [CMD_FUNCT_W-1:0] LS_FUNCT_MAX = CMD_FUNCT_W'(LS_INDEXED);

  // Command-word bits of a field.
  function automatic logic [CMD_W-1:0] fld(int unsigned lsb, int unsigned width);
    return ((CMD_W'(1) << width) - CMD_W'(1)) << lsb;
  endfunction

  // Bits a configuration command may set: the fields of every command plus
  // those of its function; every other bit is reserved and must be zero.
  localparam logic [CMD_W-1:0] FLD_CLASS = fld(CMD_CLASS_LSB, CMD_CLASS_W);
  localparam logic [CMD_W-1:0] FLD_FUNCT = fld(CMD_FUNCT_LSB, CMD_FUNCT_W);
  localparam logic [CMD_W-1:0] FLD_SUPPRESS = fld(CMD_SUPPRESS, 1);
  localparam logic [CMD_W-1:0] FLD_IRQ = fld(CMD_IRQ, 1);
  localparam logic [CMD_W-1:0] FLD_HTAG = fld(CMD_HTAG_LSB, HOST_TAG_W);
  localparam logic [CMD_W-1:0] FLD_SEW = fld(CMD_SEW_LSB, SEW_W);
  localparam logic [CMD_W-1:0] FLD_LMUL = fld(CMD_LMUL_LSB, LMUL_W);
  localparam logic [CMD_W-1:0] FLD_AVL = fld(CMD_AVL_LSB, CMD_AVL_W);
  localparam logic [CMD_W-1:0] MASK_CFG_COMMON = FLD_CLASS | FLD_FUNCT | FLD_SUPPRESS | FLD_IRQ
      | FLD_HTAG;
  localparam logic [CMD_W-1:0] MASK_SETVL = FLD_SEW | FLD_LMUL | FLD_AVL;
  localparam logic [CMD_W-1:0] MASK_SETRM = fld(CMD_SETRM_LSB, RM_W);
  localparam logic [CMD_W-1:0] MASK_SETTRAP = fld(CMD_TRAPEN_LSB, NFLAGS);

  if (BEAT_W != (1 << BEAT_LOG)) begin : g_chk_beat
    $fatal(1, "ogv_cmd_dec: the beat width must be a power of two");
  end
  if (VLMAX_BASE * MAX_LMUL >= (1 << VL_W)) begin : g_chk_vl
    $fatal(1, "ogv_cmd_dec: VLMAX does not fit in VL_W bits");
  end

  // Beats of a group touched by VL elements of width 8 << sew: a shift and
  // a rounding add, no divider.
  function automatic logic [GRP_BEAT_W-1:0] beats_of(logic [VL_W-1:0] vl, sew_e sew);
    logic [BITS_W-1:0] bits;
    bits = BITS_W'(vl) << (32'(sew) + 3);
    bits = bits + BITS_W'(BEAT_W - 1);
    return GRP_BEAT_W'(bits >> BEAT_LOG);
  endfunction

  // A register number aligned to a group of 2^k registers.
  function automatic logic aligned(logic [VREG_W-1:0] r, int unsigned k);
    logic [VREG_W-1:0] m;
    m = VREG_W'((1 << k) - 1);
    return (r & m) == '0;
  endfunction

  // Two groups overlap: same group number at the larger group size 2^k.
  function automatic logic same_group(logic [VREG_W-1:0] a, logic [VREG_W-1:0] b, int unsigned k);
    return (a >> k) == (b >> k);
  endfunction

  // NF and FOF of a LOAD or STORE: NF > 0 only for unit-stride and strided
  // accesses, with NF x LMUL <= 8 registers ending at or below v31; FOF only
  // on a unit-stride LOAD.
  function automatic logic ls_fields_legal(logic [CMD_CLASS_W-1:0] c, logic [CMD_FUNCT_W-1:0] f,
                                           logic [NF_W-1:0] nf, logic fof, logic [VREG_W-1:0] d,
                                           lmul_e lm);
    logic       ok;
    logic [6:0] regs;  // NF x LMUL up to 64: seven bits, so that 8 x 8 does not wrap
    ok   = 1'b1;
    regs = (7'(nf) + 7'd1) << lm;
    if (nf != '0 && f != CMD_FUNCT_W'(LS_UNIT) && f != CMD_FUNCT_W'(LS_STRIDED)) ok = 1'b0;
    if (regs > 7'(MAX_LMUL)) ok = 1'b0;
    if (8'(d) + 8'(regs) > 8'(NVREG)) ok = 1'b0;
    if (fof && (c != CMD_CLASS_W'(CLS_LOAD) || f != CMD_FUNCT_W'(LS_UNIT))) ok = 1'b0;
    return ok;
  endfunction

  // log2 of the element width of a conversion type (16, 32 or 64 bits).
  function automatic int unsigned type_wlog(elem_type_e t);
    case (t)
      TYP_FP64, TYP_I64, TYP_U64: return 6;
      TYP_FP16, TYP_BF16:         return 4;
      default:                    return 5;
    endcase
  endfunction

  // Element width that a source format needs.
  function automatic sew_e fmt_sew(fp_fmt_e f);
    case (f)
      FMT_FP64: return SEW_64;
      FMT_FP32: return SEW_32;
      default:  return SEW_16;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Command word fields
  // ---------------------------------------------------------------------------
  logic    [      CMD_W-1:0] w;
  logic    [CMD_CLASS_W-1:0] cls;
  logic    [CMD_FUNCT_W-1:0] fn;
  logic    [     VREG_W-1:0] vd;
  logic    [     VREG_W-1:0] vs1;
  logic    [     VREG_W-1:0] vs2;
  logic    [       RM_W-1:0] rm_f;
  fp_fmt_e                   fmt;
  logic                      vscal;
  logic                      widen;
  logic    [ CMD_RSVD_W-1:0] rsvd;
  sew_e                      set_sew;
  lmul_e                     set_lmul;
  logic    [  CMD_AVL_W-1:0] set_avl;
  logic    [       RM_W-1:0] set_rm;
  flags_t                    set_trap;

  assign w        = frame_i.word;
  assign cls      = w[CMD_CLASS_LSB+:CMD_CLASS_W];
  assign fn       = w[CMD_FUNCT_LSB+:CMD_FUNCT_W];
  assign vd       = w[CMD_VD_LSB+:VREG_W];
  assign vs1      = w[CMD_VS1_LSB+:VREG_W];
  assign vs2      = w[CMD_VS2_LSB+:VREG_W];
  assign rm_f     = w[CMD_RM_LSB+:RM_W];
  assign fmt      = fp_fmt_e'(w[CMD_FMT_LSB+:FMT_W]);
  assign vscal    = w[CMD_VSCALAR];
  assign widen    = w[CMD_WIDEN];
  assign rsvd     = w[CMD_RSVD_LSB+:CMD_RSVD_W];
  assign set_sew  = sew_e'(w[CMD_SEW_LSB+:SEW_W]);
  assign set_lmul = lmul_e'(w[CMD_LMUL_LSB+:LMUL_W]);
  assign set_avl  = w[CMD_AVL_LSB+:CMD_AVL_W];
  assign set_rm   = w[CMD_SETRM_LSB+:RM_W];
  assign set_trap = w[CMD_TRAPEN_LSB+:NFLAGS];

  // ---------------------------------------------------------------------------
  // Configuration class: legality and the next configuration
  // ---------------------------------------------------------------------------
  logic                 cfgcmd_legal;
  logic [    CMD_W-1:0] cfg_mask;
  logic [CMD_AVL_W-1:0] set_vlmax;

  always_comb begin
    case (fn)
      CFG_SETVL:   cfg_mask = MASK_SETVL;
      CFG_SETRM:   cfg_mask = MASK_SETRM;
      CFG_SETTRAP: cfg_mask = MASK_SETTRAP;
      default:     cfg_mask = '0;  // CLRTRAP, FENCE, GETFLAGS, CLRFLAGS
    endcase
  end

  always_comb begin
    cfgcmd_legal = (fn <= CMD_FUNCT_W'(CFG_CLRFLAGS));
    if ((w & ~(MASK_CFG_COMMON | cfg_mask)) != '0) cfgcmd_legal = 1'b0;
    if (fn == CFG_SETRM && set_rm > RM_W'(RM_RMM)) cfgcmd_legal = 1'b0;
  end

  // VLMAX = LMUL x VLEN / SEW as shifts of the SEW-16, LMUL-1 value (SEW 8:
  // twice that value).
  assign set_vlmax = (set_sew == SEW_8) ? (CMD_AVL_W'(VLMAX_BASE) << 1) << set_lmul :
                     (CMD_AVL_W'(VLMAX_BASE) >> (32'(set_sew) - 1)) << set_lmul;

  always_comb begin
    vcfg_o = vcfg_i;
    if (cls == CLS_CFG && cfgcmd_legal && !frame_i.malformed && !flushing_i) begin
      case (fn)
        CFG_SETVL: begin
          vcfg_o.sew  = set_sew;
          vcfg_o.lmul = set_lmul;
          vcfg_o.vl   = VL_W'((set_avl < set_vlmax) ? set_avl : set_vlmax);
        end
        CFG_SETRM:   vcfg_o.rm = rm_e'(set_rm);
        CFG_SETTRAP: vcfg_o.trap_en = set_trap;
        default:     ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Vector classes: legality
  // ---------------------------------------------------------------------------
  logic        common_legal;  // rules shared by every vector class
  logic        fma_legal;
  logic        ls_legal;
  logic        div_legal;
  logic        misc_legal;
  logic        vec_legal;
  logic        rd_vs1_fma;
  logic        rd_vs1_div;
  int unsigned grp_k;  // log2 of the source group size
  int unsigned dst_k;  // log2 of the destination group size

  assign grp_k      = 32'(vcfg_i.lmul);
  assign dst_k      = widen ? grp_k + 1 : grp_k;
  assign rd_vs1_fma = !vscal;
  assign rd_vs1_div = !vscal && (fn != CMD_FUNCT_W'(DIV_SQRT));

  always_comb begin
    common_legal = !frame_i.malformed && (rsvd == '0);
    if (rm_f == RM_RSVD5 || rm_f == RM_RSVD6) common_legal = 1'b0;
    if (vcfg_i.sew == SEW_8 || fmt_sew(fmt) != vcfg_i.sew) common_legal = 1'b0;
  end

  always_comb begin
    fma_legal = common_legal && (fn <= CMD_FUNCT_W'(FMA_NMSUB));
    if (!aligned(vd, dst_k)) fma_legal = 1'b0;
    if (rd_vs1_fma && !aligned(vs1, grp_k)) fma_legal = 1'b0;
    if (!aligned(vs2, grp_k)) fma_legal = 1'b0;
    if (widen) begin
      if (fn > CMD_FUNCT_W'(FMA_NMSAC)) fma_legal = 1'b0;
      if (fmt != FMT_FP16 && fmt != FMT_BF16) fma_legal = 1'b0;
      if (vcfg_i.lmul == LMUL_8) fma_legal = 1'b0;
      if (same_group(vd, vs2, dst_k)) fma_legal = 1'b0;
      if (rd_vs1_fma && same_group(vd, vs1, dst_k)) fma_legal = 1'b0;
    end
  end

  // FDOT4 (FMA class): FP32 destination and SEW 32, no widening; the FP8
  // format bits F8A and F8B are defined, the rest of the field is reserved.
  logic                  fdot4_legal;
  logic [CMD_RSVD_W-1:0] rsvd_fdot4;

  assign rsvd_fdot4 = rsvd & ~(CMD_RSVD_W'(2'b11) << (CMD_F8A - CMD_RSVD_LSB));

  always_comb begin
    fdot4_legal = !frame_i.malformed && (rsvd_fdot4 == '0) && (fn == CMD_FUNCT_W'(FMA_FDOT4));
    if (rm_f == RM_RSVD5 || rm_f == RM_RSVD6) fdot4_legal = 1'b0;
    if (vcfg_i.sew != SEW_32 || fmt != FMT_FP32 || widen) fdot4_legal = 1'b0;
    if (!aligned(vd, grp_k) || !aligned(vs2, grp_k)) fdot4_legal = 1'b0;
    if (rd_vs1_fma && !aligned(vs1, grp_k)) fdot4_legal = 1'b0;
  end

  // LOAD and STORE: bits 47:40 hold NF and FOF (ls_fields_legal); FMT is
  // not checked at SEW 8; the segmented register span must fit.
  logic                  ls_common;
  logic [      NF_W-1:0] ls_nf;
  logic                  ls_fof;
  logic [GRP_BEAT_W-1:0] ls_span_beats;

  assign ls_nf  = w[CMD_NF_LSB+:CMD_NF_W];
  assign ls_fof = w[CMD_FOF];

  // Reductions (FMA functions REDUSUM to REDMIN): vs2 is an aligned group;
  // vs1 (seed) and vd (result) are single registers and may overlap it; no
  // scalar; widening only for the sums, from FP16/BF16, LMUL at most 4.
  logic fma_red;
  logic red_legal;

  assign fma_red = (fn >= CMD_FUNCT_W'(FMA_REDUSUM)) && (fn <= CMD_FUNCT_W'(FMA_REDMIN));

  always_comb begin
    red_legal = common_legal && fma_red && aligned(vs2, grp_k) && !vscal;
    if (widen) begin
      if (fn != CMD_FUNCT_W'(FMA_REDUSUM) && fn != CMD_FUNCT_W'(FMA_REDOSUM)) red_legal = 1'b0;
      if (fmt != FMT_FP16 && fmt != FMT_BF16) red_legal = 1'b0;
      if (vcfg_i.lmul == LMUL_8) red_legal = 1'b0;
    end
  end

  always_comb begin
    ls_common = !frame_i.malformed && ((rsvd >> (CMD_NF_W + 1)) == '0);
    if (rm_f == RM_RSVD5 || rm_f == RM_RSVD6) ls_common = 1'b0;
    if (vcfg_i.sew != SEW_8 && fmt_sew(fmt) != vcfg_i.sew) ls_common = 1'b0;
    if (!ls_fields_legal(cls, fn, ls_nf, ls_fof, vd, vcfg_i.lmul)) ls_common = 1'b0;
  end

  always_comb begin
    ls_legal = ls_common && (fn <= LS_FUNCT_MAX);
    if (fn == CMD_FUNCT_W'(LS_INDEXED) && !aligned(vs2, grp_k)) ls_legal = 1'b0;
    if (vscal || widen) ls_legal = 1'b0;
    if (!aligned(vd, grp_k)) ls_legal = 1'b0;
    if (frame_i.scalar[0][CMD_W-1:AXI_ADDR_W] != '0) ls_legal = 1'b0;
  end

  // DIV: DIV, RDIV, SQRT; VSCALAR only for DIV and RDIV; no widening.
  always_comb begin
    div_legal = common_legal && (fn <= CMD_FUNCT_W'(DIV_SQRT));
    if (widen) div_legal = 1'b0;
    if (vscal && (fn == CMD_FUNCT_W'(DIV_SQRT))) div_legal = 1'b0;
    if (!aligned(vd, grp_k)) div_legal = 1'b0;
    if (rd_vs1_div && !aligned(vs1, grp_k)) div_legal = 1'b0;
    if (!aligned(vs2, grp_k)) div_legal = 1'b0;
  end

  // MISC class. A convert's source type sets SEW (FMT is not used); its
  // destination group is LMUL x dst_width / SEW registers (at least one, at
  // most 8) and must not overlap the source group when the widths differ.
  // With F8CVT the zero type field names the FP8 side (format F8A), 8 bits
  // wide; the other side is FP32, FP16 or BF16; SAT only toward FP8; F8B and
  // bits 43:40 stay reserved, F8A, F8CVT and SAT are defined for CVT only.
  elem_type_e        cvt_st;
  elem_type_e        cvt_dt;
  logic              misc_cvt;
  logic              f8cvt;
  logic              f8_src;  // F8CVT with the FP8 side as the source (widening)
  logic              f8_dst;  // ... as the destination (narrowing)
  logic              f8_ok;  // the F8CVT, F8A and SAT bits are legal where they are set
  logic        [2:0] cvt_swl;  // log2 of the source and destination element widths
  logic        [2:0] cvt_dwl;
  logic              misc_rd_vs1;
  logic              misc_rd_vs2;
  logic              misc_wr_vd;
  int                misc_dst_k;  // log2 of the destination group size
  int unsigned       misc_big_k;  // the larger of the two group sizes

  assign cvt_st   = elem_type_e'(w[CMD_STYPE_LSB+:ETYPE_W]);
  assign cvt_dt   = elem_type_e'(w[CMD_DTYPE_LSB+:ETYPE_W]);
  assign misc_cvt = (fn == CMD_FUNCT_W'(MISC_CVT));
  assign f8cvt    = w[CMD_F8CVT];
  assign f8_src   = f8cvt && (cvt_st == TYP_FP64);
  assign f8_dst   = f8cvt && (cvt_dt == TYP_FP64);
  assign cvt_swl  = f8_src ? 3'd3 : 3'(type_wlog(cvt_st));
  assign cvt_dwl  = f8_dst ? 3'd3 : 3'(type_wlog(cvt_dt));

  // The other side of an FP8 conversion is FP32, FP16 or BF16 (types 1 to 3):
  // exactly one type field is zero.
  always_comb begin
    f8_ok = !w[CMD_F8B] && (rsvd[CMD_F8A-CMD_RSVD_LSB-1:0] == '0);
    if ((w[CMD_F8A] || w[CMD_SAT]) && !f8cvt) f8_ok = 1'b0;
    if (f8cvt && !misc_cvt) f8_ok = 1'b0;
    if (f8cvt && (f8_src == f8_dst)) f8_ok = 1'b0;
    if (f8_src && (cvt_dt == TYP_FP64 || cvt_dt >= TYP_I32)) f8_ok = 1'b0;
    if (f8_dst && (cvt_st == TYP_FP64 || cvt_st >= TYP_I32)) f8_ok = 1'b0;
    if (w[CMD_SAT] && !f8_dst) f8_ok = 1'b0;
  end
  assign misc_rd_vs1 = (fn <= CMD_FUNCT_W'(MISC_FLE)) && !vscal;
  assign misc_rd_vs2 = (fn != CMD_FUNCT_W'(MISC_MVVF));
  assign misc_wr_vd  = (fn != CMD_FUNCT_W'(MISC_MVFS));

  always_comb begin
    misc_dst_k = int'(grp_k);
    if (misc_cvt) misc_dst_k = int'(grp_k) + int'(cvt_dwl) - int'(cvt_swl);
    if (misc_dst_k < 0) misc_dst_k = 0;
    misc_big_k = (misc_dst_k > int'(grp_k)) ? 32'(misc_dst_k) : grp_k;
  end

  always_comb begin
    misc_legal = !frame_i.malformed && f8_ok && (fn <= CMD_FUNCT_W'(MISC_CVT));
    if (rm_f == RM_RSVD5 || rm_f == RM_RSVD6) misc_legal = 1'b0;
    if (vcfg_i.sew == SEW_8 && !(misc_cvt && f8_src)) misc_legal = 1'b0;
    if (!misc_cvt && fmt_sew(fmt) != vcfg_i.sew) misc_legal = 1'b0;
    if (misc_cvt && (cvt_swl != 3'(vcfg_i.sew) + 3'd3)) misc_legal = 1'b0;
    if (misc_cvt && (cvt_st >= TYP_I32) && (cvt_dt >= TYP_I32)) misc_legal = 1'b0;
    if (widen) misc_legal = 1'b0;
    if (vscal && (fn > CMD_FUNCT_W'(MISC_FLE)) && (fn != CMD_FUNCT_W'(MISC_MVVF))) begin
      misc_legal = 1'b0;
    end
    if (misc_dst_k > 3) misc_legal = 1'b0;
    if (misc_wr_vd && !aligned(vd, 32'(misc_dst_k))) misc_legal = 1'b0;
    if (misc_rd_vs1 && !aligned(vs1, grp_k)) misc_legal = 1'b0;
    if (misc_rd_vs2 && !aligned(vs2, grp_k)) misc_legal = 1'b0;
    if (misc_cvt && (cvt_dwl != cvt_swl) && same_group(vd, vs2, misc_big_k)) misc_legal = 1'b0;
  end

  // Commands of a class this build does not contain are illegal.
  always_comb begin
    case (cls)
      CLS_FMA:             vec_legal = fma_red ? red_legal : (fma_legal || fdot4_legal);
      CLS_DIV:             vec_legal = div_legal;
      CLS_LOAD, CLS_STORE: vec_legal = ls_legal;
      CLS_MISC:            vec_legal = misc_legal;
      default:             vec_legal = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Micro-instruction
  // ---------------------------------------------------------------------------
  logic                  is_cfg;
  logic                  legal;
  logic                  flushed;
  logic [    LANE_W-1:0] scalar_mask;
  logic [GRP_BEAT_W-1:0] beats_sew;
  logic [GRP_BEAT_W-1:0] beats_e32;

  assign is_cfg = (cls == CLS_CFG);
  assign legal = is_cfg ? (cfgcmd_legal && !frame_i.malformed) : vec_legal;
  assign clrtrap_o = is_cfg && legal && (fn == CFG_CLRTRAP);
  assign flushed = flushing_i && !clrtrap_o;
  assign beats_sew = beats_of(vcfg_i.vl, vcfg_i.sew);
  assign beats_e32 = beats_of(vcfg_i.vl, SEW_32);

  // Span of a segmented access: NF - 1 whole field groups and the touched
  // beats of the last one (none at VL 0: the access touches no beat).
  assign ls_span_beats = (beats_sew == '0) ? '0 : GRP_BEAT_W'((32'(ls_nf) << (grp_k + $clog2(
      ogv_pkg::bpr(CFG)
  )))) + beats_sew;

  always_comb begin
    case (vcfg_i.sew)
      SEW_16:  scalar_mask = LANE_W'(16'hFFFF);
      SEW_32:  scalar_mask = LANE_W'(32'hFFFF_FFFF);
      default: scalar_mask = '1;
    endcase
  end

  // Identity and configuration stamp: every command.
  always_comb begin
    uop_o          = '0;
    uop_o.seq      = seq_i;
    uop_o.host_tag = w[CMD_HTAG_LSB+:HOST_TAG_W];
    uop_o.suppress = w[CMD_SUPPRESS];
    uop_o.irq      = w[CMD_IRQ];
    uop_o.unit     = UNIT_NONE;
    uop_o.cls      = cmd_class_e'(cls);
    uop_o.funct    = fn;
    uop_o.sew      = vcfg_i.sew;
    uop_o.lmul     = vcfg_i.lmul;
    uop_o.vl       = vcfg_i.vl;
    uop_o.rm       = vcfg_i.rm;
    uop_o.trap_en  = vcfg_i.trap_en;
    if (flushed) begin
      uop_o.pre_status = ST_FLUSHED;
      uop_o.pre_cause  = CAUSE_NONE;
    end else if (!legal) begin
      uop_o.pre_status = ST_TRAP;
      uop_o.pre_cause  = CAUSE_ILLEGAL;
    end else if (is_cfg) begin
      // Configuration commands carry the configuration after them.
      uop_o.pre_status = ST_OK;
      uop_o.sew        = vcfg_o.sew;
      uop_o.lmul       = vcfg_o.lmul;
      uop_o.vl         = vcfg_o.vl;
      uop_o.rm         = vcfg_o.rm;
      uop_o.trap_en    = vcfg_o.trap_en;
      if (fn == CFG_SETVL) uop_o.pre_result = LANE_W'(vcfg_o.vl);
    end else begin
      uop_o.pre_status = ST_OK;
      uop_o.fmt        = fmt;
      uop_o.stype      = elem_type_e'(w[CMD_STYPE_LSB+:ETYPE_W]);
      uop_o.dtype      = elem_type_e'(w[CMD_DTYPE_LSB+:ETYPE_W]);
      uop_o.widen      = widen;
      uop_o.vscalar    = vscal;
      uop_o.f8a        = fp8_fmt_e'(w[CMD_F8A]);
      uop_o.f8b        = fp8_fmt_e'(w[CMD_F8B]);
      uop_o.f8cvt      = w[CMD_F8CVT];
      uop_o.sat        = w[CMD_SAT];
      uop_o.rm         = (rm_f == RM_DYN) ? vcfg_i.rm : rm_e'(rm_f);
      uop_o.vd         = vd;
      uop_o.vs1        = vs1;
      uop_o.vs2        = vs2;
      uop_o.src_beats  = beats_sew;
      uop_o.dst_beats  = widen ? beats_e32 : beats_sew;
      case (cls)
        CLS_FMA: begin
          uop_o.unit   = UNIT_FMA;
          uop_o.rd_vs1 = rd_vs1_fma;
          uop_o.rd_vs2 = 1'b1;
          uop_o.rd_vd  = (fn >= CMD_FUNCT_W'(FMA_MACC));
          uop_o.wr_vd  = 1'b1;
          if (vscal) uop_o.scalar = frame_i.scalar[0] & scalar_mask;
          // A reduction writes element 0 of vd (one beat, none at VL = 0).
          if (fma_red) begin
            uop_o.rd_vd     = 1'b0;
            uop_o.dst_beats = GRP_BEAT_W'(vcfg_i.vl != '0);
          end
        end
        CLS_MISC: begin
          uop_o.unit   = UNIT_MISC;
          uop_o.rd_vs1 = misc_rd_vs1;
          uop_o.rd_vs2 = misc_rd_vs2;
          uop_o.wr_vd  = misc_wr_vd;
          if (vscal || fn == CMD_FUNCT_W'(MISC_MVVF))
            uop_o.scalar = frame_i.scalar[0] & scalar_mask;
          // MVFS reads beat 0 of VS2 whatever VL is and writes no beat.
          if (fn == CMD_FUNCT_W'(MISC_MVFS)) begin
            uop_o.src_beats = GRP_BEAT_W'(1);
            uop_o.dst_beats = '0;
          end else if (misc_cvt) begin
            uop_o.dst_beats = beats_of(vcfg_i.vl, sew_e'(cvt_dwl - 3'd3));
          end
        end
        CLS_DIV: begin
          uop_o.unit   = UNIT_DIV;
          uop_o.rd_vs1 = rd_vs1_div;
          uop_o.rd_vs2 = 1'b1;
          uop_o.wr_vd  = 1'b1;
          if (vscal) uop_o.scalar = frame_i.scalar[0] & scalar_mask;
        end
        CLS_LOAD: begin
          uop_o.unit  = UNIT_LOAD;
          uop_o.wr_vd = 1'b1;
          uop_o.nf    = ls_nf;
          uop_o.fof   = ls_fof;
          if (ls_nf != '0) begin
            uop_o.src_beats = ls_span_beats;
            uop_o.dst_beats = ls_span_beats;
          end
          uop_o.rd_vs2 = (fn == CMD_FUNCT_W'(LS_INDEXED));
          uop_o.addr   = frame_i.scalar[0];
          if (fn == LS_STRIDED) uop_o.stride = frame_i.scalar[1];
        end
        default: begin  // CLS_STORE (the only other legal vector class)
          uop_o.unit  = UNIT_STORE;
          uop_o.rd_vd = 1'b1;
          uop_o.nf    = ls_nf;
          if (ls_nf != '0) begin
            uop_o.src_beats = ls_span_beats;
            uop_o.dst_beats = ls_span_beats;
          end
          uop_o.rd_vs2 = (fn == CMD_FUNCT_W'(LS_INDEXED));
          uop_o.addr   = frame_i.scalar[0];
          if (fn == LS_STRIDED) uop_o.stride = frame_i.scalar[1];
        end
      endcase
    end
  end

endmodule
