// ogv_div_lane: one 64-bit lane of the divide and square-root unit.
// Function : res = x / y or sqrt(x), rounded once in mode rm_i, per element:
//            one FP64 element, or two independent 32-bit-format elements in
//            the halves (FP32; FP16/BF16 in bits [15:0] of each half). Radix-4
//            digit recurrence with a carry-save residual, table-based digit
//            selection and on-the-fly quotient conversion, shared by division
//            and square root, split into two halves like the FMA multiplier.
//            Special operands exit early; the single-rounding rounder
//            denormalizes and rounds; mod-15 residue checks of the recurrence
//            and of the rounder per element, one cycle after the round stage.
// Latency  : out_valid_o rises 4 + N cycles after the accepting cycle, N the
//            iterations of the format and operation (division 28/14/7/6,
//            square root 25/10/4/2 for FP64/FP32/FP16/BF16), N = 0 when no
//            active element iterates. res_err_o pulses one cycle after
//            out_valid_o rises (also when the operation was flushed).
// Handshake: in_valid_i/in_ready_o (ready when idle: one operation at a time);
//            out_valid_o/out_ready_i, result held until accepted. flush_i
//            drops the operation (also one accepted or presented in the same
//            cycle); out_valid_o is low in the flush cycle.
module ogv_div_lane (
    input logic clk,
    input logic rst_ni,
    input logic flush_i,  // abort: no out_valid_o for any operation accepted before
    // request
    input logic in_valid_i,
    output logic in_ready_o,  // idle (one operation per lane at a time)
    input ogv_pkg::fp_fmt_e fmt_i,
    input logic sqrt_i,  // 1: sqrt(x), y ignored
    input ogv_pkg::rm_e rm_i,  // resolved mode (never RM_DYN)
    input logic [1:0] act_i,  // active halves (FP64: bit 0 only)
    input logic [63:0] x_i,  // dividend or radicand
    input logic [63:0] y_i,  // divisor
    // result, held until accepted
    output logic out_valid_o,
    input logic out_ready_i,
    output logic [63:0] res_o,
    output ogv_pkg::flags_t [1:0] flags_o,  // per half (FP64: half 0)
    // residue checks of the recurrence and the rounder
    output logic [1:0] res_err_o,  // mismatch per half, one-cycle pulse, registered
    input logic [1:0] res_inj_i  // flip one residue bit of the next check of that half
);

  import ogv_pkg::*;
  import ogv_fpu_pkg::*;
  import ogv_div_pkg::*;
  import ogv_div_tab_pkg::*;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  state_e             state_q;
  state_e             state_d;
  logic   [CNT_W-1:0] cnt_q;
  logic   [CNT_W-1:0] cnt_d;
  logic               accept;
  logic               need_iter;
  logic               out_vld_q;

  assign in_ready_o = (state_q == ST_IDLE);
  assign accept     = in_valid_i && in_ready_o;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE: if (accept) state_d = ST_PREP;
      ST_PREP: state_d = need_iter ? ST_ITER : ST_REM;
      ST_ITER: if (cnt_q == CNT_W'(1)) state_d = ST_REM;
      ST_REM:  state_d = ST_RND;
      ST_RND:  state_d = ST_OUT;
      ST_OUT:  if (out_ready_i) state_d = ST_IDLE;
      default: state_d = ST_IDLE;
    endcase
    if (flush_i) state_d = ST_IDLE;
  end

  logic [CNT_W-1:0] n_iter;

  always_comb begin
    cnt_d = cnt_q;
    if (state_q == ST_PREP) begin
      cnt_d = n_iter;
    end else if (state_q == ST_ITER) begin
      cnt_d = cnt_q - CNT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      state_q   <= ST_IDLE;
      cnt_q     <= '0;
      out_vld_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      cnt_q     <= cnt_d;
      out_vld_q <= (state_d == ST_OUT);
    end
  end

  assign out_valid_o = out_vld_q && !flush_i;

  // ---------------------------------------------------------------------------
  // Accept: operation registers
  // ---------------------------------------------------------------------------
  fp_fmt_e        fmt_q;
  logic           sqrt_q;
  rm_e            rm_q;
  logic    [ 1:0] act_q;
  logic    [63:0] x_q;
  logic    [63:0] y_q;

  always_ff @(posedge clk) begin
    if (accept) begin
      fmt_q  <= fmt_i;
      sqrt_q <= sqrt_i;
      rm_q   <= rm_i;
      act_q  <= act_i;
      x_q    <= x_i;
      y_q    <= y_i;
    end
  end

  logic       split;
  logic [1:0] act_el;  // active elements (FP64: element 0 only)

  assign split  = (fmt_q != FMT_FP64);
  assign act_el = split ? act_q : {1'b0, act_q[0]};

  // ---------------------------------------------------------------------------
  // Preparation (cycle 1): unpack, special cases, start values
  // ---------------------------------------------------------------------------
  logic   [         52:0]      xsig0;
  logic   [         52:0]      ysig0;
  logic   [         23:0]      xsig1;
  logic   [         23:0]      ysig1;
  logic   [          1:0]      odd_p;
  exp_t   [          1:0]      exp_p;
  logic   [          1:0]      sign_p;
  logic   [          1:0]      iter_p;
  spec_e  [          1:0]      spec_p;
  logic   [          1:0]      spec_sign_p;
  flags_t [          1:0]      spec_flags_p;
  logic   [SQRT_S0_W-1:0]      s0_p         [2];
  logic   [SQRT_SQ_W-1:0]      negsq_p      [2];
  logic   [          1:0][3:0] xres_p;

  ogv_div_prep #(
      .PREC(53)
  ) u_prep0 (
      .fmt_i       (fmt_q),
      .sqrt_i      (sqrt_q),
      .x_i         (x_q),
      .y_i         (y_q),
      .xsig_o      (xsig0),
      .ysig_o      (ysig0),
      .odd_o       (odd_p[0]),
      .exp_o       (exp_p[0]),
      .sign_o      (sign_p[0]),
      .iter_o      (iter_p[0]),
      .spec_o      (spec_p[0]),
      .spec_sign_o (spec_sign_p[0]),
      .spec_flags_o(spec_flags_p[0]),
      .s0_o        (s0_p[0]),
      .negsq_o     (negsq_p[0]),
      .xres_o      (xres_p[0])
  );

  ogv_div_prep #(
      .PREC(24)
  ) u_prep1 (
      .fmt_i       (split ? fmt_q : FMT_FP32),
      .sqrt_i      (sqrt_q),
      .x_i         ({32'b0, x_q[63:32]}),
      .y_i         ({32'b0, y_q[63:32]}),
      .xsig_o      (xsig1),
      .ysig_o      (ysig1),
      .odd_o       (odd_p[1]),
      .exp_o       (exp_p[1]),
      .sign_o      (sign_p[1]),
      .iter_o      (iter_p[1]),
      .spec_o      (spec_p[1]),
      .spec_sign_o (spec_sign_p[1]),
      .spec_flags_o(spec_flags_p[1]),
      .s0_o        (s0_p[1]),
      .negsq_o     (negsq_p[1]),
      .xres_o      (xres_p[1])
  );

  logic [1:0] iter_el;  // active elements that iterate

  assign iter_el   = act_el & iter_p;
  assign need_iter = |iter_el;
  assign n_iter    = iterations(fmt_q, sqrt_q);

  // Start words. Division: w = x / 4, d, Q = 0, QM = -4 (one unit of the
  // weight-4 position above the first digit), first digit at weight 1.
  // Square root: w = 8x' - 8 S0^2 (x' = x or 2x; mod 16), Q = S0,
  // QM = S0 - 1/16, first iterated digit at weight 2^-6.
  word_t ws_p;
  word_t wc_p;
  word_t d_p;
  word_t q_p;
  word_t qm_p;
  word_t pos_p;

  localparam logic [INT_W-1:0] QM_DIV = 4'b1100;  // -4

  always_comb begin
    d_p   = '0;
    ws_p  = '0;
    wc_p  = '0;
    q_p   = '0;
    qm_p  = '0;
    pos_p = '0;
    if (!split) begin
      d_p = {3'b000, ysig0, 4'b0000};
      if (!sqrt_q) begin
        ws_p              = {5'b00000, xsig0, 2'b00};
        qm_p[DW-1-:INT_W] = QM_DIV;
        pos_p[FRAC64]     = 1'b1;
      end else begin
        ws_p                      = DW'({xsig0, 7'b0000000} << odd_p[0]);
        wc_p[DW-1-:SQRT_SQ_W]     = negsq_p[0];
        q_p[DW-3-:SQRT_S0_W]      = s0_p[0];
        qm_p[DW-3-:SQRT_S0_W]     = s0_p[0] - SQRT_S0_W'(1);
        pos_p[FRAC64-2*SQRT_J0-2] = 1'b1;
      end
    end else begin
      d_p[HW+:HW] = {3'b000, ysig1, 3'b000};
      d_p[0+:HW]  = {3'b000, ysig0[52-:24], 3'b000};
      if (!sqrt_q) begin
        ws_p[HW+:HW]      = {5'b00000, xsig1, 1'b0};
        ws_p[0+:HW]       = {5'b00000, xsig0[52-:24], 1'b0};
        qm_p[DW-1-:INT_W] = QM_DIV;
        qm_p[HW-1-:INT_W] = QM_DIV;
        pos_p[HW+FRAC32]  = 1'b1;
        pos_p[FRAC32]     = 1'b1;
      end else begin
        ws_p[HW+:HW]                 = HW'({xsig1, 6'b000000} << odd_p[1]);
        ws_p[0+:HW]                  = HW'({xsig0[52-:24], 6'b000000} << odd_p[0]);
        wc_p[DW-1-:SQRT_SQ_W]        = negsq_p[1];
        wc_p[HW-1-:SQRT_SQ_W]        = negsq_p[0];
        q_p[DW-3-:SQRT_S0_W]         = s0_p[1];
        q_p[HW-3-:SQRT_S0_W]         = s0_p[0];
        qm_p[DW-3-:SQRT_S0_W]        = s0_p[1] - SQRT_S0_W'(1);
        qm_p[HW-3-:SQRT_S0_W]        = s0_p[0] - SQRT_S0_W'(1);
        pos_p[HW+FRAC32-2*SQRT_J0-2] = 1'b1;
        pos_p[FRAC32-2*SQRT_J0-2]    = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Recurrence registers (loaded in cycle 1, one digit per cycle after)
  // ---------------------------------------------------------------------------
  word_t ws_q;
  word_t wc_q;
  word_t d_q;
  word_t q_q;
  word_t qm_q;
  word_t pos_q;
  word_t ws_n;
  word_t wc_n;
  word_t q_n;
  word_t qm_n;
  word_t pos_n;

  ogv_div_step u_step (
      .split_i(split),
      .sqrt_i (sqrt_q),
      .ws_i   (ws_q),
      .wc_i   (wc_q),
      .d_i    (d_q),
      .q_i    (q_q),
      .qm_i   (qm_q),
      .pos_i  (pos_q),
      .ws_o   (ws_n),
      .wc_o   (wc_n),
      .q_o    (q_n),
      .qm_o   (qm_n),
      .pos_o  (pos_n)
  );

  always_ff @(posedge clk) begin
    if (state_q == ST_PREP) begin
      ws_q  <= ws_p;
      wc_q  <= wc_p;
      d_q   <= d_p;
      q_q   <= q_p;
      qm_q  <= qm_p;
      pos_q <= pos_p;
    end else if (state_q == ST_ITER) begin
      ws_q  <= ws_n;
      wc_q  <= wc_n;
      q_q   <= q_n;
      qm_q  <= qm_n;
      pos_q <= pos_n;
    end
  end

  // Per-element values of the preparation, held to the round stage.
  logic   [1:0]      odd_q;
  exp_t   [1:0]      exp_q;
  logic   [1:0]      sign_q;
  logic   [1:0]      iter_q;
  spec_e  [1:0]      spec_q;
  logic   [1:0]      spec_sign_q;
  flags_t [1:0]      spec_flags_q;
  logic   [1:0][3:0] xres_q;

  always_ff @(posedge clk) begin
    if (state_q == ST_PREP) begin
      odd_q        <= odd_p;
      exp_q        <= exp_p;
      sign_q       <= sign_p;
      iter_q       <= iter_el;
      spec_q       <= spec_p;
      spec_sign_q  <= spec_sign_p;
      spec_flags_q <= spec_flags_p;
      xres_q       <= xres_p;
    end
  end

  // ---------------------------------------------------------------------------
  // Remainder stage: carry-propagate addition of the residual per element
  // ---------------------------------------------------------------------------
  word_t rem_sum;
  word_t rem_sum_inc_unused;
  logic  rem_cout_unused;
  word_t rem_kill;
  word_t rem_q;

  always_comb begin
    rem_kill       = '0;
    rem_kill[HW-1] = split;
  end

  ogv_fp_add_pp #(
      .WIDTH(DW)
  ) u_rem_add (
      .a_i      (ws_q),
      .b_i      (wc_q),
      .kill_i   (rem_kill),
      .sum_o    (rem_sum),
      .sum_inc_o(rem_sum_inc_unused),
      .cout_o   (rem_cout_unused)
  );

  always_ff @(posedge clk) begin
    if (state_q == ST_REM) begin
      rem_q <= rem_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Round stage: correction, sticky, rounding, residue check
  // ---------------------------------------------------------------------------
  logic  [1:0] rem_zero;
  word_t       q_sel;

  always_comb begin
    if (!split) begin
      rem_zero = {1'b1, rem_q == '0};
      q_sel    = rem_q[DW-1] ? qm_q : q_q;
    end else begin
      rem_zero      = {rem_q[HW+:HW] == '0, rem_q[0+:HW] == '0};
      q_sel[HW+:HW] = rem_q[DW-1] ? qm_q[HW+:HW] : q_q[HW+:HW];
      q_sel[0+:HW]  = rem_q[HW-1] ? qm_q[0+:HW] : q_q[0+:HW];
    end
  end

  // Rounder 0 (FP64 or element 0): the weight-1 bit at the top of 55 bits.
  logic [54:0] sig0;
  logic        sticky0;
  logic [25:0] sig1;
  logic        sticky1;

  always_comb begin
    if (!split) begin
      sig0    = q_sel[FRAC64-:55];
      sticky0 = !rem_zero[0] || (|q_sel[FRAC64-55:0]);
    end else begin
      sig0    = {q_sel[FRAC32:0], 28'b0};
      sticky0 = !rem_zero[0];
    end
    sig1    = q_sel[HW+FRAC32-:26];
    sticky1 = !rem_zero[1] || q_sel[HW];
  end

  logic   [63:0] rnd_res0;
  logic   [63:0] rnd_res1;
  flags_t        rnd_flags0;
  flags_t        rnd_flags1;

  // The rounders' residue checks are registered: their operands are captured
  // at the end of the round stage and compared in the next cycle (check
  // cycle), with the recurrence check.
  logic   [ 1:0] rnd_err;
  logic   [ 1:0] inj_now;

  ogv_fp_round #(
      .PREC   (53),
      .REG_CHK(1'b1)
  ) u_round0 (
      .clk         (clk),
      .chk_en_i    (state_q == ST_RND),
      .fmt_i       (fmt_q),
      .rm_i        (rm_q),
      .sign_i      (sign_q[0]),
      .exp_i       (exp_q[0]),
      .sig_i       (sig0),
      .sticky_i    (sticky0),
      .spec_i      (iter_q[0] ? SPEC_NONE : spec_q[0]),
      .spec_sign_i (spec_sign_q[0]),
      .spec_flags_i(spec_flags_q[0]),
      .res_o       (rnd_res0),
      .flags_o     (rnd_flags0),
      .res_inj_i   (inj_now[0]),
      .res_err_o   (rnd_err[0])
  );

  ogv_fp_round #(
      .PREC   (24),
      .REG_CHK(1'b1)
  ) u_round1 (
      .clk         (clk),
      .chk_en_i    (state_q == ST_RND),
      .fmt_i       (split ? fmt_q : FMT_FP32),
      .rm_i        (rm_q),
      .sign_i      (sign_q[1]),
      .exp_i       (exp_q[1]),
      .sig_i       (sig1),
      .sticky_i    (sticky1),
      .spec_i      (iter_q[1] ? SPEC_NONE : spec_q[1]),
      .spec_sign_i (spec_sign_q[1]),
      .spec_flags_i(spec_flags_q[1]),
      .res_o       (rnd_res1),
      .flags_o     (rnd_flags1),
      .res_inj_i   (inj_now[1]),
      .res_err_o   (rnd_err[1])
  );

  // Result registers: an inactive element gives zero result and flags.
  logic   [63:0] res_q;
  flags_t [ 1:0] flags_q;

  always_ff @(posedge clk) begin
    if (state_q == ST_RND) begin
      if (!split) begin
        res_q      <= act_el[0] ? rnd_res0 : '0;
        flags_q[0] <= act_el[0] ? rnd_flags0 : '0;
        flags_q[1] <= '0;
      end else begin
        res_q[31:0]  <= act_el[0] ? rnd_res0[31:0] : '0;
        res_q[63:32] <= act_el[1] ? rnd_res1[31:0] : '0;
        flags_q[0]   <= act_el[0] ? rnd_flags0 : '0;
        flags_q[1]   <= act_el[1] ? rnd_flags1 : '0;
      end
    end
  end

  assign res_o   = res_q;
  assign flags_o = flags_q;

  // Residue checks of every iterated element in the check cycle, the cycle
  // after the round stage: the recurrence check (its residue trees read the
  // held recurrence registers in the round stage and are registered there)
  // and the rounder's registered check.
  // An armed injection is consumed by the next check of its half and flips
  // one residue bit of both checks of that half (one error pulse).
  logic [1:0] chk_err;
  logic [1:0] inj_armed_q;
  logic [1:0] checked_q;
  logic [1:0] res_err_q;

  assign inj_now = inj_armed_q | res_inj_i;

  ogv_div_res_chk u_res_chk (
      .clk   (clk),
      .en_i  (state_q == ST_RND),
      .fmt_i (fmt_q),
      .sqrt_i(sqrt_q),
      .odd_i (odd_q),
      .q_i   (q_q),
      .d_i   (d_q),
      .rem_i (rem_q),
      .xres_i(xres_q),
      .inj_i (inj_now),
      .err_o (chk_err)
  );

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      checked_q   <= '0;
      inj_armed_q <= '0;
      res_err_q   <= '0;
    end else begin
      checked_q   <= (state_q == ST_RND) ? iter_q : 2'b00;
      inj_armed_q <= inj_now & ~checked_q;
      res_err_q   <= (chk_err | rnd_err) & checked_q;
    end
  end

  assign res_err_o = res_err_q;

endmodule
