// ogv_div_lane: one 64-bit lane of the divide and square-root unit.
// Function : res = x / y or sqrt(x), rounded once in mode rm_i, per element:
//            one FP64 element, or two independent 32-bit-format elements in
//            the halves (FP32; FP16/BF16 in bits [15:0] of each half). Radix-4
//            digit recurrence (carry-save residual, table digit selection,
//            on-the-fly conversion), split into two halves like the FMA
//            multiplier; special operands exit early; single rounding; mod-15
//            residue checks of the recurrence and the rounder per element.
//            Five stages, one operation each: prepare, iterate, remain,
//            round, output; results in acceptance order.
// Latency  : out_valid_o rises 4 + N cycles after the accepting cycle with
//            out_ready_i high, N the iterations (division 28/14/7/6, square
//            root 25/10/4/2 for FP64/FP32/FP16/BF16), N = 0 when no active
//            element iterates. res_err_o pulses one cycle after out_valid_o
//            rises (also when flushed in the round or check cycle).
// Handshake: in_valid_i/in_ready_o; in_ready_o depends on the operand class of
//            the presented operation (an iterating one is taken when the
//            recurrence has two digits left), never on in_valid_i.
//            out_valid_o/out_ready_i, result held until accepted. flush_i
//            drops every operation (also one accepted in the same cycle);
//            out_valid_o is low in the flush cycle.
module ogv_div_lane #(
    parameter int unsigned TAG_W = 1
) (
    input  logic                         clk,
    input  logic                         rst_ni,
    input  logic                         flush_i,        // abort every operation
    // request
    input  logic                         in_valid_i,
    output logic                         in_ready_o,
    input  ogv_pkg::fp_fmt_e             fmt_i,
    input  logic                         sqrt_i,         // 1: sqrt(x), y ignored
    input  ogv_pkg::rm_e                 rm_i,           // resolved mode (never RM_DYN)
    input  logic             [      1:0] act_i,          // active halves (FP64: bit 0)
    input  logic             [     63:0] x_i,            // dividend or radicand
    input  logic             [     63:0] y_i,            // divisor
    input  logic             [TAG_W-1:0] tag_i,          // carried, not decoded
    // result, held until accepted
    output logic                         out_valid_o,
    input  logic                         out_ready_i,
    output logic             [     63:0] res_o,
    output ogv_pkg::flags_t  [      1:0] flags_o,        // per half (FP64: half 0)
    output logic             [TAG_W-1:0] tag_o,          // tag of the presented result
    // residue checks of the recurrence and the rounder
    output logic             [      1:0] res_err_o,      // mismatch per half, registered
    output logic             [TAG_W-1:0] res_err_tag_o,  // tag of the checked operation
    input  logic             [      1:0] res_inj_i,      // flip a bit of the next check
    // an operation in a stage, or a residue check or its report pending
    output logic                         busy_o,
    // observable: the recurrence computes a digit in this cycle
    output logic                         iter_o
);

  import ogv_pkg::*;
  import ogv_fpu_pkg::*;
  import ogv_div_pkg::*;
  import ogv_div_tab_pkg::*;

  if (TAG_W < 1) begin : g_chk
    $fatal(1, "ogv_div_lane: TAG_W must be at least 1");
  end

  // ---------------------------------------------------------------------------
  // Stage control: valid bits, advance from the output back
  // ---------------------------------------------------------------------------
  logic             a_v_q;  // prepare stage
  logic             i_v_q;  // iterate stage
  logic             t_v_q;  // remain stage
  logic             r_v_q;  // round stage
  logic             o_v_q;  // output stage
  logic [CNT_W-1:0] cnt_q;  // digits left in the iterate stage
  logic             accept;
  logic             a_iter;  // the prepared operation iterates
  logic             o_free;
  logic             r_free;
  logic             t_free;
  logic             i_leave;  // I computes its last digit into T
  logic             i_step;  // I computes a digit that it keeps
  logic             a_to_i;
  logic             a_to_t;
  logic             a_free;
  logic             r_to_o;
  logic             t_to_r;

  assign o_free  = !o_v_q || out_ready_i;
  assign r_free  = !r_v_q || o_free;
  assign t_free  = !t_v_q || r_free;
  assign i_leave = i_v_q && (cnt_q == CNT_W'(1)) && t_free;
  assign i_step  = i_v_q && (cnt_q != CNT_W'(1));
  assign a_to_i  = a_v_q && a_iter && (!i_v_q || i_leave);
  assign a_to_t  = a_v_q && !a_iter && !i_v_q && t_free;
  assign a_free  = !a_v_q || a_to_i || a_to_t;
  assign t_to_r  = t_v_q && r_free;
  assign r_to_o  = r_v_q && o_free;
  assign iter_o  = i_step || i_leave;

  // Acceptance: the operation takes A in cycle 1 with nothing older in its
  // way. A special operation needs I empty in cycle 1 (it would otherwise
  // pass an older iterating one); an iterating one may follow an operation
  // with at most two digits left, which leaves I at the end of cycle 1.
  logic       i_busy_next;  // I holds an operation in the next cycle
  logic       i_last_next;  // ... and that operation has one digit left then
  logic [1:0] in_it;  // the presented elements iterate (class decode)
  logic       in_iter;

  assign i_busy_next = (i_v_q && !i_leave) || a_to_i;
  assign i_last_next = i_v_q && !i_leave && (cnt_q <= CNT_W'(2));

  always_comb begin
    in_it[0] = elem_iterates(fmt_i, sqrt_i, x_i, y_i[62:0]);
    in_it[1] = elem_iterates(fmt_i, sqrt_i, {32'b0, x_i[63:32]}, {31'b0, y_i[63:32]});
    if (fmt_i == FMT_FP64) in_iter = act_i[0] && in_it[0];
    else in_iter = |(act_i & in_it);
  end

  assign in_ready_o = a_free && (!i_busy_next || (in_iter && i_last_next));
  assign accept     = in_valid_i && in_ready_o;

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      a_v_q <= 1'b0;
      i_v_q <= 1'b0;
      t_v_q <= 1'b0;
      r_v_q <= 1'b0;
      o_v_q <= 1'b0;
    end else begin
      a_v_q <= accept || (a_v_q && !a_free);
      i_v_q <= a_to_i || (i_v_q && !i_leave);
      t_v_q <= i_leave || a_to_t || (t_v_q && !r_free);
      r_v_q <= t_to_r || (r_v_q && !o_free);
      o_v_q <= r_to_o || (o_v_q && !out_ready_i);
    end
  end

  logic [CNT_W-1:0] n_iter;

  always_ff @(posedge clk) begin
    if (!rst_ni) cnt_q <= '0;
    else if (a_to_i) cnt_q <= n_iter;
    else if (i_step) cnt_q <= cnt_q - CNT_W'(1);
  end

  assign out_valid_o = o_v_q && !flush_i;

  // ---------------------------------------------------------------------------
  // A: accept registers
  // ---------------------------------------------------------------------------
  fp_fmt_e             fmt_q;
  logic                sqrt_q;
  rm_e                 rm_q;
  logic    [      1:0] act_q;
  logic    [     63:0] x_q;
  logic    [     63:0] y_q;
  logic    [TAG_W-1:0] a_tag_q;

  always_ff @(posedge clk) begin
    if (accept) begin
      fmt_q   <= fmt_i;
      sqrt_q  <= sqrt_i;
      rm_q    <= rm_i;
      act_q   <= act_i;
      x_q     <= x_i;
      y_q     <= y_i;
      a_tag_q <= tag_i;
    end
  end

  logic       split;
  logic [1:0] act_el;  // active elements (FP64: element 0 only)

  assign split  = (fmt_q != FMT_FP64);
  assign act_el = split ? act_q : {1'b0, act_q[0]};

  // ---------------------------------------------------------------------------
  // A: preparation (unpack, special cases, start values)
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

  assign iter_el = act_el & iter_p;
  assign a_iter  = |iter_el;
  assign n_iter  = iterations(fmt_q, sqrt_q);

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
  // I: recurrence registers and the operation record
  // ---------------------------------------------------------------------------
  div_rec_t             a_rec;
  div_rec_t             i_rec_q;
  logic     [TAG_W-1:0] i_tag_q;
  logic                 i_split;
  word_t                ws_q;
  word_t                wc_q;
  word_t                d_q;
  word_t                q_q;
  word_t                qm_q;
  word_t                pos_q;
  word_t                ws_n;
  word_t                wc_n;
  word_t                q_n;
  word_t                qm_n;
  word_t                pos_n;

  always_comb begin
    a_rec            = '0;
    a_rec.fmt        = fmt_q;
    a_rec.sqrt       = sqrt_q;
    a_rec.rm         = rm_q;
    a_rec.act        = act_el;
    a_rec.odd        = odd_p;
    a_rec.exp        = exp_p;
    a_rec.sign       = sign_p;
    a_rec.iter       = iter_el;
    a_rec.spec       = spec_p;
    a_rec.spec_sign  = spec_sign_p;
    a_rec.spec_flags = spec_flags_p;
    a_rec.xres       = xres_p;
  end

  assign i_split = (i_rec_q.fmt != FMT_FP64);

  ogv_div_step u_step (
      .split_i(i_split),
      .sqrt_i (i_rec_q.sqrt),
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

  // The next operation's start values load over the last digit's inputs:
  // that digit goes to T in the same cycle (i_leave).
  always_ff @(posedge clk) begin
    if (a_to_i) begin
      ws_q    <= ws_p;
      wc_q    <= wc_p;
      d_q     <= d_p;
      q_q     <= q_p;
      qm_q    <= qm_p;
      pos_q   <= pos_p;
      i_rec_q <= a_rec;
      i_tag_q <= a_tag_q;
    end else if (i_step) begin
      ws_q  <= ws_n;
      wc_q  <= wc_n;
      q_q   <= q_n;
      qm_q  <= qm_n;
      pos_q <= pos_n;
    end
  end

  // ---------------------------------------------------------------------------
  // T: carry-propagate addition of the final residual per element
  // ---------------------------------------------------------------------------
  word_t                t_ws_q;
  word_t                t_wc_q;
  word_t                t_q_q;
  word_t                t_qm_q;
  word_t                t_d_q;
  div_rec_t             t_rec_q;
  logic     [TAG_W-1:0] t_tag_q;

  // From I after the last digit, or from A for an operation that does not
  // iterate (its start values stand in; the rounder's special override
  // decides its result).
  always_ff @(posedge clk) begin
    if (i_leave) begin
      t_ws_q  <= ws_n;
      t_wc_q  <= wc_n;
      t_q_q   <= q_n;
      t_qm_q  <= qm_n;
      t_d_q   <= d_q;
      t_rec_q <= i_rec_q;
      t_tag_q <= i_tag_q;
    end else if (a_to_t) begin
      t_ws_q  <= ws_p;
      t_wc_q  <= wc_p;
      t_q_q   <= q_p;
      t_qm_q  <= qm_p;
      t_d_q   <= d_p;
      t_rec_q <= a_rec;
      t_tag_q <= a_tag_q;
    end
  end

  word_t rem_sum;
  word_t rem_sum_inc_unused;
  logic  rem_cout_unused;
  word_t rem_kill;

  always_comb begin
    rem_kill       = '0;
    rem_kill[HW-1] = (t_rec_q.fmt != FMT_FP64);
  end

  ogv_fp_add_pp #(
      .WIDTH(DW)
  ) u_rem_add (
      .a_i      (t_ws_q),
      .b_i      (t_wc_q),
      .kill_i   (rem_kill),
      .sum_o    (rem_sum),
      .sum_inc_o(rem_sum_inc_unused),
      .cout_o   (rem_cout_unused)
  );

  // ---------------------------------------------------------------------------
  // R: correction, sticky, rounding; the residue checks' operands
  // ---------------------------------------------------------------------------
  word_t                rem_q;
  word_t                r_q_q;
  word_t                r_qm_q;
  word_t                r_d_q;
  div_rec_t             r_rec_q;
  logic     [TAG_W-1:0] r_tag_q;

  always_ff @(posedge clk) begin
    if (t_to_r) begin
      rem_q   <= rem_sum;
      r_q_q   <= t_q_q;
      r_qm_q  <= t_qm_q;
      r_d_q   <= t_d_q;
      r_rec_q <= t_rec_q;
      r_tag_q <= t_tag_q;
    end
  end

  logic        r_split;
  logic  [1:0] rem_zero;
  word_t       q_sel;

  assign r_split = (r_rec_q.fmt != FMT_FP64);

  always_comb begin
    if (!r_split) begin
      rem_zero = {1'b1, rem_q == '0};
      q_sel    = rem_q[DW-1] ? r_qm_q : r_q_q;
    end else begin
      rem_zero      = {rem_q[HW+:HW] == '0, rem_q[0+:HW] == '0};
      q_sel[HW+:HW] = rem_q[DW-1] ? r_qm_q[HW+:HW] : r_q_q[HW+:HW];
      q_sel[0+:HW]  = rem_q[HW-1] ? r_qm_q[0+:HW] : r_q_q[0+:HW];
    end
  end

  // Rounder 0 (FP64 or element 0): the weight-1 bit at the top of 55 bits.
  logic [54:0] sig0;
  logic        sticky0;
  logic [25:0] sig1;
  logic        sticky1;

  always_comb begin
    if (!r_split) begin
      sig0    = q_sel[FRAC64-:55];
      sticky0 = !rem_zero[0] || (|q_sel[FRAC64-55:0]);
    end else begin
      sig0    = {q_sel[FRAC32:0], 28'b0};
      sticky0 = !rem_zero[0];
    end
    sig1    = q_sel[HW+FRAC32-:26];
    sticky1 = !rem_zero[1] || q_sel[HW];
  end

  // The round cycle: the operation leaves R, or a flush finds it there. The
  // checks' operand registers load in it and compare in the next cycle (the
  // check cycle), so each iterated element is checked exactly once.
  logic          chk_en;
  logic   [63:0] rnd_res0;
  logic   [63:0] rnd_res1;
  flags_t        rnd_flags0;
  flags_t        rnd_flags1;
  logic   [ 1:0] rnd_err;
  logic   [ 1:0] inj_now;

  assign chk_en = r_v_q && (o_free || flush_i);

  ogv_fp_round #(
      .PREC   (53),
      .REG_CHK(1'b1)
  ) u_round0 (
      .clk         (clk),
      .chk_en_i    (chk_en),
      .fmt_i       (r_rec_q.fmt),
      .rm_i        (r_rec_q.rm),
      .sign_i      (r_rec_q.sign[0]),
      .exp_i       (r_rec_q.exp[0]),
      .sig_i       (sig0),
      .sticky_i    (sticky0),
      .spec_i      (r_rec_q.iter[0] ? SPEC_NONE : r_rec_q.spec[0]),
      .spec_sign_i (r_rec_q.spec_sign[0]),
      .spec_flags_i(r_rec_q.spec_flags[0]),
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
      .chk_en_i    (chk_en),
      .fmt_i       (r_split ? r_rec_q.fmt : FMT_FP32),
      .rm_i        (r_rec_q.rm),
      .sign_i      (r_rec_q.sign[1]),
      .exp_i       (r_rec_q.exp[1]),
      .sig_i       (sig1),
      .sticky_i    (sticky1),
      .spec_i      (r_rec_q.iter[1] ? SPEC_NONE : r_rec_q.spec[1]),
      .spec_sign_i (r_rec_q.spec_sign[1]),
      .spec_flags_i(r_rec_q.spec_flags[1]),
      .res_o       (rnd_res1),
      .flags_o     (rnd_flags1),
      .res_inj_i   (inj_now[1]),
      .res_err_o   (rnd_err[1])
  );

  // ---------------------------------------------------------------------------
  // O: result registers; an inactive element gives zero result and flags
  // ---------------------------------------------------------------------------
  logic   [     63:0] res_q;
  flags_t [      1:0] flags_q;
  logic   [TAG_W-1:0] o_tag_q;

  always_ff @(posedge clk) begin
    if (r_to_o) begin
      o_tag_q <= r_tag_q;
      if (!r_split) begin
        res_q      <= r_rec_q.act[0] ? rnd_res0 : '0;
        flags_q[0] <= r_rec_q.act[0] ? rnd_flags0 : '0;
        flags_q[1] <= '0;
      end else begin
        res_q[31:0]  <= r_rec_q.act[0] ? rnd_res0[31:0] : '0;
        res_q[63:32] <= r_rec_q.act[1] ? rnd_res1[31:0] : '0;
        flags_q[0]   <= r_rec_q.act[0] ? rnd_flags0 : '0;
        flags_q[1]   <= r_rec_q.act[1] ? rnd_flags1 : '0;
      end
    end
  end

  assign res_o   = res_q;
  assign flags_o = flags_q;
  assign tag_o   = o_tag_q;

  // ---------------------------------------------------------------------------
  // Residue checks of every iterated element in its check cycle: the
  // recurrence check (its residue trees read the round stage's registers in
  // the round cycle and are registered there) and the rounder's registered
  // check. An armed injection is consumed by the next check of its half and
  // flips one residue bit of both checks of that half (one error pulse).
  // ---------------------------------------------------------------------------
  logic [      1:0] chk_err;
  logic [      1:0] inj_armed_q;
  logic [      1:0] checked_q;
  logic [      1:0] res_err_q;
  logic [TAG_W-1:0] chk_tag_q;
  logic [TAG_W-1:0] err_tag_q;

  assign inj_now = inj_armed_q | res_inj_i;

  ogv_div_res_chk u_res_chk (
      .clk   (clk),
      .en_i  (chk_en),
      .fmt_i (r_rec_q.fmt),
      .sqrt_i(r_rec_q.sqrt),
      .odd_i (r_rec_q.odd),
      .q_i   (r_q_q),
      .d_i   (r_d_q),
      .rem_i (rem_q),
      .xres_i(r_rec_q.xres),
      .inj_i (inj_now),
      .err_o (chk_err)
  );

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      checked_q   <= '0;
      inj_armed_q <= '0;
      res_err_q   <= '0;
    end else begin
      checked_q   <= chk_en ? r_rec_q.iter : 2'b00;
      inj_armed_q <= inj_now & ~checked_q;
      res_err_q   <= (chk_err | rnd_err) & checked_q;
    end
  end

  // Tag of the check: loaded in the round cycle, moved with the error bits.
  always_ff @(posedge clk) begin
    if (chk_en) chk_tag_q <= r_tag_q;
    if (checked_q != '0) err_tag_q <= chk_tag_q;
  end

  assign res_err_o = res_err_q;
  assign res_err_tag_o = err_tag_q;
  assign busy_o        = a_v_q || i_v_q || t_v_q || r_v_q || o_v_q || (checked_q != '0) ||
      (res_err_q != '0);

endmodule
