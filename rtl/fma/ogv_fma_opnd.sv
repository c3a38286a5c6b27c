// ogv_fma_opnd: C1 operand mapping of an FMA pipe onto its lanes.
// Function : maps the command function onto the lane operation (product and
//            addend signs, no addend); takes the scalar broadcast, the 16-bit
//            pass selection or the widening spread (16-bit source elements,
//            the add forms' addend converted to FP32); assigns a*b+c per
//            function; swizzles the lane inputs of a lane-compare pass (pair
//            2k, 2k+1 gets lane 2k's or lane 2k+1's inputs; one lane: the
//            low half's or the high half's; 16-bit: of one 16-bit half) and
//            registers them.
// Latency  : lane inputs registered at the end of C1 (valid_i), lane_vld_o
//            one cycle after valid_i.
// Handshake: none: one step per cycle; flush_i clears lane_vld_o.
module ogv_fma_opnd #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NL  = CFG.nlanes,
    localparam int unsigned   BW  = ogv_pkg::beat_w(CFG),
    localparam int unsigned   NRD = ogv_issue_pkg::NRD
) (
    // clock, reset, flush
    input  logic                                                 clk,
    input  logic                                                 rst_ni,
    input  logic                                                 flush_i,
    // C1 step: valid, 16-bit half and lane-compare copy of the pass,
    // lane-compare mark, function and format
    input  logic                                                 valid_i,
    input  logic                                                 half16_i,
    input  logic                                                 copy_i,
    input  logic                                                 lc_i,
    input  logic              [ogv_pkg::CMD_FUNCT_W-1:0]         funct_i,
    input  ogv_pkg::fp8_fmt_e                                    f8a_i,       // FDOT4 formats
    input  ogv_pkg::fp8_fmt_e                                    f8b_i,
    input  ogv_pkg::fp_fmt_e                                     fmt_i,
    input  logic                                                 widen_i,
    input  ogv_pkg::rm_e                                         rm_i,
    // widening source half, scalar operand
    input  logic                                                 half_i,
    input  logic                                                 vscalar_i,
    input  logic              [     ogv_pkg::LANE_W-1:0]         scalar_i,
    // operands after forwarding and holds: vs1, vs2, old vd
    input  logic              [                 NRD-1:0][BW-1:0] opnd_i,
    // lane inputs (registered)
    output logic                                                 lane_vld_o,
    output ogv_pkg::fma_op_t                                     op_o,
    output ogv_pkg::fma_dot_t                                    dot_o,
    output logic              [                  NL-1:0][  63:0] la_o,
    output logic              [                  NL-1:0][  63:0] lb_o,
    output logic              [                  NL-1:0][  63:0] lc_o
);

  import ogv_pkg::*;
  import ogv_issue_pkg::*;

  if (!ogv_pkg::cfg_legal(CFG)) begin : g_chk
    $fatal(1, "ogv_fma_opnd: illegal configuration");
  end

  fma_op_t                 op_c1;
  fma_dot_t                dot_c1;
  logic     [NL-1:0][63:0] la_c1;
  logic     [NL-1:0][63:0] lb_c1;
  logic     [NL-1:0][63:0] lc_c1;

  always_comb begin
    op_c1.fmt      = fmt_i;
    op_c1.widen    = widen_i;
    op_c1.rm       = rm_i;
    op_c1.neg_prod = 1'b0;
    op_c1.neg_add  = 1'b0;
    op_c1.no_add   = 1'b0;
    case (fma_funct_e'(funct_i))
      FMA_SUB:              op_c1.neg_add = 1'b1;
      FMA_RSUB:             op_c1.neg_prod = 1'b1;
      FMA_MUL:              op_c1.no_add = 1'b1;
      FMA_NMACC, FMA_NMADD: begin
        op_c1.neg_prod = 1'b1;
        op_c1.neg_add  = 1'b1;
      end
      FMA_MSAC, FMA_MSUB:   op_c1.neg_add = 1'b1;
      FMA_NMSAC, FMA_NMSUB: op_c1.neg_prod = 1'b1;
      default:              ;
    endcase
  end

  // Widening add forms: the addend is the 16-bit source element of vs1 (or
  // the scalar), converted exactly to FP32 at the position of the FP32 result
  // (lane half h); the accumulate forms take the old FP32 destination word.
  // The conversion runs in parallel with the function mapping below.
  logic [NL-1:0][1:0][15:0] wsrc_c1;  // widening: vs1 source element per half
  logic [NL-1:0][1:0][31:0] wadd_c1;  // widening: that element in FP32

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      for (int h = 0; h < 2; h++) begin
        int e;
        e             = int'(half_i) * 2 * NL + 2 * l + h;
        wsrc_c1[l][h] = vscalar_i ? scalar_i[15:0] : opnd_i[RD_VS1][16*e+:16];
      end
    end
  end

  for (genvar l = 0; l < NL; l++) begin : g_wcvt
    for (genvar h = 0; h < 2; h++) begin : g_half
      ogv_fma_widen_cvt u_cvt (
          .fmt_i (fmt_i),
          .elem_i(wsrc_c1[l][h]),
          .res_o (wadd_c1[l][h])
      );
    end
  end

  always_comb begin
    logic [63:0] w1;
    logic [63:0] w2;
    logic [63:0] wd;
    logic [63:0] x1;
    logic [63:0] x2;
    logic [63:0] xd;
    logic [63:0] xc;  // addend of the add forms
    logic [15:0] e1;
    logic [15:0] e2;
    int          e;
    la_c1 = '0;
    lb_c1 = '0;
    lc_c1 = '0;
    for (int l = 0; l < NL; l++) begin
      e1 = '0;
      e2 = '0;
      e  = 0;
      w1 = vscalar_i ? bcast(fmt_i, scalar_i) : opnd_i[RD_VS1][64*l+:64];
      w2 = opnd_i[RD_VS2][64*l+:64];
      wd = opnd_i[RD_VD][64*l+:64];
      x1 = w1;
      x2 = w2;
      xd = wd;
      xc = w1;
      if (widen_i) begin
        // Spread: destination lane l, half h takes source element
        // half * 2 * NL + 2 * l + h of the source beat.
        for (int h = 0; h < 2; h++) begin
          e            = int'(half_i) * 2 * NL + 2 * l + h;
          e1           = vscalar_i ? scalar_i[15:0] : opnd_i[RD_VS1][16*e+:16];
          e2           = opnd_i[RD_VS2][16*e+:16];
          x1[32*h+:32] = {16'h0, e1};
          x2[32*h+:32] = {16'h0, e2};
          xc[32*h+:32] = wadd_c1[l][h];
        end
      end else if (is_two_pass(fmt_i, widen_i)) begin
        x1 = pass16(w1, half16_i);
        x2 = pass16(w2, half16_i);
        xd = pass16(wd, half16_i);
        xc = x1;
      end
      case (fma_funct_e'(funct_i))
        FMA_ADD, FMA_SUB, FMA_RSUB: begin
          la_c1[l] = x2;
          lb_c1[l] = one_of(fmt_i);
          lc_c1[l] = xc;
        end
        FMA_MUL: begin
          la_c1[l] = x1;
          lb_c1[l] = x2;
          lc_c1[l] = '0;
        end
        FMA_MADD, FMA_NMADD, FMA_MSUB, FMA_NMSUB: begin
          la_c1[l] = x1;
          lb_c1[l] = xd;
          lc_c1[l] = x2;
        end
        default: begin  // MACC family
          la_c1[l] = x1;
          lb_c1[l] = x2;
          lc_c1[l] = xd;
        end
      endcase
    end
  end

  // Lane-compare diagnostic: a pass of copy 0 gives each lane pair (2k, 2k+1)
  // lane 2k's inputs, copy 1 lane 2k+1's; with one lane the two 32-bit
  // halves take the low half's, then the high half's inputs (16-bit: of the
  // pass's 16-bit half, so the halves compute element 2 x half + copy).
  logic [NL-1:0][63:0] la_sw;
  logic [NL-1:0][63:0] lb_sw;
  logic [NL-1:0][63:0] lc_sw;

  always_comb begin
    la_sw = la_c1;
    lb_sw = lb_c1;
    lc_sw = lc_c1;
    if (lc_i && NL == 1) begin
      for (int h = 0; h < 2; h++) begin
        la_sw[0][32*h+:32] = la_c1[0][32*int'(copy_i)+:32];
        lb_sw[0][32*h+:32] = lb_c1[0][32*int'(copy_i)+:32];
        lc_sw[0][32*h+:32] = lc_c1[0][32*int'(copy_i)+:32];
      end
    end else if (lc_i) begin
      for (int l = 0; l < NL; l++) begin
        la_sw[l] = la_c1[(l&~1)+int'(copy_i)];
        lb_sw[l] = lb_c1[(l&~1)+int'(copy_i)];
        lc_sw[l] = lc_c1[(l&~1)+int'(copy_i)];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) lane_vld_o <= 1'b0;
    else lane_vld_o <= valid_i;
  end

  // FDOT4: the lane's four-way FP8 dot product per 32-bit half; the operands
  // are placed as for an FP32 multiply-accumulate (a = vs1 or the 32-bit
  // scalar, b = vs2, addend = old vd), and op_c1 has no negation.
  assign dot_c1 = '{en: (funct_i == CMD_FUNCT_W'(FMA_FDOT4)), fmt_a: f8a_i, fmt_b: f8b_i};

  always_ff @(posedge clk) begin
    if (valid_i) begin
      op_o  <= op_c1;
      dot_o <= dot_c1;
      la_o  <= la_sw;
      lb_o  <= lb_sw;
      lc_o  <= lc_sw;
    end
  end

endmodule
