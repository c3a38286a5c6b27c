// ogv_misc_elem: short operations of the misc pipe on one element.
// Function : for one element of W bits (64: FP64, 32: FP32, 16: FP16 or
//            BF16 by fmt_i) computes the MISC function funct_i of b_i and a_i:
//            minimumNumber/maximumNumber (a NaN loses, -0 < +0, both NaN give
//            the canonical NaN, NV on a signaling NaN), sign injection (no
//            flags), FEQ (quiet), FLT/FLE (signaling) as all ones or zero,
//            the 10-bit class mask of b_i, moves (a_i for MVVF, b_i for MVVV
//            and MVFS). CVT and unlisted functions give zero.
// Latency  : combinational.
// Handshake: none.
module ogv_misc_elem #(
    parameter int unsigned W = 64
) (
    // operation
    input  ogv_pkg::fp_fmt_e                            fmt_i,
    input  logic             [ogv_pkg::CMD_FUNCT_W-1:0] funct_i,
    // operands
    input  logic             [                   W-1:0] a_i,
    input  logic             [                   W-1:0] b_i,
    // result
    output logic             [                   W-1:0] res_o,
    output ogv_pkg::flags_t                             flags_o
);

  import ogv_pkg::*;

  if (W != 64 && W != 32 && W != 16) begin : g_chk
    $fatal(1, "ogv_misc_elem: W must be 64, 32 or 16");
  end

  // Exponent and fraction widths of FP64, FP32 and FP16 (BF16: 8 and 7).
  localparam int unsigned EW = (W == 64) ? 11 : ((W == 32) ? 8 : 5);
  localparam int unsigned MW = W - 1 - EW;

  // Operand fields and class.
  typedef struct packed {
    logic sign;
    logic zero;
    logic sub;
    logic is_inf;
    logic nan;
    logic snan;
  } cls_t;

  function automatic cls_t classify(logic [W-1:0] x, fp_fmt_e f);
    cls_t c;
    logic exp_zero;
    logic exp_ones;
    logic man_zero;
    logic quiet;
    exp_zero = 1'b0;
    exp_ones = 1'b0;
    man_zero = 1'b0;
    quiet    = 1'b0;
    if ((W == 16) && (f == FMT_BF16)) begin
      exp_zero = (x[14:7] == '0);
      exp_ones = (x[14:7] == '1);
      man_zero = (x[6:0] == '0);
      quiet    = x[6];
    end else begin
      exp_zero = (x[W-2-:EW] == '0);
      exp_ones = (x[W-2-:EW] == '1);
      man_zero = (x[MW-1:0] == '0);
      quiet    = x[MW-1];
    end
    c.sign   = x[W-1];
    c.zero   = exp_zero && man_zero;
    c.sub    = exp_zero && !man_zero;
    c.is_inf = exp_ones && man_zero;
    c.nan    = exp_ones && !man_zero;
    c.snan   = exp_ones && !man_zero && !quiet;
    return c;
  endfunction

  // Canonical quiet NaN of the element's format.
  function automatic logic [W-1:0] qnan(fp_fmt_e f);
    if (W == 64) return W'(QNAN_FP64);
    if (W == 32) return W'(QNAN_FP32);
    return (f == FMT_BF16) ? W'(QNAN_BF16) : W'(QNAN_FP16);
  endfunction

  cls_t         ca;
  cls_t         cb;
  logic         any_nan;
  logic         any_snan;
  logic         both_zero;
  logic         mag_lt;  // |b| < |a| (magnitude bits)
  logic         mag_gt;  // |b| > |a|
  logic         b_lt_a;  // b < a as numbers (-0 == +0)
  logic         b_eq_a;  // b == a as numbers
  logic         b_below;  // b < a with -0 < +0 (min/max order)
  logic [  9:0] cmask;
  logic [W-1:0] ones;

  assign ca        = classify(a_i, fmt_i);
  assign cb        = classify(b_i, fmt_i);
  assign any_nan   = ca.nan || cb.nan;
  assign any_snan  = ca.snan || cb.snan;
  assign both_zero = ca.zero && cb.zero;
  assign mag_lt    = (b_i[W-2:0] < a_i[W-2:0]);
  assign mag_gt    = (b_i[W-2:0] > a_i[W-2:0]);
  assign ones      = '1;

  always_comb begin
    if (both_zero) b_lt_a = 1'b0;
    else if (cb.sign != ca.sign) b_lt_a = cb.sign;
    else if (!cb.sign) b_lt_a = mag_lt;
    else b_lt_a = mag_gt;
    b_eq_a  = (a_i == b_i) || both_zero;
    b_below = b_lt_a || (both_zero && cb.sign && !ca.sign);
  end

  // Class mask of b.
  always_comb begin
    cmask    = '0;
    cmask[0] = cb.is_inf && cb.sign;
    cmask[1] = !cb.is_inf && !cb.nan && !cb.zero && !cb.sub && cb.sign;
    cmask[2] = cb.sub && cb.sign;
    cmask[3] = cb.zero && cb.sign;
    cmask[4] = cb.zero && !cb.sign;
    cmask[5] = cb.sub && !cb.sign;
    cmask[6] = !cb.is_inf && !cb.nan && !cb.zero && !cb.sub && !cb.sign;
    cmask[7] = cb.is_inf && !cb.sign;
    cmask[8] = cb.snan;
    cmask[9] = cb.nan && !cb.snan;
  end

  always_comb begin
    res_o   = '0;
    flags_o = '0;
    case (funct_i)
      CMD_FUNCT_W'(MISC_MIN), CMD_FUNCT_W'(MISC_MAX): begin
        flags_o[FLAG_NV] = any_snan;
        if (ca.nan && cb.nan) res_o = qnan(fmt_i);
        else if (cb.nan) res_o = a_i;
        else if (ca.nan) res_o = b_i;
        else if (funct_i == CMD_FUNCT_W'(MISC_MIN)) res_o = (b_below || (a_i == b_i)) ? b_i : a_i;
        else res_o = b_below ? a_i : b_i;
      end
      CMD_FUNCT_W'(MISC_SGNJ):                          res_o = {ca.sign, b_i[W-2:0]};
      CMD_FUNCT_W'(MISC_SGNJN):                         res_o = {!ca.sign, b_i[W-2:0]};
      CMD_FUNCT_W'(MISC_SGNJX):                         res_o = {ca.sign ^ cb.sign, b_i[W-2:0]};
      CMD_FUNCT_W'(MISC_FEQ): begin
        flags_o[FLAG_NV] = any_snan;
        res_o            = (b_eq_a && !any_nan) ? ones : '0;
      end
      CMD_FUNCT_W'(MISC_FLT): begin
        flags_o[FLAG_NV] = any_nan;
        res_o            = (b_lt_a && !any_nan) ? ones : '0;
      end
      CMD_FUNCT_W'(MISC_FLE): begin
        flags_o[FLAG_NV] = any_nan;
        res_o            = ((b_lt_a || b_eq_a) && !any_nan) ? ones : '0;
      end
      CMD_FUNCT_W'(MISC_CLASS):                         res_o = W'(cmask);
      CMD_FUNCT_W'(MISC_MVVF):                          res_o = a_i;
      CMD_FUNCT_W'(MISC_MVVV), CMD_FUNCT_W'(MISC_MVFS): res_o = b_i;
      default:                                          ;
    endcase
  end

endmodule
