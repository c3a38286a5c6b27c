// ogv_misc_cvt_slot: one conversion slot of the converter core.
// Function : converts one element of up to IW bits (PREC 53 / IW 64: every
//            type; PREC 24 / IW 32: 8-, 16- and 32-bit types only); with
//            f8_i.en the TYP_FP64 side is FP8 (bits [7:0]). Stage 1: FP unpack
//            (ogv_fp_unpack, ogv_misc_fp8_unpack) and integer magnitude. Stage 2:
//            integer normalization (ogv_lzc, left shift) or the FP-to-integer
//            alignment shift (guard and sticky bits). Stage 3: ogv_fp_round
//            for FP results, or the integer increment, range check and
//            saturation. Result in the low bits of res_o, zeros above.
//            Residue checkers (misc chapter, Residue checking): k 0 rounder
//            (registered check), 1 integer-to-FP normalization, 2 FP-to-
//            integer shift, increment and sign; inj_i[k] flips checker k's
//            observed residue at its next check (inj_taken_o[k]).
// Latency  : 3 cycles; en_i[k] is the valid bit of stage k + 1's input,
//            en_i[3] that of the result registers. err_o[k] is the error of
//            the conversion on res_o, valid with en_i[3] (registered, or
//            combinational from check registers).
// Handshake: none (the core carries the valid bits).
module ogv_misc_cvt_slot #(
    parameter int unsigned PREC = 53,
    parameter int unsigned IW   = 64
) (
    // clock, reset (checker errors) and stage enables
    input  logic                           clk,
    input  logic                           rst_ni,
    input  logic                  [   3:0] en_i,
    // conversion
    input  ogv_pkg::elem_type_e            stype_i,
    input  ogv_pkg::elem_type_e            dtype_i,
    input  ogv_pkg::rm_e                   rm_i,
    input  ogv_misc_pkg::cvt_f8_t          f8_i,
    input  logic                           act_i,
    input  logic                  [IW-1:0] src_i,
    // result (stage 3 registers)
    output logic                  [IW-1:0] res_o,
    output ogv_pkg::flags_t                flags_o,
    // residue checkers: injection (armed level, applied), errors with en_i[3]
    input  logic                  [   2:0] inj_i,
    output logic                  [   2:0] inj_taken_o,
    output logic                  [   2:0] err_o
);

  import ogv_pkg::*;
  import ogv_fpu_pkg::*;
  import ogv_misc_pkg::*;

  localparam int unsigned SW = PREC + 2;  // rounder significand width
  localparam int unsigned LZ_W = $clog2(IW + 1);
  localparam int unsigned SH_W = $clog2(IW + 2);

  // FP to integer: the shifted field {sig, 0} * 2^IW / 2^sh has the residue
  // res(sig) * 2^(2 IW - PREC - sh), a rotation by (-PREC - sh) mod 4.
  localparam logic [1:0] F2I_ROT = 2'((4 - PREC % 4) % 4);

  if (!((PREC == 53 && IW == 64) || (PREC == 24 && IW == 32))) begin : g_chk
    $fatal(1, "ogv_misc_cvt_slot: PREC 53 with IW 64, or PREC 24 with IW 32");
  end

  // Conversion type carried through the stages.
  typedef struct packed {
    elem_type_e stype;
    elem_type_e dtype;
    rm_e        rm;
    logic       act;
    logic       f8_dst;  // FP8 destination (format f8_fmt)
    fp8_fmt_e   f8_fmt;
    logic       f8_sat;  // to FP8: overflow and infinity saturate
  } op_t;

  // ---------------------------------------------------------------------------
  // Stage 1: unpack an FP source, magnitude of an integer source
  // ---------------------------------------------------------------------------
  op_t                  op_in;
  logic                 f8_src;  // FP8 source (format f8_i.fmt)
  logic                 s1_sign;
  exp_t                 s1_exp;
  logic      [PREC-1:0] s1_sig;
  fp_class_t            s1_cls;
  logic                 up_sign;
  exp_t                 up_exp;
  logic      [PREC-1:0] up_sig;
  fp_class_t            up_cls;
  logic                 u8_sign;
  exp_t                 u8_exp;
  logic      [PREC-1:0] u8_sig;
  fp_class_t            u8_cls;
  logic      [  IW-1:0] int_x;
  logic                 int_neg;
  logic      [  IW-1:0] s1_mag;

  assign op_in = '{
          stype: stype_i,
          dtype: dtype_i,
          rm: rm_i,
          act: act_i,
          f8_dst: f8_i.en && (dtype_i == TYP_FP64),
          f8_fmt: f8_i.fmt,
          f8_sat: f8_i.sat
      };

  ogv_fp_unpack #(
      .PREC(PREC)
  ) u_unpack (
      .raw_i (64'(src_i)),
      .fmt_i (type_fmt(stype_i)),
      .sign_o(up_sign),
      .exp_o (up_exp),
      .sig_o (up_sig),
      .cls_o (up_cls)
  );

  // An FP8 source is unpacked beside the FP formats' unpacker; the stage-1
  // registers take one of the two.
  ogv_misc_fp8_unpack #(
      .PREC(PREC)
  ) u_unpack8 (
      .raw_i (src_i[7:0]),
      .fmt_i (f8_i.fmt),
      .sign_o(u8_sign),
      .exp_o (u8_exp),
      .sig_o (u8_sig),
      .cls_o (u8_cls)
  );

  assign f8_src = f8_i.en && (stype_i == TYP_FP64);
  assign s1_exp = f8_src ? u8_exp : up_exp;
  assign s1_sig = f8_src ? u8_sig : up_sig;
  assign s1_cls = f8_src ? u8_cls : up_cls;

  // A 32-bit integer ignores the bits above it.
  always_comb begin
    int_x = src_i;
    if (type_width(stype_i) == 32) begin
      int_x = IW'(src_i[31:0]);
      if (type_is_signed(stype_i)) int_x = IW'($signed(src_i[31:0]));
    end
    int_neg = type_is_signed(stype_i) && int_x[IW-1];
    s1_mag  = int_neg ? (~int_x + IW'(1)) : int_x;
    s1_sign = type_is_int(stype_i) ? int_neg : (f8_src ? u8_sign : up_sign);
  end

  op_t                  op1_q;
  logic                 sign1_q;
  exp_t                 exp1_q;
  logic      [PREC-1:0] sig1_q;
  fp_class_t            cls1_q;
  logic      [  IW-1:0] mag1_q;

  always_ff @(posedge clk) begin
    if (en_i[0]) begin
      op1_q   <= op_in;
      sign1_q <= s1_sign;
      exp1_q  <= s1_exp;
      sig1_q  <= s1_sig;
      cls1_q  <= s1_cls;
      mag1_q  <= s1_mag;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: integer normalization; FP-to-integer alignment
  // ---------------------------------------------------------------------------
  logic [LZ_W-1:0] lz;
  logic            mag_zero;
  logic [  IW-1:0] norm;
  logic [  SW-1:0] s2_sig;
  logic            s2_sticky;
  exp_t            s2_exp;
  logic            int_src1;

  assign int_src1 = type_is_int(op1_q.stype);

  ogv_lzc #(
      .WIDTH(IW)
  ) u_lzc (
      .data_i(mag1_q),
      .cnt_o (lz),
      .zero_o(mag_zero)
  );

  assign norm = mag1_q << lz;

  // Rounder input: the unpacked significand with two zero bits below, or the
  // top SW bits of the normalized integer with the rest as sticky.
  always_comb begin
    if (int_src1) begin
      s2_sig    = norm[IW-1-:SW];
      s2_sticky = |norm[IW-SW-1:0];
      s2_exp    = exp_t'(IW - 1) - exp_t'(lz);
    end else begin
      s2_sig    = {sig1_q, 2'b00};
      s2_sticky = 1'b0;
      s2_exp    = exp1_q;
    end
  end

  // FP to integer: value = X * 2^(exp - (IW - 1)) with the significand at
  // the top of X; shifted right by IW - 1 - exp, limited to IW + 1 (every
  // bit below the binary point, the guard bit zero).
  logic [  IW-1:0] fx;
  exp_t            sh_full;
  logic [SH_W-1:0] sh;
  logic            s2_ovf;
  logic [2*IW-1:0] wide;
  logic [  IW-1:0] s2_int;
  logic            s2_guard;
  logic            s2_isticky;

  assign fx      = {sig1_q, {(IW - PREC) {1'b0}}};
  assign sh_full = exp_t'(IW - 1) - exp1_q;
  assign s2_ovf  = (sh_full < 0);  // magnitude at least 2^IW

  always_comb begin
    if (sh_full < 0) sh = '0;
    else if (sh_full > exp_t'(IW + 1)) sh = SH_W'(IW + 1);
    else sh = SH_W'(sh_full);
  end

  assign wide       = {fx, {IW{1'b0}}} >> sh;
  assign s2_int     = wide[2*IW-1:IW];
  assign s2_guard   = wide[IW-1];
  assign s2_isticky = |wide[IW-2:0];

  // Residue check operands of stage 2: the residues of the stage-1 registers
  // (beside the leading-zero counter and the shifter), the shift amounts mod
  // 4 and the bits below the rounder's significand or the integer part.
  res_t r_mag;
  res_t r_fsig;

  ogv_residue15 #(
      .WIDTH(IW)
  ) u_res_mag (
      .data_i(mag1_q),
      .res_o (r_mag)
  );

  ogv_residue15 #(
      .WIDTH(PREC)
  ) u_res_fsig (
      .data_i(sig1_q),
      .res_o (r_fsig)
  );

  op_t                   op2_q;
  logic                  sign2_q;
  fp_class_t             cls2_q;
  logic                  izero2_q;
  exp_t                  exp2_q;
  logic      [   SW-1:0] sig2_q;
  logic                  sticky2_q;
  logic      [   IW-1:0] int2_q;
  logic                  guard2_q;
  logic                  isticky2_q;
  logic                  ovf2_q;
  res_t                  nres2_q;  // res(mag)
  logic      [      1:0] nsh2_q;  // lz mod 4
  logic      [IW-SW-1:0] nlow2_q;  // normalized bits below the significand
  res_t                  fres2_q;  // res(sig)
  logic      [      1:0] fsh2_q;  // sh mod 4
  logic      [   IW-1:0] flow2_q;  // bits below the binary point

  always_ff @(posedge clk) begin
    if (en_i[1]) begin
      nres2_q    <= r_mag;
      nsh2_q     <= lz[1:0];
      nlow2_q    <= norm[IW-SW-1:0];
      fres2_q    <= r_fsig;
      fsh2_q     <= sh[1:0];
      flow2_q    <= wide[IW-1:0];
      op2_q      <= op1_q;
      sign2_q    <= sign1_q;
      cls2_q     <= cls1_q;
      izero2_q   <= mag_zero;
      exp2_q     <= s2_exp;
      sig2_q     <= s2_sig;
      sticky2_q  <= s2_sticky;
      int2_q     <= s2_int;
      guard2_q   <= s2_guard;
      isticky2_q <= s2_isticky;
      ovf2_q     <= s2_ovf;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: single rounding to FP, or integer rounding and saturation
  // ---------------------------------------------------------------------------
  logic          int_src2;
  spec_e         spec;
  flags_t        spec_flags;
  logic   [63:0] rnd_res;
  flags_t        rnd_flags;

  assign int_src2 = type_is_int(op2_q.stype);

  always_comb begin
    spec       = SPEC_NONE;
    spec_flags = '0;
    if (int_src2) begin
      if (izero2_q) spec = SPEC_ZERO;
    end else if (cls2_q.snan || cls2_q.qnan) begin
      spec                = SPEC_QNAN;
      spec_flags[FLAG_NV] = cls2_q.snan;
    end else if (cls2_q.infinite) begin
      // To E4M3, which has no infinity, an infinity is the NaN with NV,
      // unless the conversion saturates (the rounder packs both).
      spec                = SPEC_INF;
      spec_flags[FLAG_NV] = op2_q.f8_dst && (op2_q.f8_fmt == FP8_E4M3) && !op2_q.f8_sat;
    end else if (cls2_q.zero) begin
      spec = SPEC_ZERO;
    end
  end

  logic int_dst2;
  logic rnd_chk;  // this conversion has an FP result: the rounder is checked
  logic rnd_chk3_q;
  logic rnd_mis;

  assign int_dst2 = type_is_int(op2_q.dtype);
  assign rnd_chk  = op2_q.act && !int_dst2;

  fp8_rnd_t rnd_f8;

  assign rnd_f8 = '{en: op2_q.f8_dst, fmt: op2_q.f8_fmt, sat: op2_q.f8_sat};

  ogv_fp_round #(
      .PREC   (PREC),
      .REG_CHK(1'b1),
      .FP8    (1'b1)
  ) u_round (
      .clk         (clk),
      .chk_en_i    (en_i[2] && rnd_chk),
      .fmt_i       (type_fmt(op2_q.dtype)),
      .f8_i        (rnd_f8),
      .rm_i        (op2_q.rm),
      .sign_i      (sign2_q),
      .exp_i       (exp2_q),
      .sig_i       (sig2_q),
      .sticky_i    (sticky2_q),
      .spec_i      (spec),
      .spec_sign_i (sign2_q && !int_src2),
      .spec_flags_i(spec_flags),
      .res_o       (rnd_res),
      .flags_o     (rnd_flags),
      .res_inj_i   (inj_taken_o[CHK_RND]),
      .res_err_o   (rnd_mis)
  );

  // Integer result: the rounded magnitude for the range check, and the
  // signed result as one increment of the conditionally inverted value
  // (-(m + inc) = ~m + !inc), so no negation follows the increment.
  logic            inc;
  logic   [  IW:0] mag_r;
  logic   [IW-1:0] sgn_r;
  logic            i64;
  logic            isigned;
  logic            pos_ovf;
  logic            neg_ovf;
  logic   [IW-1:0] imax;
  logic   [IW-1:0] imin;
  logic   [IW-1:0] int_res;
  flags_t          int_flags;

  assign inc     = round_up(op2_q.rm, sign2_q, int2_q[0], guard2_q, isticky2_q);
  assign mag_r   = {1'b0, int2_q} + (IW + 1)'(inc);
  assign sgn_r   = (int2_q ^ {IW{sign2_q}}) + IW'(sign2_q ? !inc : inc);
  assign i64     = (type_width(op2_q.dtype) == 64) && (IW == 64);
  assign isigned = type_is_signed(op2_q.dtype);

  // Range of the destination type on the rounded magnitude.
  always_comb begin
    logic [IW:0] lim;  // 2^(N-1) signed, 2^N unsigned
    // i64 holds only with IW = 64, so IW - 1 is 63 and IW is 64 there.
    if (isigned) lim = i64 ? (IW + 1)'(1) << (IW - 1) : (IW + 1)'(1) << 31;
    else lim = i64 ? (IW + 1)'(1) << IW : (IW + 1)'(1) << 32;
    pos_ovf = !sign2_q && (ovf2_q || (mag_r >= lim));
    if (isigned) neg_ovf = sign2_q && (ovf2_q || (mag_r > lim));
    else neg_ovf = sign2_q && (ovf2_q || (mag_r != '0));
    imax = isigned ? IW'(lim - 1'b1) : IW'(lim - 1'b1);
    imin = isigned ? IW'(lim) : '0;
  end

  always_comb begin
    int_flags = '0;
    int_res   = i64 ? sgn_r : IW'(sgn_r[31:0]);
    if (cls2_q.snan || cls2_q.qnan) begin
      int_res            = imax;
      int_flags[FLAG_NV] = 1'b1;
    end else if (cls2_q.infinite) begin
      int_res            = sign2_q ? imin : imax;
      int_flags[FLAG_NV] = 1'b1;
    end else if (pos_ovf) begin
      int_res            = imax;
      int_flags[FLAG_NV] = 1'b1;
    end else if (neg_ovf) begin
      int_res            = imin;
      int_flags[FLAG_NV] = 1'b1;
    end else begin
      int_flags[FLAG_NX] = guard2_q || isticky2_q;
    end
  end

  logic   [IW-1:0] s3_res;
  flags_t          s3_flags;

  always_comb begin
    if (type_is_int(op2_q.dtype)) begin
      s3_res   = int_res;
      s3_flags = int_flags;
    end else begin
      s3_res   = rnd_res[IW-1:0];
      s3_flags = rnd_flags;
    end
    if (!op2_q.act) begin
      s3_res   = '0;
      s3_flags = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Residue checkers
  // ---------------------------------------------------------------------------
  // Normalizer (k = 1): norm = mag << lz inside IW bits, no bit leaves it:
  // res({significand, low bits}) = res(mag) * 2^(lz mod 4). Compared in
  // stage 3, registered.
  res_t r_norm;
  logic norm_err_q;

  ogv_residue15 #(
      .WIDTH(IW)
  ) u_res_norm (
      .data_i({sig2_q, nlow2_q}),
      .res_o (r_norm)
  );

  ogv_fp_res_chk u_chk_norm (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (en_i[2] && op2_q.act && int_src2),
      .inj_i      (inj_i[CHK_NORM]),
      .pred_i     (res_rot(nres2_q, nsh2_q)),
      .obs_i      (r_norm),
      .inj_taken_o(inj_taken_o[CHK_NORM]),
      .err_o      (norm_err_q)
  );

  // FP to integer, alignment shift (k = 2, first identity): res(int) +
  // res(low) = res(sig) * 2^((-PREC - sh) mod 4). Compared in stage 3,
  // registered; the injection flips this comparison.
  res_t r_int;
  res_t r_flow;
  logic shift_err_q;

  ogv_residue15 #(
      .WIDTH(IW)
  ) u_res_int (
      .data_i(int2_q),
      .res_o (r_int)
  );

  ogv_residue15 #(
      .WIDTH(IW)
  ) u_res_flow (
      .data_i(flow2_q),
      .res_o (r_flow)
  );

  ogv_fp_res_chk u_chk_shift (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (en_i[2] && op2_q.act && int_dst2),
      .inj_i      (inj_i[CHK_INT]),
      .pred_i     (res_rot(fres2_q, F2I_ROT - fsh2_q)),
      .obs_i      (res_add(r_int, r_flow)),
      .inj_taken_o(inj_taken_o[CHK_INT]),
      .err_o      (shift_err_q)
  );

  // FP to integer, increment and sign (k = 2, second identity): with
  // m = int + inc, a result that does not saturate is m, or 2^W - m (W the
  // destination width, 2^W = 1 mod 15) for a negative source, 0 for m = 0.
  // The prediction is registered with the result and compared with the
  // result register's residue in the next cycle.
  res_t r_m;
  logic m_nz;
  res_t ipred;
  logic inc_chk;
  res_t ipred3_q;
  logic inc_chk3_q;
  res_t r_out;
  logic inc_mis;

  assign r_m     = res_add(r_int, {3'b000, inc});
  assign m_nz    = (int2_q != '0) || inc;
  assign ipred   = !sign2_q ? r_m : (m_nz ? res_sub(4'h1, r_m) : 4'h0);
  assign inc_chk = op2_q.act && int_dst2 && !int_flags[FLAG_NV];

  always_ff @(posedge clk) begin
    if (en_i[2]) begin
      ipred3_q   <= ipred;
      inc_chk3_q <= inc_chk;
      rnd_chk3_q <= rnd_chk;
    end
  end

  ogv_residue15 #(
      .WIDTH(IW)
  ) u_res_out (
      .data_i(res_o),
      .res_o (r_out)
  );

  assign inc_mis              = !res_eq(ipred3_q, r_out);

  // Rounder (k = 0): operands captured with the stage-3 result, compared in
  // the cycle of the result (en_i[3]).
  assign inj_taken_o[CHK_RND] = inj_i[CHK_RND] && en_i[3] && rnd_chk3_q;

  assign err_o[CHK_RND]       = en_i[3] && rnd_chk3_q && rnd_mis;
  assign err_o[CHK_NORM]      = norm_err_q;
  assign err_o[CHK_INT]       = shift_err_q || (en_i[3] && inc_chk3_q && inc_mis);

  always_ff @(posedge clk) begin
    if (en_i[2]) begin
      res_o   <= s3_res;
      flags_o <= s3_flags;
    end
  end

endmodule
