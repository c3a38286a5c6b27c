// ogv_misc: misc and convert pipe (MISC class of the programming model).
// Function : own instruction queue; read sequencer (ogv_misc_seq) on the VRF
//            shared read port (registered request, decided a cycle ahead;
//            read events registered) with RAW on the written flags; operand
//            registers; short operations in NLANES ogv_misc_lane, conversions
//            in NLANES ogv_misc_cvt behind a fixed spread network; gather with
//            the tail merge; flags and lowest trapping element; result queue;
//            write register of generation par_vd[j] + 1, entered after WAW/WAR
//            (checked on the entering beat), held until granted; completion
//            report (MVFS result). The write register's beat is shown pending
//            and forwarded a cycle later. Converter residue reports, injection.
// Latency  : from the grant of a pass's last read: short operations write in
//            cycle SHORT_LAT = 3, converts in CVT_WR_LAT = 6 (empty result
//            queue, checks passed at the gather stage, immediate grant);
//            completion the cycle after the last write's grant.
// Handshake: uop_i valid/ready (ready = queue not full); rd req/gnt (from
//            registers, held); wr req/gnt (from the write register, held; an
//            arbitrated writer, granted after at most WB_WAIT_BOUND refused
//            cycles); cpl valid; ctl.flush drops every instruction: a request
//            may be up in the flush cycle (never granted), none after it.
module ogv_misc #(
    parameter  ogv_pkg::cfg_t CFG  = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NCHK = CFG.nlanes * ogv_misc_pkg::CVT_NCHK
) (
    // clock and reset
    input  logic                    clk,
    input  logic                    rst_ni,
    // MISC uops from issue
           ogv_uop_if.dst           uop_i,
    // scoreboard view and read events
           ogv_sb_if.client         sb,
    // VRF shared read port client
           ogv_vrf_rd_if.client     rd,
    // writeback network writer (variable latency)
           ogv_vrf_wr_if.client     wr,
    // forwarding: result-queue head now (FMA RAW rule), its beat a cycle later
    output logic                    fwd_pend_o,
    output ogv_pkg::slot_t          fwd_pend_slot_o,
    output ogv_pkg::gen_t           fwd_pend_par_o,
           ogv_fwd_if.src           fwd,
    // completion report
           ogv_cpl_if.unit          cpl,
    // commit broadcast (flush)
           ogv_ctl_if.unit          ctl,
    // converter residue checkers (index lane * CVT_NCHK + slot * CVT_NCHK_SLOT
    // + k) and the safety manager's injection request
           ogv_fault_if.src         res_fault      [NCHK],
    input  ogv_safety_pkg::inject_t inject_i,
    // clock gating: idle (registered busy term of the region)
    output logic                    idle_o
);

  import ogv_pkg::*;
  import ogv_misc_pkg::*;

  localparam int unsigned NL = CFG.nlanes;
  localparam int unsigned BW = ogv_pkg::beat_w(CFG);
  localparam int unsigned NS = ogv_pkg::nslot(CFG);
  localparam int unsigned NBY = BW / 8;  // bytes of a beat (tail merge granularity)
  localparam int unsigned UW = $bits(uop_t);
  localparam int unsigned RQ_CNT_W = $clog2(RQ_DEPTH + 1);
  localparam int unsigned FL_W = $clog2(RQ_DEPTH + CVT_LAT + 4);
  localparam logic [1:0] MISC_PIPE = 2'd3;  // fault-report pipe index of divide/convert

  if (!ogv_pkg::cfg_legal(CFG) || NL > MAX_LANES || CFG.uq_depth < 1) begin : g_chk
    $fatal(1, "ogv_misc: illegal configuration");
  end

  // Result-queue entry: one destination beat, or a completion without write.
  typedef struct packed {
    logic                  write;
    logic                  cpl;     // completes the uop
    slot_t                 slot;
    gen_t                  par;     // generation written (p + 1)
    tag_t                  tag;
    flags_t                flags;
    logic                  trap;
    logic                  mcheck;
    logic                  res;     // machine check by a residue mismatch
    logic [ELEM_IDX_W-1:0] elem;
    logic [BW-1:0]         data;    // beat, or the MVFS result in [63:0]
  } rq_t;
  localparam int unsigned RQW = $bits(rq_t);

  logic flush;
  assign flush = ctl.flush;

  // ---------------------------------------------------------------------------
  // Instruction queue
  // ---------------------------------------------------------------------------
  logic          q_full;
  logic          q_empty;
  logic          q_pop;
  logic [UW-1:0] q_rdata;

  ogv_fifo #(
      .WIDTH(UW),
      .DEPTH(CFG.uq_depth)
  ) u_queue (
      .clk    (clk),
      .rst_ni (rst_ni),
      .flush_i(flush),
      .push_i (uop_i.valid && !q_full),
      .wdata_i(uop_i.uop),
      .full_o (q_full),
      .pop_i  (q_pop),
      .rdata_o(q_rdata),
      .empty_o(q_empty),
      .count_o()
  );

  assign uop_i.ready = !q_full;

  // ---------------------------------------------------------------------------
  // Read sequencer
  // ---------------------------------------------------------------------------
  logic                 credit_ok;
  logic                 cvt_idle;
  logic                 old_free;
  logic                 s_decide;
  logic                 s_dec_rsv;
  logic                 s_dec_cvt;
  logic                 s_dec_old;
  logic                 s_fire;
  step_e                s_kind;
  logic                 s_launch;
  pass_t                s_pass;
  logic                 s_usc;
  logic  [        63:0] s_scalar;
  logic  [    FL_W-1:0] inflight_q;
  logic  [    FL_W-1:0] cvt_busy_q;
  logic                 old_busy_q;
  logic  [RQ_CNT_W-1:0] rq_count;

  ogv_misc_seq #(
      .CFG(CFG)
  ) u_seq (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .head_valid_i(!q_empty),
      .head_i      (uop_t'(q_rdata)),
      .pop_o       (q_pop),
      .written_i   (sb.written),
      .credit_ok_i (credit_ok),
      .cvt_idle_i  (cvt_idle),
      .old_free_i  (old_free),
      .rd_req_o    (rd.req),
      .rd_slot_o   (rd.slot),
      .rd_tag_o    (rd.tag),
      .rd_orphan_o (rd.orphan),
      .rd_gnt_i    (rd.gnt),
      .evt_valid_o (sb.evt_valid),
      .evt_slot_o  (sb.evt_slot),
      .evt_par_o   (sb.evt_par),
      .decide_o    (s_decide),
      .dec_rsv_o   (s_dec_rsv),
      .dec_cvt_o   (s_dec_cvt),
      .dec_old_o   (s_dec_old),
      .fire_o      (s_fire),
      .kind_o      (s_kind),
      .launch_o    (s_launch),
      .pass_o      (s_pass),
      .use_scalar_o(s_usc),
      .scalar_o    (s_scalar)
  );

  assign credit_ok = (FL_W'(rq_count) + inflight_q) < FL_W'(RQ_DEPTH);
  assign cvt_idle  = (cvt_busy_q == '0);
  assign old_free  = !old_busy_q;

  // ---------------------------------------------------------------------------
  // Stage 1: read data into the operand registers
  // ---------------------------------------------------------------------------
  logic           st1_v_q;
  step_e          st1_kind_q;
  logic           st1_launch_q;
  pass_t          st1_pass_q;
  logic           st1_usc_q;
  logic  [  63:0] st1_scalar_q;
  logic  [BW-1:0] opa_q;
  logic  [BW-1:0] opb_q;
  logic  [BW-1:0] old_q;
  logic           ue_a_q;
  logic           ue_old_q;  // the merge read is uncorrectable in a lane word it merges
  logic           rd_ue;
  logic  [NL-1:0] old_lane;  // lane words of the merge beat that keep old bytes

  always_ff @(posedge clk) begin
    if (!rst_ni || flush) st1_v_q <= 1'b0;
    else st1_v_q <= s_fire;
  end

  always_ff @(posedge clk) begin
    if (s_fire) begin
      st1_kind_q   <= s_kind;
      st1_launch_q <= s_launch;
      st1_pass_q   <= s_pass;
      st1_usc_q    <= s_usc;
      st1_scalar_q <= s_scalar;
    end
  end

  assign rd_ue = |rd.ue;

  // A lane word merges old bytes when some byte of it is at or above VL: a
  // whole lane word past VL or a partly active one.
  always_comb begin
    for (int l = 0; l < NL; l++) old_lane[l] = !(&st1_pass_q.keep[8*l+:8]);
  end

  always_ff @(posedge clk) begin
    if (st1_v_q && st1_kind_q == STEP_A) opa_q <= rd.rdata;
    else if (st1_v_q && st1_launch_q && st1_usc_q) opa_q <= {NL{st1_scalar_q}};
    if (st1_v_q && st1_kind_q == STEP_B) opb_q <= rd.rdata;
    if (st1_v_q && st1_kind_q == STEP_OLD) old_q <= rd.rdata;
    if (st1_v_q && st1_kind_q == STEP_A) ue_a_q <= rd_ue;
    if (st1_v_q && st1_kind_q == STEP_OLD) ue_old_q <= (rd.ue & old_lane) != '0;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: pass launch (short operation, or converter input)
  // ---------------------------------------------------------------------------
  logic  st2_v_q;
  pass_t st2_pass_q;
  pass_t st2_pass_d;

  // An uncorrectable old value is the instruction's machine check like an
  // uncorrectable operand: the merge would hide it under new check bits.
  // Every pass of the merged beat carries it (the beat's merge read came
  // first and is held until the beat leaves the gather stage).
  always_comb begin
    st2_pass_d = st1_pass_q;
    st2_pass_d.ue = ((st1_kind_q == STEP_B) && rd_ue) || (st1_pass_q.has_a && ue_a_q) ||
        (st1_pass_q.need_old && ue_old_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_ni || flush) st2_v_q <= 1'b0;
    else st2_v_q <= st1_v_q && st1_launch_q;
  end

  always_ff @(posedge clk) begin
    if (st1_v_q && st1_launch_q) st2_pass_q <= st2_pass_d;
  end

  // Short operations.
  logic   [NL-1:0][63:0] sres;
  flags_t [NL-1:0][ 3:0] sflags;

  for (genvar l = 0; l < NL; l++) begin : g_lane
    ogv_misc_lane u_lane (
        .fmt_i  (st2_pass_q.fmt),
        .funct_i(st2_pass_q.funct),
        .a_i    (opa_q[64*l+:64]),
        .b_i    (opb_q[64*l+:64]),
        .res_o  (sres[l]),
        .flags_o(sflags[l])
    );
  end

  // Spread network into the converters: fixed positions of the VS2 beat.
  logic   [NL-1:0][63:0] csrc;
  logic   [NL-1:0][63:0] cres;
  flags_t [NL-1:0][ 1:0] cflags;
  logic   [NL-1:0]       cvt_ovalid;
  logic   [NL-1:0][ 1:0] cres_err;
  logic                  cvt_in;
  logic                  src16;
  logic                  src8;

  assign cvt_in = st2_v_q && st2_pass_q.cvt;
  assign src8   = st2_pass_q.f8.en && (st2_pass_q.stype == TYP_FP64);
  assign src16  = (type_width(st2_pass_q.stype) == 16) && !src8;

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      logic [63:0] w;
      logic [31:0] p32;
      logic [15:0] p16;
      w   = opb_q[64*l+:64];
      p32 = '0;
      p16 = '0;
      for (int m = 0; m < 4; m++) begin
        if (32'(st2_pass_q.jm) == m && m < 2) p32 = opb_q[32*(m*NL+l)+:32];
        if (32'(st2_pass_q.jm) == m) p16 = opb_q[16*(m*NL+l)+:16];
      end
      if (st2_pass_q.h16 || (st2_pass_q.b8 && st2_pass_q.narrow)) begin
        csrc[l] = st2_pass_q.k[0] ? {16'b0, w[63:48], 16'b0, w[47:32]} :
            {16'b0, w[31:16], 16'b0, w[15:0]};
      end else if (src8 && st2_pass_q.rl == 2'd1) begin
        // FP8 to 16 bits: bytes 2k and 2k + 1 of the lane's 32-bit piece
        csrc[l] = st2_pass_q.k[0] ? {24'b0, p32[31:24], 24'b0, p32[23:16]} :
            {24'b0, p32[15:8], 24'b0, p32[7:0]};
      end else if (src8) begin
        csrc[l] = {24'b0, p16[15:8], 24'b0, p16[7:0]};
      end else if (st2_pass_q.widen && st2_pass_q.rl == 2'd1) begin
        csrc[l] = src16 ? {16'b0, p32[31:16], 16'b0, p32[15:0]} : {32'b0, p32};
      end else if (st2_pass_q.widen) begin
        csrc[l] = {48'b0, p16};
      end else begin
        csrc[l] = w;
      end
    end
  end

  // Converter residue checks: a residue injection for pipe 3, this lane and
  // a convert block arms the lane's core; every checker reports by itself
  // (registered in the core), whatever a flush does to the instruction.
  logic [NL-1:0][CVT_NCHK-1:0] cchk_err;

  for (genvar l = 0; l < NL; l++) begin : g_cvt_lane
    res_inj_t inj;

    assign inj.valid = inject_i.valid && (inject_i.target == ogv_safety_pkg::INJ_RESIDUE) &&
        (inject_i.pipe == MISC_PIPE) && (inject_i.lane == 3'(l)) &&
        (inject_i.block inside {BLK_CVT, BLK_CVT_NORM, BLK_CVT_INT});
    assign inj.block = inject_i.block;
    assign inj.sub = inject_i.sub;

    for (genvar c = 0; c < CVT_NCHK; c++) begin : g_rep
      assign res_fault[l*CVT_NCHK+c].valid      = cchk_err[l][c];
      assign res_fault[l*CVT_NCHK+c].info.src   = FSRC_RESIDUE;
      assign res_fault[l*CVT_NCHK+c].info.pipe  = MISC_PIPE;
      assign res_fault[l*CVT_NCHK+c].info.lane  = 3'(l);
      assign res_fault[l*CVT_NCHK+c].info.block = cvt_chk_block(c % CVT_NCHK_SLOT);
      assign res_fault[l*CVT_NCHK+c].info.sub   = (c >= CVT_NCHK_SLOT);
    end

    ogv_misc_cvt u_cvt (
        .clk        (clk),
        .rst_ni     (rst_ni),
        .in_valid_i (cvt_in),
        .stype_i    (st2_pass_q.stype),
        .dtype_i    (st2_pass_q.dtype),
        .rm_i       (st2_pass_q.rm),
        .f8_i       (st2_pass_q.f8),
        .act_i      (st2_pass_q.act[l][1:0]),
        .src_i      (csrc[l]),
        .out_valid_o(cvt_ovalid[l]),
        .res_o      (cres[l]),
        .flags_o    (cflags[l]),
        .inj_i      (inj),
        .res_err_o  (cres_err[l]),
        .chk_err_o  (cchk_err[l])
    );
  end

  // Pass records alongside the converter stages (flushed, unlike the core's
  // own valid bits, whose outputs after a flush are ignored).
  logic  [CVT_LAT-1:0] mv_q;
  pass_t [CVT_LAT-1:0] mp_q;

  always_ff @(posedge clk) begin
    if (!rst_ni || flush) mv_q <= '0;
    else mv_q <= {mv_q[CVT_LAT-2:0], cvt_in};
  end

  always_ff @(posedge clk) begin
    if (cvt_in) mp_q[0] <= st2_pass_q;
    for (int i = 1; i < CVT_LAT; i++) begin
      if (mv_q[i-1]) mp_q[i] <= mp_q[i-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Gather, tail merge, flags and trap element
  // ---------------------------------------------------------------------------
  logic           g_short;
  logic           g_cvt;
  logic           g_valid;
  pass_t          g_pass;
  logic  [BW-1:0] contrib;
  logic  [BW-1:0] cmask;
  logic  [BW-1:0] asm_q;
  logic  [BW-1:0] asm_d;
  logic  [BW-1:0] beat;

  assign g_short = st2_v_q && !st2_pass_q.cvt;
  assign g_cvt   = mv_q[CVT_LAT-1];
  assign g_valid = g_short || g_cvt;
  assign g_pass  = g_cvt ? mp_q[CVT_LAT-1] : st2_pass_q;

  logic [NL-1:0][31:0] pair16;  // the two 16-bit slots of a converter result
  logic [NL-1:0][15:0] pair8;  // the two FP8 slots of a converter result
  logic [NL-1:0][31:0] nar32;  // a lane's half-width piece when narrowing by 2
  logic [NL-1:0][15:0] nar16;  // a lane's quarter-width piece when narrowing by 4
  logic                dst8;

  assign dst8 = g_pass.f8.en && (g_pass.dtype == TYP_FP64);

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      pair16[l] = {cres[l][47:32], cres[l][15:0]};
      pair8[l]  = {cres[l][39:32], cres[l][7:0]};
      nar32[l]  = (type_width(g_pass.dtype) == 32) ? cres[l][31:0] : pair16[l];
      nar16[l]  = dst8 ? pair8[l] : cres[l][15:0];
    end
  end

  always_comb begin
    contrib = '0;
    cmask   = '0;
    if (g_short || !(g_pass.h16 || g_pass.b8 || g_pass.narrow)) begin
      for (int l = 0; l < NL; l++) contrib[64*l+:64] = g_short ? sres[l] : cres[l];
      cmask = '1;
    end else begin
      for (int l = 0; l < NL; l++) begin
        for (int m = 0; m < 4; m++) begin
          if (32'(g_pass.k) == m) begin
            if ((g_pass.h16 || (g_pass.b8 && g_pass.widen)) && m < 2) begin
              contrib[64*l+32*m+:32] = pair16[l];
              cmask[64*l+32*m+:32]   = '1;
            end else if (g_pass.b8 && g_pass.narrow) begin
              // 16 to 8 bits: source beat k / 2, elements 2 (k mod 2) and up
              contrib[(m>>1)*(BW/2)+32*l+16*(m&1)+:16] = pair8[l];
              cmask[(m>>1)*(BW/2)+32*l+16*(m&1)+:16]   = '1;
            end else if (g_pass.narrow && g_pass.rl == 2'd1 && m < 2) begin
              contrib[m*(BW/2)+32*l+:32] = nar32[l];
              cmask[m*(BW/2)+32*l+:32]   = '1;
            end else if (g_pass.narrow && g_pass.rl == 2'd2) begin
              contrib[m*(BW/4)+16*l+:16] = nar16[l];
              cmask[m*(BW/4)+16*l+:16]   = '1;
            end
          end
        end
      end
    end
  end

  assign asm_d = (asm_q & ~cmask) | contrib;

  always_comb begin
    for (int c = 0; c < NBY; c++) begin
      beat[8*c+:8] = g_pass.keep[c] ? asm_d[8*c+:8] : old_q[8*c+:8];
    end
  end

  always_ff @(posedge clk) begin
    if (g_valid) asm_q <= asm_d;
  end

  // Flags of the active elements, lowest trapping element of the pass.
  flags_t                  pass_flags;
  logic                    pass_trap;
  logic   [ELEM_IDX_W-1:0] pass_idx;

  always_comb begin
    pass_flags = '0;
    pass_trap  = 1'b0;
    pass_idx   = '0;
    for (int l = NL - 1; l >= 0; l--) begin
      for (int e = 3; e >= 0; e--) begin
        flags_t f;
        f = '0;
        if (g_short) f = sflags[l][e] & {NFLAGS{g_pass.act[l][e]}};
        else if (e < 2) f = cflags[l][e];
        pass_flags = pass_flags | f;
        if ((f & g_pass.trap_en) != '0) begin
          pass_trap = 1'b1;
          pass_idx  = g_pass.base + (ELEM_IDX_W'(l) << g_pass.stride_log) + ELEM_IDX_W'(e);
        end
      end
    end
  end

  // Residue mismatch of a converter pass: the cores give it with their
  // outputs, so it joins the pass's beat and its instruction's completion.
  logic pass_res;
  assign pass_res = g_cvt && (cres_err != '0);

  // Per-uop accumulation (passes leave the pipe in order).
  flags_t                  acc_flags_q;
  logic                    acc_trap_q;
  logic   [ELEM_IDX_W-1:0] acc_idx_q;
  logic                    acc_ue_q;
  logic                    acc_res_q;
  logic                    acc_res_d;
  flags_t                  acc_flags_d;
  logic                    acc_trap_d;
  logic   [ELEM_IDX_W-1:0] acc_idx_d;
  logic                    acc_ue_d;

  always_comb begin
    acc_flags_d = (g_pass.first ? '0 : acc_flags_q) | pass_flags;
    acc_ue_d    = (g_pass.first ? 1'b0 : acc_ue_q) | g_pass.ue;
    acc_res_d   = (g_pass.first ? 1'b0 : acc_res_q) | pass_res;
    acc_trap_d  = g_pass.first ? 1'b0 : acc_trap_q;
    acc_idx_d   = acc_idx_q;
    if (pass_trap && (!acc_trap_d || pass_idx < acc_idx_q)) acc_idx_d = pass_idx;
    acc_trap_d = acc_trap_d || pass_trap;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni || flush) begin
      acc_flags_q <= '0;
      acc_trap_q  <= 1'b0;
      acc_idx_q   <= '0;
      acc_ue_q    <= 1'b0;
      acc_res_q   <= 1'b0;
    end else if (g_valid) begin
      acc_flags_q <= acc_flags_d;
      acc_trap_q  <= acc_trap_d;
      acc_idx_q   <= acc_idx_d;
      acc_ue_q    <= acc_ue_d;
      acc_res_q   <= acc_res_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Result queue
  // ---------------------------------------------------------------------------
  logic           rq_push;
  logic           rq_pop;
  logic           rq_full;
  logic           rq_empty;
  rq_t            rq_in;
  logic [RQW-1:0] rq_rdata;
  rq_t            rq_head;
  logic [   63:0] mvfs_res;

  always_comb begin
    case (g_pass.sew)
      SEW_16:  mvfs_res = 64'(opb_q[15:0]);
      SEW_32:  mvfs_res = 64'(opb_q[31:0]);
      default: mvfs_res = opb_q[63:0];
    endcase
  end

  assign rq_push = g_valid && (g_pass.beat_done || g_pass.instr_done) && !flush;

  always_comb begin
    rq_in        = '0;
    rq_in.write  = g_pass.beat_done;
    rq_in.cpl    = g_pass.instr_done;
    rq_in.slot   = g_pass.slot;
    rq_in.par    = g_pass.par;
    rq_in.tag    = g_pass.tag;
    rq_in.mcheck = acc_ue_d || acc_res_d;
    rq_in.res    = acc_res_d && !acc_ue_d;
    rq_in.trap   = acc_trap_d && !rq_in.mcheck;
    // A machine check carries zero flags and element 0.
    rq_in.flags  = rq_in.mcheck ? '0 : acc_flags_d;
    rq_in.elem   = rq_in.trap ? acc_idx_d : '0;
    rq_in.data   = beat;
    if (!g_pass.beat_done) rq_in.data = g_pass.mvfs ? BW'(mvfs_res) : '0;
  end

  ogv_fifo #(
      .WIDTH(RQW),
      .DEPTH(RQ_DEPTH)
  ) u_rq (
      .clk    (clk),
      .rst_ni (rst_ni),
      .flush_i(flush),
      .push_i (rq_push),
      .wdata_i(rq_in),
      .full_o (rq_full),
      .pop_i  (rq_pop),
      .rdata_o(rq_rdata),
      .empty_o(rq_empty),
      .count_o(rq_count)
  );

  assign rq_head = rq_t'(rq_rdata);

  // ---------------------------------------------------------------------------
  // Write register (WAW and WAR checked a cycle ahead) and completion
  // ---------------------------------------------------------------------------
  // The beat completes generation p + 1 (par): generation p before this
  // instruction is written and has no pending reader, or this writer has
  // passed those checks. The check is made on the beat that enters the write
  // register, whose req, slot, generation, tag and data are flops; the
  // writeback network grants from them, and the grant only frees the register
  // (the next checked beat enters in that cycle) and pops the queue.
  //
  // A check passed in cycle E still holds at the write in E + 1 or later, for
  // as long as the beat waits in the register. The scoreboard keeps this
  // writer pending until its write (it is not a write-time writer of
  // iss_ld_i), so issue does not reuse generation p (a writer creating p + 4
  // waits for the pending bit of p + 1): written[p] stays set. Readers of p
  // are issued only while p is the slot's current generation, before this
  // writer issued: rdcnt[p] only drains, so rd_idle[p] stays set. wr_ok stays
  // set once set. A flush clears the register with the scoreboard. The tail
  // merge read of p, which comes before the check, always finds p.
  //
  // Candidate: the head of the result queue, or the beat of the gather stage
  // when the queue holds nothing older (look-ahead, so that a beat checked in
  // its gather cycle writes in the next, as a head beat did before). Such a
  // beat is also pushed into the queue, so that the queue's write enables do
  // not depend on the check or the grant, and is dropped from the queue in
  // the next cycle (dup_q; the queue then holds just that entry).
  localparam int unsigned SI_W = $clog2(NS);

  rq_t             wq_q;  // write register: beat, or completion carried with it
  logic            wq_v_q;  // write request (a checked beat is in the register)
  logic            dup_q;  // the queue's head entry is already in the write register
  logic            from_g;  // candidate from the gather stage
  rq_t             cand;
  logic            cand_v;
  logic            g_ok;
  logic            h_ok;
  logic            wr_free;
  logic            wq_enter;
  logic            nw_pop;  // a head entry without a write (completion only) leaves
  logic            fwd_ld_q;  // the write register was loaded in the cycle before
  logic [SI_W-1:0] g_si;
  logic [SI_W-1:0] h_si;
  gen_t            g_old;
  gen_t            h_old;

  // WAW/WAR check of a write of generation par of slot s (on the flops of the
  // issue unit's scoreboard view).
  assign g_si = g_pass.slot[SI_W-1:0];
  assign h_si = rq_head.slot[SI_W-1:0];
  assign g_old = g_pass.par - 1'b1;
  assign h_old = rq_head.par - 1'b1;
  assign g_ok = (sb.written[g_si][g_old] && sb.rd_idle[g_si][g_old]) || sb.wr_ok[g_si][g_pass.par];
  assign h_ok = (sb.written[h_si][h_old] && sb.rd_idle[h_si][h_old]) || sb.wr_ok[h_si][rq_head.par];

  assign from_g = rq_empty || dup_q;
  assign cand = from_g ? rq_in : rq_head;
  assign cand_v = from_g ? (rq_push && g_pass.beat_done && g_ok) :
      (!rq_empty && rq_head.write && h_ok);
  assign wr_free = !wq_v_q || wr.gnt;
  assign wq_enter = wr_free && cand_v && !flush;
  assign nw_pop = !rq_empty && !dup_q && !rq_head.write && !wq_v_q && !flush;
  assign rq_pop = (!rq_empty && dup_q && !flush) || (wq_enter && !from_g) || nw_pop;

  always_ff @(posedge clk) begin
    if (!rst_ni || flush) begin
      wq_v_q <= 1'b0;
      dup_q  <= 1'b0;
    end else begin
      if (wr_free) wq_v_q <= wq_enter;
      dup_q <= wq_enter && from_g;
    end
  end

  // Datapath: loaded whenever the register is free (its request decides).
  always_ff @(posedge clk) begin
    if (wr_free) wq_q <= cand;
  end

  assign wr.req     = wq_v_q;
  assign wr.slot    = wq_q.slot;
  assign wr.par     = wq_q.par[0];
  assign wr.tag     = wq_q.tag;
  assign wr.wdata   = wq_q.data;
  assign wr.lane_we = '1;

  // Forwarding: the beat in the write register is the final value of its
  // generation (whole merged lane words), granted or not. A reader that sees
  // it pending in cycle L takes it from the bus in L + 1. The two-bit
  // generation is shown: the generation two before it may still have readers
  // waiting. No flush gate: the FMA sequencers launch nothing in a flush cycle.
  logic           fwd_v_q;
  slot_t          fwd_slot_q;
  gen_t           fwd_par_q;
  logic  [BW-1:0] fwd_data_q;

  assign fwd_pend_o      = wq_v_q;
  assign fwd_pend_slot_o = wq_q.slot;
  assign fwd_pend_par_o  = wq_q.par;

  always_ff @(posedge clk) begin
    if (!rst_ni || flush) fwd_v_q <= 1'b0;
    else fwd_v_q <= wq_v_q;
  end

  // The bus copy follows the write register a cycle later: it loads in the
  // cycle after the register did (the register holds otherwise), so its
  // enable is not the request flop, which leaves the unit early.
  always_ff @(posedge clk) begin
    if (!rst_ni) fwd_ld_q <= 1'b1;
    else fwd_ld_q <= wr_free;
  end

  always_ff @(posedge clk) begin
    if (fwd_ld_q) begin
      fwd_slot_q <= wq_q.slot;
      fwd_par_q  <= wq_q.par;
      fwd_data_q <= wq_q.data;
    end
  end

  assign fwd.valid   = fwd_v_q && !flush;
  assign fwd.slot    = fwd_slot_q;
  assign fwd.par     = fwd_par_q;
  assign fwd.data    = fwd_data_q;
  assign fwd.lane_we = '1;

  // Completion: with the grant of the instruction's last write, or when an
  // entry without a write leaves the head (the write register is then empty,
  // so completions stay in order and one per cycle).
  logic cpl_v_q;
  cpl_t cpl_q;
  logic cpl_ld;
  cpl_t cpl_w;  // report of the write register's entry
  cpl_t cpl_h;  // report of the head entry

  assign cpl_ld = (wq_v_q && wr.gnt && wq_q.cpl) || (nw_pop && rq_head.cpl);

  function automatic cpl_t rq_report(logic write, tag_t tag, flags_t flags, logic trap,
                                     logic mcheck, logic res, logic [ELEM_IDX_W-1:0] elem,
                                     logic [63:0] result);
    cpl_t c;
    c        = '0;
    c.tag    = tag;
    c.flags  = flags;
    c.trap   = trap;
    c.mcheck = mcheck;
    c.cause  = res ? CAUSE_RESIDUE : (mcheck ? CAUSE_ECC_UE : (trap ? CAUSE_FP : CAUSE_NONE));
    c.elem   = elem;
    c.result = write ? '0 : result;  // MVFS: its element
    return c;
  endfunction

  assign cpl_w = rq_report(
      wq_q.write, wq_q.tag, wq_q.flags, wq_q.trap, wq_q.mcheck, wq_q.res, wq_q.elem, wq_q.data[63:0]
  );
  assign cpl_h = rq_report(
      rq_head.write,
      rq_head.tag,
      rq_head.flags,
      rq_head.trap,
      rq_head.mcheck,
      rq_head.res,
      rq_head.elem,
      rq_head.data[63:0]
  );

  always_ff @(posedge clk) begin
    if (!rst_ni || flush) cpl_v_q <= 1'b0;
    else cpl_v_q <= cpl_ld;
  end

  always_ff @(posedge clk) begin
    if (cpl_ld) cpl_q <= wq_v_q ? cpl_w : cpl_h;
  end

  assign cpl.valid = cpl_v_q && !flush;
  assign cpl.cpl   = cpl_q;

  // ---------------------------------------------------------------------------
  // Result-queue credit, converter occupancy, merge register: a step reserves
  // them when it is decided (a cycle before its read is granted), so that the
  // step decided in the next cycle sees the reservation.
  // ---------------------------------------------------------------------------
  logic rsv;  // a decided pass will push a result-queue entry
  assign rsv = s_decide && s_dec_rsv;

  always_ff @(posedge clk) begin
    if (!rst_ni || flush) begin
      inflight_q <= '0;
      cvt_busy_q <= '0;
      old_busy_q <= 1'b0;
    end else begin
      inflight_q <= inflight_q + FL_W'(rsv) - FL_W'(rq_push);
      cvt_busy_q <= cvt_busy_q + FL_W'(s_decide && s_dec_cvt) - FL_W'(g_cvt);
      if (s_decide && s_dec_old) old_busy_q <= 1'b1;
      else if (rq_push && g_pass.need_old && g_pass.beat_done) old_busy_q <= 1'b0;
    end
  end

  // Idle (clock gating, registered): queue empty, no read request or event,
  // no pass decided or in a stage, converters and result queue empty, no
  // write, forwarding pend or completion pending.
  logic idle_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= q_empty && !rd.req && !sb.evt_valid && !st1_v_q && !st2_v_q &&
          (inflight_q == '0) && (cvt_busy_q == '0) && !old_busy_q && (rq_count == '0) &&
          !wq_v_q && !cpl_v_q;
    end
  end

  assign idle_o = idle_q;

endmodule
