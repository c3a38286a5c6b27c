// ogv_fma_seq: FMA sequencer of one pipe.
// Function : steps the beats of the head instruction of the pipe's queue and
//            launches one step per cycle when the bank phase allows it, its
//            operands will be present (written, or on a forwarding bus in its
//            operand cycle; for a 16-bit first pass also the half result of a
//            16-bit first pass of this pipe), its write keeps write-after-write and
//            write-after-read order, the pipe's writes stay in order and the
//            writeback network does not hold the bank it writes (bounded wait
//            of the arbitrated writers).
//            32/64-bit: step j is beat j. 16-bit: each beat runs a first pass
//            (operands read) and, exactly two cycles later, a second pass from
//            the pipe's hold that writes the beat. Widening: steps go by source
//            beat i, first the destination beat in the source's bank (2i for
//            even i, 2i+1 for odd i, reading the source), then the other one
//            (sources from the hold); a missing last beat is a step without
//            write. VL = 0 is one step without reads or write. A lane-compare
//            instruction (u.lc) runs every step as two passes like a 16-bit
//            beat, four for FP16/BF16, each two cycles after the one before
//            (no half results). A reduction (VL > 0) runs the step program of
//            ogv_fma_red_seq through the same launch checks. Reports the
//            counted reads of every launch to the scoreboard.
// Latency  : a queued instruction can launch the cycle after it is pushed.
// Handshake: pop_o removes the head when its last step launches; flush_i
//            drops the instruction in progress at once; flush_gate_i (the same
//            flush, a copy with few loads) withdraws the step offered to the
//            pipe in the flush cycle; wr_hold_i (bank hold of the writeback
//            network) stops new writing steps into that bank, not a due
//            second pass.
module ogv_fma_seq #(
    parameter  ogv_pkg::cfg_t CFG   = ogv_pkg::CFG_EDGE,
    parameter  int unsigned   PIPE  = 0,
    localparam int unsigned   NS    = ogv_pkg::nslot(CFG),
    localparam int unsigned   NG    = ogv_pkg::NGEN,
    localparam int unsigned   NFMA  = CFG.nfma,
    localparam int unsigned   NST   = ogv_issue_pkg::FMA_NST,
    localparam int unsigned   NRD   = ogv_issue_pkg::NRD,
    localparam int unsigned   DW    = ogv_issue_pkg::DIST_W,
    localparam int unsigned   CNT_W = $clog2(3 * CFG.cq_depth + 1)
) (
    // clock and reset
    input logic clk,
    input logic rst_ni,
    // control
    input logic flush_i,  // clears the sequencer state
    input logic flush_gate_i,  // gates the launch outputs (equal to flush_i)
    input logic phase_i,
    input logic [1:0] wr_hold_i,  // per bank
    // head of the pipe's instruction queue
    input logic head_valid_i,
    input ogv_issue_pkg::fma_uop_t head_i,
    output logic pop_o,
    // scoreboard state
    input logic [NS-1:0][NG-1:0] written_i,
    input logic [NS-1:0][NG-1:0][CNT_W-1:0] rdcnt_i,
    input logic [NS-1:0][NG-1:0] prev_wr_i,
    // in-flight stage records of every pipe
    input logic [NFMA-1:0][NST-1:0] flt_wr_i,
    input ogv_pkg::slot_t [NFMA-1:0][NST-1:0] flt_slot_i,
    input logic [NFMA-1:0][NST-1:0] flt_par_i,
    input logic [NFMA-1:0][NST-1:0][DW-1:0] flt_dist_i,
    input logic [NFMA-1:0][NST-1:0] flt_early_i,
    input logic [NST-1:0] flt_half_i,  // own pipe
    // misc pipe: result beat pending now, on its bus in the next cycle
    input logic xp_valid_i,
    input ogv_pkg::slot_t xp_slot_i,
    input ogv_pkg::gen_t xp_par_i,  // two-bit generation
    // step launch to the pipe
    ogv_fma_beat_if.seq beat,
    // counted reads of the offered step and its launch (to the scoreboard)
    output logic [NRD-1:0] dec_en_o,
    output logic launch_o,
    output ogv_pkg::slot_t [NRD-1:0] dec_slot_o,
    output ogv_pkg::gen_t [NRD-1:0] dec_par_o,
    // a writing step passed its checks (the scoreboard's pending writer)
    output logic wl_valid_o,
    output ogv_pkg::slot_t wl_slot_o,
    output ogv_pkg::gen_t wl_gen_o
);

  import ogv_pkg::*;
  import ogv_issue_pkg::*;

  localparam int unsigned NL = CFG.nlanes;
  localparam int unsigned BPR = ogv_pkg::bpr(CFG);
  localparam int unsigned NU = 4 * NL;  // 16-bit units per beat
  localparam int unsigned LOG_NL = $clog2(NL);
  localparam int unsigned PIDX_W = $clog2(MAX_GRP_BEATS);  // beat index within a group

  if (PIPE >= NFMA) begin : g_chk
    $fatal(1, "ogv_fma_seq: PIPE out of range");
  end

  fma_uop_t                  u;
  logic     [    STEP_W-1:0] step_q;
  logic     [           5:0] passb_due_q;  // [i]: a later pass is due in i cycles
  logic     [           2:0] np;  // passes per step
  logic                      two_pass;
  logic     [    STEP_W-1:0] nsteps;
  logic     [    STEP_W-1:0] src_i;  // source beat of the step
  logic     [    STEP_W-1:0] dst_j;  // destination beat of the step
  logic                      src_read;
  logic                      has_src;
  logic                      has_dst;
  logic                      last;
  slot_t    [       NRD-1:0] slot;
  gen_t     [       NRD-1:0] par;
  logic     [       NRD-1:0] rd_en;
  logic     [       NRD-1:0] cnt_en;  // counted reads (the scoreboard's pending readers)
  gen_t                      par_old;  // generation of vd before this instruction
  logic     [        NU-1:0] act16;
  logic     [ELEM_IDX_W-1:0] elem_base;
  logic     [           1:0] dst_shift;  // log2(destination width / 16)
  logic     [        DW-1:0] wlat;
  logic                      phase_good;
  logic                      order_good;
  logic                      raw_good;
  logic                      waw_good;
  logic                      war_good;
  logic                      hold_good;
  logic                      launch_ok;  // every launch check passes (no flush term)
  logic                      launch;

  typedef ogv_fma_red_pkg::red_step_t red_t;

  // Reduction step program (ogv_fma_red_seq): while red_act its registered
  // step replaces the geometry below; the launch checks are the same.
  logic                      red_act;
  logic                      red_wait;
  logic                      red_ready;
  logic                      red_pfree;
  logic                      red_bank;
  slot_t   [        NRD-1:0] red_slot;
  gen_t    [        NRD-1:0] red_par;
  logic    [        NRD-1:0] red_rd_en;
  logic    [        NRD-1:0] red_cnt_en;
  logic                      red_has_dst;
  logic                      red_last;
  logic    [            2:0] red_np;
  logic                      red_lc;
  fp_fmt_e                   red_fmt;
  logic                      red_widen;
  logic    [CMD_FUNCT_W-1:0] red_funct;
  logic                      red_half;
  logic    [         NU-1:0] red_act16;
  red_t                      red_step;
  logic    [            5:0] nocnt_due_q;  // a due later pass is not counted in the pipe load
  logic                      red_ldec;
  logic                      red_debt;

  ogv_fma_red_seq #(
      .CFG(CFG)
  ) u_red (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .head_valid_i(head_valid_i),
      .head_i      (head_i),
      .lc_i        (head_i.lc),
      .launch_i    (launch),
      .active_o    (red_act),
      .wait_o      (red_wait),
      .ready_o     (red_ready),
      .pfree_o     (red_pfree),
      .bank_o      (red_bank),
      .slot_o      (red_slot),
      .par_o       (red_par),
      .rd_en_o     (red_rd_en),
      .cnt_en_o    (red_cnt_en),
      .has_dst_o   (red_has_dst),
      .last_o      (red_last),
      .np_o        (red_np),
      .lc_o        (red_lc),
      .fmt_o       (red_fmt),
      .widen_o     (red_widen),
      .funct_o     (red_funct),
      .half_o      (red_half),
      .act16_o     (red_act16),
      .red_o       (red_step),
      .ldec_i      (red_ldec),
      .debt_o      (red_debt)
  );

  // The reduction's queue cost is counted down one per cycle in which this
  // pipe counts no step (its own steps are not counted).
  assign red_ldec = red_debt && !(beat.valid && !beat.nocnt);

  assign u        = head_i;
  // 16-bit beats and the steps of a lane-compare diagnosed instruction run
  // two passes (a diagnosed 16-bit beat four); only a 16-bit first pass not
  // diagnosed takes half results.
  assign np       = red_act ? red_np : npass(u.fmt, u.widen, u.lc);
  assign two_pass = (np != 3'd1);

  // ---------------------------------------------------------------------------
  // Step geometry
  // ---------------------------------------------------------------------------
  always_comb begin
    if (u.widen) begin
      nsteps   = STEP_W'({u.src_beats, 1'b0});
      src_i    = {1'b0, step_q[STEP_W-1:1]};
      dst_j    = {step_q[STEP_W-1:1], step_q[0] ^ step_q[1]};
      src_read = !step_q[0];
    end else begin
      nsteps   = STEP_W'(u.dst_beats);
      src_i    = step_q;
      dst_j    = step_q;
      src_read = 1'b1;
    end
    if (nsteps == '0) nsteps = STEP_W'(1);
  end

  assign has_src = src_read && (src_i < STEP_W'(u.src_beats));
  assign has_dst = red_act ? red_has_dst : (dst_j < STEP_W'(u.dst_beats));
  assign last    = red_act ? red_last : (step_q == nsteps - 1'b1);

  always_comb begin
    slot[RD_VS1] = slot_t'(u.vs1 * BPR) + slot_t'(src_i);
    slot[RD_VS2] = slot_t'(u.vs2 * BPR) + slot_t'(src_i);
    slot[RD_VD]  = slot_t'(u.vd * BPR) + slot_t'(dst_j);
    par[RD_VS1]  = u.par_vs1[src_i[PIDX_W-1:0]];
    par[RD_VS2]  = u.par_vs2[src_i[PIDX_W-1:0]];
    par[RD_VD]   = u.par_vd[dst_j[PIDX_W-1:0]];
    if (red_act) begin
      slot = red_slot;
      par  = red_par;
    end
    par_old = par[RD_VD];
  end

  // Active 16-bit units of the destination beat: element e of the beat is
  // active when elem_base + e < VL.
  always_comb begin
    if (u.fmt == FMT_FP64) dst_shift = 2'd2;
    else if (u.fmt == FMT_FP32 || u.widen) dst_shift = 2'd1;
    else dst_shift = 2'd0;
  end

  always_comb begin
    logic [VL_W+STEP_W-1:0] base;
    logic [VL_W+STEP_W-1:0] idx;
    base      = (VL_W + STEP_W)'(dst_j) << (LOG_NL + 2 - 32'(dst_shift));
    elem_base = ELEM_IDX_W'(base);
    for (int n = 0; n < NU; n++) begin
      idx      = base + ((VL_W + STEP_W)'(n) >> dst_shift);
      act16[n] = has_dst && (idx < (VL_W + STEP_W)'(u.vl));
    end
  end

  // Reads: sources on a reading step; the old destination for an accumulate
  // form or for a partial beat (tail merge).
  always_comb begin
    rd_en[RD_VS1] = has_src && u.rd_vs1;
    rd_en[RD_VS2] = has_src && u.rd_vs2;
    rd_en[RD_VD]  = has_dst && (u.rd_vd || !(&act16));
    cnt_en        = rd_en;
    cnt_en[RD_VD] = has_dst && u.rd_vd;
    if (red_act) begin
      rd_en  = red_rd_en;
      cnt_en = red_cnt_en;
    end
  end

  // ---------------------------------------------------------------------------
  // Launch checks
  // ---------------------------------------------------------------------------
  assign wlat = DW'(step_wlat(np));
  assign phase_good = red_act ? (red_pfree || phase_ok(
      red_bank, phase_i, PIPE[0], NFMA > 1
  )) : phase_ok(
      slot[RD_VD][0], phase_i, PIPE[0], NFMA > 1
  );

  // Writes of this pipe stay in launch order: nothing in flight writes later
  // than this step would.
  always_comb begin
    order_good = 1'b1;
    for (int c = 0; c < NST; c++) begin
      if (beat.flt_valid[c] && (beat.flt_dist[c] >= wlat)) order_good = 1'b0;
    end
  end

  // Read after write: written, or the producer's beat is on a bus in this
  // step's operand cycle (final bus: 1 cycle, early bus: 2 cycles, delayed
  // copy of the final bus: writing now; misc pipe bus: pending now). FMA
  // buses carry the generation's parity only; a bus copy is taken for
  // generation p only when every generation older than p is written
  // (prev_wr), so no writer of p - 2 (same parity) is still in flight, and a
  // writer of p + 2 cannot launch before this read (it waits for the writer of
  // p + 1, which waits for this read). The misc pipe shows the beat of its
  // write register with the whole two-bit generation: a later pass of a step
  // compares the buses again up to seven cycles after its launch, when the
  // misc pipe may already show p + 2 (p + 1 a load written early); its copy
  // is taken under the same prev_wr rule, so no FMA bus carries p - 2 in the
  // operand cycle.
  function automatic logic fwd_hit(slot_t s, logic p);
    logic hit;
    hit = 1'b0;
    for (int q = 0; q < NFMA; q++) begin
      for (int c = 0; c < NST; c++) begin
        if (flt_wr_i[q][c] && (flt_slot_i[q][c] == s) && (flt_par_i[q][c] == p)) begin
          if (flt_dist_i[q][c] <= DW'(1)) hit = 1'b1;
          if ((flt_dist_i[q][c] == DW'(2)) && flt_early_i[q][c]) hit = 1'b1;
        end
      end
    end
    return hit;
  endfunction

  // A 16-bit first pass may also take the half result of a 16-bit first pass
  // of this pipe at its C7 or C8 (distance 3 or 4 at launch); the pipe's
  // second pass then finds the whole beat on a bus (see ogv_fma_pipe).
  function automatic logic half_hit(slot_t s, logic p);
    logic hit;
    hit = 1'b0;
    for (int c = 0; c < NST; c++) begin
      if (flt_wr_i[PIPE][c] && flt_half_i[c] && (flt_slot_i[PIPE][c] == s) &&
          (flt_par_i[PIPE][c] == p) && (flt_dist_i[PIPE][c] inside {DW'(3), DW'(4)})) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  always_comb begin
    raw_good = 1'b1;
    for (int k = 0; k < NRD; k++) begin
      logic present;
      logic on_bus;
      on_bus = fwd_hit(slot[k], par[k][0]) ||
          ((red_act ? (two_pass && !red_lc) : (is_two_pass(u.fmt, u.widen) && !u.lc)) && half_hit(
           slot[k], par[k][0])) || (xp_valid_i && (xp_slot_i == slot[k]) && (xp_par_i == par[k]));
      present = written_i[slot[k]][par[k]] || (prev_wr_i[slot[k]][par[k]] && on_bus);
      if (rd_en[k] && !present) raw_good = 1'b0;
    end
  end

  // Write after write: the old generation is written, or its FMA writer is in
  // flight and writes before this step would; every generation older than
  // the old one must then be written (prev_wr: the in-flight record is then
  // the old generation's, and at most two writers of a slot, of different
  // parity, are ever in flight).
  always_comb begin
    logic older_in_flight;
    older_in_flight = 1'b0;
    for (int q = 0; q < NFMA; q++) begin
      for (int c = 0; c < NST; c++) begin
        if (flt_wr_i[q][c] && (flt_slot_i[q][c] == slot[RD_VD]) &&
            (flt_par_i[q][c] == par_old[0]) && (flt_dist_i[q][c] < wlat)) begin
          older_in_flight = 1'b1;
        end
      end
    end
    waw_good = !has_dst || written_i[slot[RD_VD]][par_old] ||
        (prev_wr_i[slot[RD_VD]][par_old] && older_in_flight);
  end

  // Write after read: the only pending readers of the old generation are this
  // step's own counted reads of the destination slot.
  always_comb begin
    logic [CNT_W-1:0] own;
    own = '0;
    for (int k = 0; k < NRD; k++) begin
      if (cnt_en[k] && (slot[k] == slot[RD_VD]) && (par[k] == par_old)) begin
        own = own + 1'b1;
      end
    end
    war_good = !has_dst || (rdcnt_i[slot[RD_VD]][par_old] == own);
  end

  // Bounded wait of the arbitrated writers: no writing step (a 16-bit first
  // pass included, its second pass writes) starts into a bank the writeback
  // network holds. A forced second pass still runs.
  assign hold_good = !has_dst || !wr_hold_i[slot[RD_VD][0]];

  // The flush reaches the launch twice: the state below takes launch, with
  // the flush that clears it; the step offered to the pipe and the VRF reads
  // take launch_ok with the output copy of the flush, so that no output
  // depends on the clearing flush net and its fan-out (issue chapter, Timing
  // budget).
  assign launch_ok = head_valid_i && !passb_due_q[0] && phase_good && order_good && raw_good &&
      waw_good && war_good && hold_good && !red_wait && (!red_act || red_ready);
  assign launch = launch_ok && !flush_i;

  always_comb begin
    for (int k = 0; k < NRD; k++) begin
      dec_slot_o[k] = slot[k];
      dec_par_o[k]  = par[k];
    end
    dec_en_o = cnt_en;
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      step_q      <= '0;
      passb_due_q <= '0;
      nocnt_due_q <= '0;
    end else begin
      nocnt_due_q <= {1'b0, nocnt_due_q[5:1]} | ({6{launch && red_act}} &
          {np == 3'd4, 1'b0, np == 3'd4, 1'b0, two_pass, 1'b0});
      // Later passes due PASS_GAP, 2 PASS_GAP, ... cycles after the launch.
      passb_due_q <= {1'b0, passb_due_q[5:1]} |
          {launch && (np == 3'd4), 1'b0, launch && (np == 3'd4), 1'b0, launch && two_pass, 1'b0};
      if (launch) step_q <= last ? '0 : step_q + 1'b1;
    end
  end

  assign pop_o      = launch && last;
  assign launch_o   = launch;
  assign wl_valid_o = launch && has_dst;
  assign wl_slot_o  = slot[RD_VD];
  assign wl_gen_o   = par_old + 1'b1;

  // ---------------------------------------------------------------------------
  // Step payload (a second pass takes everything but its kind from the hold)
  // ---------------------------------------------------------------------------
  always_comb begin
    beat.valid     = (launch_ok || passb_due_q[0]) && !flush_gate_i;
    beat.phase     = phase_i;
    beat.pass_a    = launch_ok && two_pass && !flush_gate_i;
    beat.pass_b    = passb_due_q[0];
    beat.lc        = u.lc;
    beat.rd_en     = (launch_ok && !flush_gate_i) ? rd_en : '0;
    beat.rd_slot   = slot;
    beat.rd_par    = par;
    beat.src_hold  = u.widen && !src_read;
    beat.half      = dst_j[0];
    beat.wr        = has_dst;
    beat.wr_slot   = slot[RD_VD];
    beat.wr_par    = !par_old[0];
    beat.tag       = u.tag;
    beat.last      = last;
    beat.funct     = u.funct;
    beat.fmt       = u.fmt;
    beat.widen     = u.widen;
    beat.vscalar   = u.vscalar;
    beat.f8a       = u.f8a;
    beat.f8b       = u.f8b;
    beat.rm        = u.rm;
    beat.trap_en   = u.trap_en;
    beat.scalar    = u.scalar;
    beat.act16     = act16;
    beat.elem_base = elem_base;
    beat.red       = '0;
    beat.nocnt     = launch_ok ? red_act : nocnt_due_q[0];
    beat.ldec      = red_ldec;
    if (red_act) begin
      beat.lc        = red_lc;
      beat.src_hold  = 1'b0;
      beat.half      = red_half;
      beat.funct     = red_funct;
      beat.fmt       = red_fmt;
      beat.widen     = red_widen;
      beat.vscalar   = 1'b0;
      beat.act16     = red_act16;
      beat.elem_base = '0;
      beat.red       = red_step;
    end
  end

endmodule
