// ogv_divsqrt: divide and square-root unit (DIV class).
// Function : unit queue of DIV uops; the head instruction runs beat by beat:
//            source reads through the VRF's shared read port after the
//            scoreboard's RAW check (a read event per counted read), the
//            beat's elements in parallel over NLANES lane cores (FP16/BF16:
//            two passes), the write of destination beat j after the WAW/WAR
//            check at write time (merged with the old value when the beat is
//            partial), generation par_vd[j] + 1, through the writeback
//            arbitration; then one completion report (flags OR, lowest
//            element of an enabled flag with cause FP, residue mismatch or
//            uncorrectable operand as a machine check). Residue mismatches
//            are reported to the safety manager; residue injections from it
//            arm the chosen lane and half.
// Latency  : variable: per beat two or three shared-port reads, the lane
//            latency per pass (see ogv_div_lane), the write.
// Handshake: uop_i valid/ready (ready = queue not full); rd req and slot from
//            the request register (decided a cycle ahead), held until gnt
//            also across a flush (its grant then discarded), read events
//            registered; wr req (from the state register) held until gnt, up
//            in a flush cycle (never granted then); cpl valid only; ctl.flush
//            drops queue, instruction in flight and lane operations at once.
module ogv_divsqrt #(
    parameter ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE
) (
    // clock and reset
    input  logic                    clk,
    input  logic                    rst_ni,
    // unit queue input from issue
           ogv_uop_if.dst           uop_i,
    // scoreboard view and read events
           ogv_sb_if.client         sb,
    // shared VRF read port client
           ogv_vrf_rd_if.client     rd,
    // writeback network writer
           ogv_vrf_wr_if.client     wr,
    // completion report and commit broadcast
           ogv_cpl_if.unit          cpl,
           ogv_ctl_if.unit          ctl,
    // residue faults and injection
           ogv_fault_if.src         res_fault,
    input  ogv_safety_pkg::inject_t inj_i,
    // clock gating: idle (registered busy term of the region)
    output logic                    idle_o
);

  import ogv_pkg::*;

  localparam int unsigned NL = CFG.nlanes;
  localparam int unsigned BW = beat_w(CFG);
  localparam int unsigned BPR = bpr(CFG);
  localparam int unsigned NS = nslot(CFG);
  localparam int unsigned UW = $bits(uop_t);
  localparam int unsigned LANE_IDX_W = $clog2(MAX_LANES);
  localparam logic [1:0] DIV_PIPE = 2'd3;  // fault-report pipe index of divide/convert

  if (!cfg_legal(CFG) || NL > MAX_LANES || CFG.uq_depth < 1) begin : g_chk
    $fatal(1, "ogv_divsqrt: illegal configuration");
  end

  typedef enum logic [3:0] {
    S_IDLE   = 4'd0,   // no instruction
    S_RDA    = 4'd1,   // read source a (vs1) of beat j
    S_RDB    = 4'd2,   // read source b (vs2) of beat j
    S_RDW    = 4'd3,   // the last source read is presented until granted
    S_RDD    = 4'd12,  // the last source data arrives
    S_LAUNCH = 4'd4,   // start a pass on every lane
    S_WAIT   = 4'd5,   // collect the lanes' results
    S_SUM    = 4'd6,   // accumulate the pass's flags
    S_WCHK   = 4'd7,   // WAW/WAR check of destination beat j
    S_RDO    = 4'd8,   // the old destination read is presented until granted
    S_ROW    = 4'd9,   // old value arrives
    S_WR     = 4'd10,  // write request until granted
    S_CPL    = 4'd11   // completion report
  } seq_state_e;

  typedef enum logic [1:0] {
    TGT_NONE = 2'd0,
    TGT_A    = 2'd1,
    TGT_B    = 2'd2,
    TGT_OLD  = 2'd3
  } rd_tgt_e;

  // ---------------------------------------------------------------------------
  // Unit queue
  // ---------------------------------------------------------------------------
  logic          q_full;
  logic          q_empty;
  logic          q_pop;
  logic [UW-1:0] q_rdata;
  uop_t          hd;

  ogv_fifo #(
      .WIDTH(UW),
      .DEPTH(CFG.uq_depth)
  ) u_queue (
      .clk    (clk),
      .rst_ni (rst_ni),
      .flush_i(ctl.flush),
      .push_i (uop_i.valid && !q_full),
      .wdata_i(UW'(uop_i.uop)),
      .full_o (q_full),
      .pop_i  (q_pop),
      .rdata_o(q_rdata),
      .empty_o(q_empty),
      .count_o()
  );

  assign uop_i.ready = !q_full;
  assign hd          = uop_t'(q_rdata);

  // ---------------------------------------------------------------------------
  // Instruction decode of the head
  // ---------------------------------------------------------------------------
  seq_state_e                  st_q;
  seq_state_e                  st_d;
  logic       [GRP_BEAT_W-1:0] j_q;
  logic                        pass_q;
  logic                        is_sqrt;
  logic                        is_rdiv;
  logic                        two_pass;
  logic                        last_beat;
  slot_t                       slot_a;
  slot_t                       slot_b;
  slot_t                       slot_d;
  gen_t                        par_a;
  gen_t                        par_b;
  gen_t                        par_d;
  gen_t                        gen_w;  // generation this beat's write completes
  logic                        sb_ok;

  assign is_sqrt = (hd.funct == CMD_FUNCT_W'(DIV_SQRT));
  assign is_rdiv = (hd.funct == CMD_FUNCT_W'(DIV_RDIV));
  assign two_pass = (hd.fmt == FMT_FP16) || (hd.fmt == FMT_BF16);
  assign last_beat = (j_q == hd.dst_beats - GRP_BEAT_W'(1));
  assign slot_a = slot_t'(int'(hd.vs1) * BPR) + slot_t'(j_q);
  assign slot_b = slot_t'(int'(hd.vs2) * BPR) + slot_t'(j_q);
  assign slot_d = slot_t'(int'(hd.vd) * BPR) + slot_t'(j_q);
  assign par_a = hd.par_vs1[j_q[$clog2(MAX_GRP_BEATS)-1:0]];
  assign par_b = hd.par_vs2[j_q[$clog2(MAX_GRP_BEATS)-1:0]];
  assign par_d = hd.par_vd[j_q[$clog2(MAX_GRP_BEATS)-1:0]];
  assign gen_w = par_d + 1'b1;

  // WAW and WAR at write time, as the load path: generation p before this
  // instruction is written and has no pending reader, or this writer (of
  // generation p + 1) has passed those checks already (younger writers of the
  // slot may have issued since, and generation p may have been reused).
  assign sb_ok = (sb.written[slot_d[$clog2(
      NS
  )-1:0]][par_d] && sb.rd_idle[slot_d[$clog2(
      NS
  )-1:0]][par_d]) || sb.wr_ok[slot_d[$clog2(
      NS
  )-1:0]][gen_w];

  // ---------------------------------------------------------------------------
  // Element geometry of beat j, pass p
  // ---------------------------------------------------------------------------
  // Element of lane l, 16-bit chunk c (0..3) of the lane word.
  function automatic logic [ELEM_IDX_W-1:0] chunk_elem(fp_fmt_e f, logic [GRP_BEAT_W-1:0] j,
                                                       int unsigned l, int unsigned c);
    unique case (f)
      FMT_FP64: return ELEM_IDX_W'(int'(j) * NL + l);
      FMT_FP32: return ELEM_IDX_W'(int'(j) * 2 * NL + 2 * l + (c >> 1));
      default:  return ELEM_IDX_W'(int'(j) * 4 * NL + 4 * l + c);
    endcase
  endfunction

  // Element computed by half h of lane l in pass p.
  function automatic logic [ELEM_IDX_W-1:0] lane_elem(fp_fmt_e f, logic [GRP_BEAT_W-1:0] j,
                                                      int unsigned l, int unsigned h, logic p);
    return chunk_elem(f, j, l, 2 * h + ((f == FMT_FP16 || f == FMT_BF16) ? int'(p) : 0));
  endfunction

  logic [NL-1:0][3:0] chunk_act;  // 16-bit chunk holds an element below VL

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      for (int c = 0; c < 4; c++) begin
        chunk_act[l][c] = chunk_elem(hd.fmt, j_q, l, c) < ELEM_IDX_W'(hd.vl);
      end
    end
  end

  logic [NL-1:0] lane_we;
  logic          need_merge;

  always_comb begin
    need_merge = 1'b0;
    for (int l = 0; l < NL; l++) begin
      lane_we[l] = |chunk_act[l];
      if (lane_we[l] && !(&chunk_act[l])) need_merge = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Shared read port: sources a, b and the old destination value
  // ---------------------------------------------------------------------------
  logic    [BW-1:0] opa_q;
  logic    [BW-1:0] opb_q;
  logic    [BW-1:0] old_q;
  rd_tgt_e          rd_tgt;
  rd_tgt_e          rd_tgt_q;
  logic             rd_take;
  logic             ue_q;  // an operand or old value was uncorrectable

  // Request register: the shared-port request and slot come from it. A read
  // is decided a cycle ahead (rd_load) into an empty register or one whose
  // request is granted in this cycle, so that source b is requested in the
  // cycle after source a's grant when the port is free.
  logic             rd_want;  // the sequencer decides a read in this cycle
  slot_t            rd_slot;
  gen_t             rd_par;
  logic             rd_free;  // the request register can take a decision
  logic             rd_load;
  logic             rq_v_q;  // a request is presented
  rd_tgt_e          rq_tgt_q;
  slot_t            rq_slot_q;
  gen_t             rq_par_q;
  logic             rq_orphan_q;  // the presented request was withdrawn by a flush
  logic             evt_v_q;
  slot_t            evt_slot_q;
  gen_t             evt_par_q;

  // Source a of the next beat, decided in the write-grant cycle of beat j.
  localparam int unsigned JI = $clog2(MAX_GRP_BEATS);  // beat index in the generation lists

  slot_t          slot_a_nx;
  gen_t           par_a_nx;
  logic  [JI-1:0] j_nx;

  assign j_nx      = j_q[JI-1:0] + JI'(1);
  assign slot_a_nx = slot_a + slot_t'(1);
  assign par_a_nx  = hd.par_vs1[j_nx];

  // Reads are decided where the sequencer used to request them, a cycle
  // earlier: source a of beat 0 with the instruction's start (S_IDLE), source
  // a of beat j + 1 in the write-grant cycle of beat j (S_WR), source b in
  // S_RDB (or in S_RDA when a is not read), the old value with the passed
  // write check (S_WCHK). Each grant then comes in the cycle the earlier
  // sequence had its request in, so a beat takes as many cycles as before.
  always_comb begin
    rd_want = 1'b0;
    rd_slot = slot_b;
    rd_par  = par_b;
    rd_tgt  = TGT_B;
    unique case (st_q)
      S_IDLE: begin
        rd_want = !q_empty && (hd.dst_beats != '0) && hd.rd_vs1 &&
            sb.written[slot_a[$clog2(NS)-1:0]][par_a];
        rd_slot = slot_a;
        rd_par = par_a;
        rd_tgt = TGT_A;
      end
      S_RDA: begin
        if (hd.rd_vs1) begin
          rd_want = sb.written[slot_a[$clog2(NS)-1:0]][par_a];
          rd_slot = slot_a;
          rd_par  = par_a;
          rd_tgt  = TGT_A;
        end else begin
          rd_want = sb.written[slot_b[$clog2(NS)-1:0]][par_b];
        end
      end
      S_RDB:   rd_want = sb.written[slot_b[$clog2(NS)-1:0]][par_b];
      S_WCHK: begin
        rd_want = sb_ok && need_merge;
        rd_slot = slot_d;
        rd_par  = par_d;
        rd_tgt  = TGT_OLD;
      end
      S_WR: begin
        rd_want = wr.gnt && !last_beat && hd.rd_vs1 &&
            sb.written[slot_a_nx[$clog2(NS)-1:0]][par_a_nx];
        rd_slot = slot_a_nx;
        rd_par = par_a_nx;
        rd_tgt = TGT_A;
      end
      default: ;
    endcase
  end

  // VRF port rule: a presented request stays presented, with its slot, until
  // granted, also across a flush; the grant of an orphaned request (waiting
  // at a flush) is discarded, and no new request is decided before it.
  assign rd_free = !rq_v_q || rd.gnt;
  assign rd_load = rd_want && rd_free && !ctl.flush;
  assign rd.req  = rq_v_q;
  assign rd.slot = rq_slot_q;
  assign rd_take = rq_v_q && rd.gnt && !rq_orphan_q && !ctl.flush;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      rq_v_q      <= 1'b0;
      rq_orphan_q <= 1'b0;
    end else begin
      rq_v_q      <= rd_load || (rq_v_q && !rd.gnt);
      rq_orphan_q <= rq_v_q && !rd.gnt && (rq_orphan_q || ctl.flush);
    end
  end

  always_ff @(posedge clk) begin
    if (rd_load) begin
      rq_tgt_q  <= rd_tgt;
      rq_slot_q <= rd_slot;
      rq_par_q  <= rd_par;
    end
  end

  // Counted reads (sources a and b) report a read event from a register, the
  // cycle after their grant.
  always_ff @(posedge clk) begin
    if (!rst_ni) evt_v_q <= 1'b0;
    else evt_v_q <= rd_take && (rq_tgt_q != TGT_OLD);
  end

  always_ff @(posedge clk) begin
    if (rd_take) begin
      evt_slot_q <= rq_slot_q;
      evt_par_q  <= rq_par_q;
    end
  end

  assign sb.evt_valid = evt_v_q;
  assign sb.evt_slot  = evt_slot_q;
  assign sb.evt_par   = evt_par_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      rd_tgt_q <= TGT_NONE;
    end else begin
      rd_tgt_q <= rd_take ? rq_tgt_q : TGT_NONE;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_tgt_q == TGT_A) opa_q <= rd.rdata;
    if (rd_tgt_q == TGT_B) opb_q <= rd.rdata;
    if (rd_tgt_q == TGT_OLD) old_q <= rd.rdata;
  end

  // ---------------------------------------------------------------------------
  // Lane cores
  // ---------------------------------------------------------------------------
  logic   [NL-1:0]       ln_in_valid;
  logic   [NL-1:0]       ln_in_ready;
  logic   [NL-1:0]       ln_out_valid;
  logic   [NL-1:0][63:0] ln_res;
  flags_t [NL-1:0][ 1:0] ln_flags;
  logic   [NL-1:0][ 1:0] ln_res_err;
  logic   [NL-1:0][ 1:0] ln_res_inj;
  logic   [NL-1:0]       done_q;
  logic   [NL-1:0][63:0] res_q;
  flags_t [NL-1:0][ 1:0] fl_q;
  logic   [  63:0]       scalar_b;  // the scalar broadcast to every element

  always_comb begin
    unique case (hd.fmt)
      FMT_FP64: scalar_b = hd.scalar;
      FMT_FP32: scalar_b = {2{hd.scalar[31:0]}};
      default:  scalar_b = {4{hd.scalar[15:0]}};
    endcase
  end

  for (genvar l = 0; l < NL; l++) begin : g_lane
    logic [63:0] a_w;
    logic [63:0] b_w;
    logic [63:0] x_w;
    logic [63:0] y_w;
    logic [63:0] x_l;
    logic [63:0] y_l;
    logic [ 1:0] act;

    assign a_w = hd.vscalar ? scalar_b : opa_q[64*l+:64];
    assign b_w = opb_q[64*l+:64];
    assign x_w = is_rdiv ? a_w : b_w;
    assign y_w = is_rdiv ? b_w : a_w;

    // FP16/BF16: pass p takes the 16-bit element p of each 32-bit half.
    always_comb begin
      x_l = x_w;
      y_l = y_w;
      if (two_pass) begin
        for (int h = 0; h < 2; h++) begin
          x_l[32*h+:32] = {16'b0, x_w[32*h+16*int'(pass_q)+:16]};
          y_l[32*h+:32] = {16'b0, y_w[32*h+16*int'(pass_q)+:16]};
        end
      end
      for (int h = 0; h < 2; h++) begin
        act[h] = lane_elem(hd.fmt, j_q, l, h, pass_q) < ELEM_IDX_W'(hd.vl);
      end
      if (hd.fmt == FMT_FP64) act[1] = 1'b0;
    end

    assign ln_in_valid[l] = (st_q == S_LAUNCH) && (&ln_in_ready) && !ctl.flush;

    always_comb begin
      for (int h = 0; h < 2; h++) begin
        ln_res_inj[l][h] = inj_i.valid && (inj_i.target == ogv_safety_pkg::INJ_RESIDUE) &&
            (inj_i.pipe == DIV_PIPE) && (inj_i.block == BLK_DIV) &&
            (inj_i.lane == LANE_IDX_W'(l)) && (inj_i.sub == 1'(h));
      end
    end

    ogv_div_lane u_lane (
        .clk        (clk),
        .rst_ni     (rst_ni),
        .flush_i    (ctl.flush),
        .in_valid_i (ln_in_valid[l]),
        .in_ready_o (ln_in_ready[l]),
        .fmt_i      (hd.fmt),
        .sqrt_i     (is_sqrt),
        .rm_i       (hd.rm),
        .act_i      (act),
        .x_i        (x_l),
        .y_i        (y_l),
        .out_valid_o(ln_out_valid[l]),
        .out_ready_i(1'b1),
        .res_o      (ln_res[l]),
        .flags_o    (ln_flags[l]),
        .res_err_o  (ln_res_err[l]),
        .res_inj_i  (ln_res_inj[l])
    );

    // Results of the pass: FP16/BF16 pass p fills the 16-bit element p of
    // each half.
    always_ff @(posedge clk) begin
      if (ln_out_valid[l] && (st_q == S_WAIT)) begin
        fl_q[l] <= ln_flags[l];
        if (two_pass) begin
          for (int h = 0; h < 2; h++) begin
            res_q[l][32*h+16*int'(pass_q)+:16] <= ln_res[l][32*h+:16];
          end
        end else begin
          res_q[l] <= ln_res[l];
        end
      end
    end
  end

  // Lanes finished in the current pass.
  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else if (st_q == S_LAUNCH || ctl.flush) begin
      done_q <= '0;
    end else if (st_q == S_WAIT) begin
      done_q <= done_q | ln_out_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Flags, lowest trapping element, machine checks of the instruction
  // ---------------------------------------------------------------------------
  flags_t                  acc_flags_q;
  logic                    trap_q;
  logic   [ELEM_IDX_W-1:0] elem_q;
  logic                    res_mc_q;  // a residue mismatch in this instruction
  flags_t                  pass_flags;
  logic                    pass_trap;
  logic   [ELEM_IDX_W-1:0] pass_elem;

  // Elements of a pass in (lane, half) order have increasing indices.
  always_comb begin
    pass_flags = '0;
    pass_trap  = 1'b0;
    pass_elem  = '0;
    for (int l = 0; l < NL; l++) begin
      for (int h = 0; h < 2; h++) begin
        pass_flags = pass_flags | fl_q[l][h];
        if (!pass_trap && ((fl_q[l][h] & hd.trap_en) != '0)) begin
          pass_trap = 1'b1;
          pass_elem = lane_elem(hd.fmt, j_q, l, h, pass_q);
        end
      end
    end
  end

  logic start_instr;

  assign start_instr = (st_q == S_IDLE) && !q_empty;

  always_ff @(posedge clk) begin
    if (!rst_ni || ctl.flush || start_instr) begin
      acc_flags_q <= '0;
      trap_q      <= 1'b0;
      elem_q      <= '0;
      res_mc_q    <= 1'b0;
      ue_q        <= 1'b0;
    end else begin
      if (st_q == S_SUM) begin
        acc_flags_q <= acc_flags_q | pass_flags;
        if (pass_trap && (!trap_q || (pass_elem < elem_q))) begin
          trap_q <= 1'b1;
          elem_q <= pass_elem;
        end
      end
      if (|ln_res_err) res_mc_q <= 1'b1;
      if ((rd_tgt_q != TGT_NONE) && (|rd.ue)) ue_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  always_comb begin
    st_d = st_q;
    unique case (st_q)
      S_IDLE:   if (!q_empty) st_d = (hd.dst_beats == '0) ? S_CPL : (rd_load ? S_RDB : S_RDA);
      S_RDA:    if (rd_load) st_d = hd.rd_vs1 ? S_RDB : S_RDW;
      S_RDB:    if (rd_load) st_d = S_RDW;
      S_RDW:    if (rd_take) st_d = S_RDD;
      S_RDD:    st_d = S_LAUNCH;
      S_LAUNCH: if (&ln_in_ready) st_d = S_WAIT;
      S_WAIT:   if (&(done_q | ln_out_valid)) st_d = S_SUM;
      S_SUM:    st_d = (two_pass && !pass_q) ? S_LAUNCH : S_WCHK;
      S_WCHK: begin
        if (sb_ok && !need_merge) st_d = S_WR;
        else if (rd_load) st_d = S_RDO;
      end
      S_RDO:    if (rd_take) st_d = S_ROW;
      S_ROW:    st_d = S_WR;
      S_WR:     if (wr.gnt) st_d = last_beat ? S_CPL : (rd_load ? S_RDB : S_RDA);
      S_CPL:    st_d = S_IDLE;
      default:  st_d = S_IDLE;
    endcase
    if (ctl.flush) st_d = S_IDLE;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      st_q   <= S_IDLE;
      j_q    <= '0;
      pass_q <= 1'b0;
    end else begin
      st_q <= st_d;
      if (st_d == S_IDLE) begin
        j_q    <= '0;
        pass_q <= 1'b0;
      end else if (st_q == S_SUM && st_d == S_LAUNCH) begin
        pass_q <= 1'b1;
      end else if (st_q == S_WR && wr.gnt) begin
        j_q    <= j_q + GRP_BEAT_W'(1);
        pass_q <= 1'b0;
      end
    end
  end

  assign q_pop = (st_q == S_CPL) && !ctl.flush;

  // ---------------------------------------------------------------------------
  // Destination write: result elements below VL, old value above
  // ---------------------------------------------------------------------------
  logic [BW-1:0] wdata;

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      for (int c = 0; c < 4; c++) begin
        wdata[64*l+16*c+:16] = chunk_act[l][c] ? res_q[l][16*c+:16] : old_q[64*l+16*c+:16];
      end
    end
  end

  // The request is the state flop's decode, without the flush: the writeback
  // network grants nothing in a flush cycle, and the flush clears the state,
  // so the request drops in the next cycle.
  assign wr.req     = (st_q == S_WR);
  assign wr.slot    = slot_d;
  assign wr.par     = gen_w[0];
  assign wr.tag     = hd.tag;
  assign wr.wdata   = wdata;
  assign wr.lane_we = lane_we;

  // ---------------------------------------------------------------------------
  // Completion report
  // ---------------------------------------------------------------------------
  logic mcheck;

  assign mcheck = res_mc_q || ue_q;

  always_comb begin
    cpl.cpl        = '0;
    cpl.cpl.tag    = hd.tag;
    cpl.cpl.flags  = mcheck ? '0 : acc_flags_q;  // a machine check reports no flags
    cpl.cpl.trap   = trap_q && !mcheck;
    cpl.cpl.mcheck = mcheck;
    if (res_mc_q) begin
      cpl.cpl.cause = CAUSE_RESIDUE;
    end else if (ue_q) begin
      cpl.cpl.cause = CAUSE_ECC_UE;
    end else begin
      cpl.cpl.cause = trap_q ? CAUSE_FP : CAUSE_NONE;
    end
    cpl.cpl.elem = (trap_q && !mcheck) ? elem_q : '0;
  end

  assign cpl.valid = (st_q == S_CPL) && !ctl.flush;

  // ---------------------------------------------------------------------------
  // Residue fault report: every mismatch once, the lowest lane and half of a
  // cycle, also when the instruction is flushed in that cycle.
  // ---------------------------------------------------------------------------
  logic                  flt_valid_q;
  logic [LANE_IDX_W-1:0] flt_lane_q;
  logic                  flt_sub_q;
  logic [LANE_IDX_W-1:0] flt_lane;
  logic                  flt_sub;

  always_comb begin
    flt_lane = '0;
    flt_sub  = 1'b0;
    for (int l = NL - 1; l >= 0; l--) begin
      for (int h = 1; h >= 0; h--) begin
        if (ln_res_err[l][h]) begin
          flt_lane = LANE_IDX_W'(l);
          flt_sub  = 1'(h);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      flt_valid_q <= 1'b0;
    end else begin
      flt_valid_q <= |ln_res_err;
    end
  end

  always_ff @(posedge clk) begin
    if (|ln_res_err) begin
      flt_lane_q <= flt_lane;
      flt_sub_q  <= flt_sub;
    end
  end

  always_comb begin
    res_fault.valid      = flt_valid_q;
    res_fault.info       = '0;
    res_fault.info.src   = FSRC_RESIDUE;
    res_fault.info.pipe  = DIV_PIPE;
    res_fault.info.lane  = flt_lane_q;
    res_fault.info.block = BLK_DIV;
    res_fault.info.sub   = flt_sub_q;
  end

  // Idle (clock gating, registered): queue empty, no instruction, and no read
  // request, read event, operand take or residue report pending.
  logic idle_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= q_empty && (st_q == S_IDLE) && !rq_v_q && !rq_orphan_q && !evt_v_q &&
          (rd_tgt_q == TGT_NONE) && !flt_valid_q;
    end
  end

  assign idle_o = idle_q;

endmodule
