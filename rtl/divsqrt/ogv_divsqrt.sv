// ogv_divsqrt: divide and square-root unit (DIV class), overlapped beats.
// Function : unit queue of DIV uops. The front starts the next instruction
//            (front register, context FIFO) and reads sources a and b of
//            beat j through the VRF's shared read port after the scoreboard's
//            RAW check (a read event per counted read) into the operand
//            buffer; each of the NLANES lane pipelines takes the beat's pass
//            (FP16/BF16: two passes) when it can start it; the back collects
//            the lanes' results of the oldest beat in the write buffer,
//            checks WAW/WAR at write time (merged with the old value when the
//            beat is partial), writes generation par_vd[j] + 1 through the
//            writeback arbitration and sends one completion report per
//            instruction (flags OR, lowest element of an enabled flag,
//            residue mismatch or uncorrectable operand as a machine check).
//            Residue mismatches go to the safety manager; injections arm
//            the chosen lane and half.
// Latency  : variable; a beat's reads, its lanes' recurrence and its write
//            overlap with the neighbouring beats (divide chapter, Latency).
// Handshake: uop_i valid/ready (ready = queue not full); rd req and slot from
//            the request register, held until gnt also across a flush; read
//            events registered; wr req (back state) held until gnt, up in a
//            flush cycle (never granted then); cpl valid only; ctl.flush
//            drops every instruction and lane operation at once.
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
  import ogv_div_pkg::*;

  localparam int unsigned NL = CFG.nlanes;
  localparam int unsigned BW = beat_w(CFG);
  localparam int unsigned BPR = bpr(CFG);
  localparam int unsigned NS = nslot(CFG);
  localparam int unsigned NS_W = $clog2(NS);
  localparam int unsigned UW = $bits(uop_t);
  localparam int unsigned LANE_IDX_W = $clog2(MAX_LANES);
  localparam int unsigned JI = $clog2(MAX_GRP_BEATS);  // beat index in the generation lists
  localparam int unsigned CTX_DEPTH = 2;  // instructions started and not completed
  localparam logic [1:0] DIV_PIPE = 2'd3;  // fault-report pipe index of divide/convert

  if (!cfg_legal(CFG) || NL > MAX_LANES || CFG.uq_depth < 1) begin : g_chk
    $fatal(1, "ogv_divsqrt: illegal configuration");
  end

  typedef enum logic [1:0] {
    F_IDLE = 2'd0,  // no instruction being read; start the next one
    F_RDA  = 2'd1,  // decide the read of source a (or b without a) of beat j
    F_RDB  = 2'd2,  // decide the read of source b of beat j
    F_RDW  = 2'd3   // wait for source b's data
  } fr_state_e;

  typedef enum logic [2:0] {
    B_COL  = 3'd0,  // collect the lanes' results of beat j
    B_WCHK = 3'd1,  // WAW/WAR check of destination beat j
    B_RDO  = 3'd2,  // the old destination read is presented until granted
    B_ROW  = 3'd3,  // the old value arrives
    B_WR   = 3'd4,  // write request until granted
    B_CPL  = 3'd5   // completion report
  } bk_state_e;

  typedef enum logic [1:0] {
    TGT_NONE = 2'd0,
    TGT_A    = 2'd1,
    TGT_B    = 2'd2,
    TGT_OLD  = 2'd3
  } rd_tgt_e;

  // What the back end needs of an instruction (context FIFO entry).
  typedef struct packed {
    tag_t                  tag;
    fp_fmt_e               fmt;
    flags_t                trap_en;
    logic [VREG_W-1:0]     vd;
    logic [VL_W-1:0]       vl;
    logic [GRP_BEAT_W-1:0] dst_beats;
    grp_par_t              par_vd;
  } bk_ctx_t;

  localparam int unsigned CW = $bits(bk_ctx_t);

  // What the front and the lanes need of an instruction (front register).
  typedef struct packed {
    logic [CMD_FUNCT_W-1:0] funct;
    fp_fmt_e                fmt;
    logic                   vscalar;
    rm_e                    rm;
    logic [VREG_W-1:0]      vs1;
    logic [VREG_W-1:0]      vs2;
    logic                   rd_vs1;
    logic [LANE_W-1:0]      scalar;
    logic [VL_W-1:0]        vl;
    logic [GRP_BEAT_W-1:0]  dst_beats;
    grp_par_t               par_vs1;
    grp_par_t               par_vs2;
    tag_t                   tag;        // the reading instruction of the front's reads
  } fr_t;

  // ---------------------------------------------------------------------------
  // Unit queue and context FIFO
  // ---------------------------------------------------------------------------
  logic             q_full;
  logic             q_empty;
  logic    [UW-1:0] q_rdata;
  uop_t             hd;  // the unit queue's head
  logic             f_start;  // the front starts the queue's head instruction
  logic             cx_full;
  logic             cx_empty;
  logic    [CW-1:0] cx_rdata;
  bk_ctx_t          cx_wdata;
  bk_ctx_t          bk;  // the back end's instruction
  logic             bk_pop;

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
      .pop_i  (f_start),
      .rdata_o(q_rdata),
      .empty_o(q_empty),
      .count_o()
  );

  assign uop_i.ready = !q_full;
  assign hd          = uop_t'(q_rdata);

  always_comb begin
    cx_wdata           = '0;
    cx_wdata.tag       = hd.tag;
    cx_wdata.fmt       = hd.fmt;
    cx_wdata.trap_en   = hd.trap_en;
    cx_wdata.vd        = hd.vd;
    cx_wdata.vl        = hd.vl;
    cx_wdata.dst_beats = hd.dst_beats;
    cx_wdata.par_vd    = hd.par_vd;
  end

  ogv_fifo #(
      .WIDTH(CW),
      .DEPTH(CTX_DEPTH)
  ) u_ctx (
      .clk    (clk),
      .rst_ni (rst_ni),
      .flush_i(ctl.flush),
      .push_i (f_start),
      .wdata_i(cx_wdata),
      .full_o (cx_full),
      .pop_i  (bk_pop),
      .rdata_o(cx_rdata),
      .empty_o(cx_empty),
      .count_o()
  );

  assign bk = bk_ctx_t'(cx_rdata);

  // ---------------------------------------------------------------------------
  // Front: instruction register and read sequencer
  // ---------------------------------------------------------------------------
  fr_state_e                  fr_st_q;
  fr_t                        fr_q;
  logic                       fr_par_q;  // parity of the front's instruction
  logic      [GRP_BEAT_W-1:0] fr_j_q;
  logic                       fr_last;
  slot_t                      slot_a;
  slot_t                      slot_b;
  gen_t                       par_a;
  gen_t                       par_b;
  logic                       ob_v_q;  // operand buffer valid
  logic                       rd_free;  // the request register can take a decision
  logic                       want_f;  // the front decides a read in this cycle
  logic                       want_b;  // the back decides the old-value read
  logic                       load_f;
  logic                       load_b;
  rd_tgt_e                    tgt_f;
  rd_tgt_e                    rd_tgt_q;  // target of the data arriving in this cycle
  logic                       b_arrive;

  assign fr_last  = (fr_j_q == fr_q.dst_beats - GRP_BEAT_W'(1));
  assign slot_a   = slot_t'(int'(fr_q.vs1) * BPR) + slot_t'(fr_j_q);
  assign slot_b   = slot_t'(int'(fr_q.vs2) * BPR) + slot_t'(fr_j_q);
  assign par_a    = fr_q.par_vs1[fr_j_q[JI-1:0]];
  assign par_b    = fr_q.par_vs2[fr_j_q[JI-1:0]];

  // The front register also drives the lanes' operation fields, so the next
  // instruction starts only when the operand buffer is empty.
  assign f_start  = (fr_st_q == F_IDLE) && !q_empty && !cx_full && !ob_v_q && !ctl.flush;
  assign b_arrive = (rd_tgt_q == TGT_B);

  // Source a is read only into an empty operand buffer; b follows a.
  always_comb begin
    want_f = 1'b0;
    tgt_f  = TGT_B;
    unique case (fr_st_q)
      F_RDA: begin
        if (fr_q.rd_vs1) begin
          want_f = !ob_v_q && sb.written[slot_a[NS_W-1:0]][par_a];
          tgt_f  = TGT_A;
        end else begin
          want_f = !ob_v_q && sb.written[slot_b[NS_W-1:0]][par_b];
        end
      end
      F_RDB:   want_f = sb.written[slot_b[NS_W-1:0]][par_b];
      default: ;
    endcase
  end

  // The back's old-value read has priority over the front's reads.
  assign load_b = want_b && rd_free && !ctl.flush;
  assign load_f = want_f && rd_free && !want_b && !ctl.flush;

  always_ff @(posedge clk) begin
    if (!rst_ni || ctl.flush) begin
      fr_st_q  <= F_IDLE;
      fr_par_q <= 1'b1;
      fr_j_q   <= '0;
    end else begin
      unique case (fr_st_q)
        F_IDLE: begin
          if (f_start) begin
            fr_par_q <= !fr_par_q;
            fr_j_q   <= '0;
            if (hd.dst_beats != '0) fr_st_q <= F_RDA;
          end
        end
        F_RDA:   if (load_f) fr_st_q <= fr_q.rd_vs1 ? F_RDB : F_RDW;
        F_RDB:   if (load_f) fr_st_q <= F_RDW;
        F_RDW: begin
          if (b_arrive) begin
            fr_j_q  <= fr_j_q + GRP_BEAT_W'(1);
            fr_st_q <= fr_last ? F_IDLE : F_RDA;
          end
        end
        default: fr_st_q <= F_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (f_start) begin
      fr_q.funct     <= hd.funct;
      fr_q.fmt       <= hd.fmt;
      fr_q.vscalar   <= hd.vscalar;
      fr_q.rm        <= hd.rm;
      fr_q.vs1       <= hd.vs1;
      fr_q.vs2       <= hd.vs2;
      fr_q.rd_vs1    <= hd.rd_vs1;
      fr_q.scalar    <= hd.scalar;
      fr_q.vl        <= hd.vl;
      fr_q.dst_beats <= hd.dst_beats;
      fr_q.par_vs1   <= hd.par_vs1;
      fr_q.par_vs2   <= hd.par_vs2;
      fr_q.tag       <= hd.tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Shared read port: request register, read events, data arrival
  // ---------------------------------------------------------------------------
  slot_t   slot_d;
  gen_t    par_d;
  logic    rd_load;
  rd_tgt_e rd_tgt;
  slot_t   rd_slot;
  gen_t    rd_par;
  logic    rd_take;
  logic    rq_v_q;  // a request is presented
  rd_tgt_e rq_tgt_q;
  slot_t   rq_slot_q;
  gen_t    rq_par_q;
  tag_t    rq_tag_q;  // the reading instruction (front or back)
  logic    rq_orphan_q;  // the presented request was withdrawn by a flush
  logic    evt_v_q;
  slot_t   evt_slot_q;
  gen_t    evt_par_q;

  assign rd_load   = load_b || load_f;
  assign rd_tgt    = load_b ? TGT_OLD : tgt_f;
  assign rd_slot   = load_b ? slot_d : ((tgt_f == TGT_A) ? slot_a : slot_b);
  assign rd_par    = load_b ? par_d : ((tgt_f == TGT_A) ? par_a : par_b);

  // VRF port rule: a presented request stays presented, with its slot and
  // tag, until granted, also across a flush; the grant of an orphaned request
  // (waiting at a flush) is discarded, and no new request is decided before
  // it. rd.orphan is the orphan flop: 1 from the cycle after that flush until
  // the grant, 0 for a request granted in the flush cycle.
  assign rd_free   = !rq_v_q || rd.gnt;
  assign rd.req    = rq_v_q;
  assign rd.slot   = rq_slot_q;
  assign rd.tag    = rq_tag_q;
  assign rd.orphan = rq_orphan_q;
  assign rd_take   = rq_v_q && rd.gnt && !rq_orphan_q && !ctl.flush;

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
      rq_tag_q  <= load_b ? bk.tag : fr_q.tag;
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
    if (!rst_ni) rd_tgt_q <= TGT_NONE;
    else rd_tgt_q <= rd_take ? rq_tgt_q : TGT_NONE;
  end

  // ---------------------------------------------------------------------------
  // Operand buffer: one beat, presented to the lanes pass by pass
  // ---------------------------------------------------------------------------
  logic [        BW-1:0] opa_q;
  logic [        BW-1:0] opb_q;
  logic [        BW-1:0] old_q;
  logic [GRP_BEAT_W-1:0] ob_j_q;
  logic                  ob_pass_q;
  logic [        NL-1:0] ob_took_q;  // lanes that took the current pass
  logic [        NL-1:0] ln_in_valid;
  logic [        NL-1:0] ln_in_ready;
  logic [        NL-1:0] ln_acc;
  logic                  ob_pass_done;
  logic                  ob_two_pass;

  always_ff @(posedge clk) begin
    if (rd_tgt_q == TGT_A) opa_q <= rd.rdata;
    if (rd_tgt_q == TGT_B) opb_q <= rd.rdata;
    if (rd_tgt_q == TGT_OLD) old_q <= rd.rdata;
  end

  assign ob_two_pass  = is_two_pass(fr_q.fmt);
  assign ln_acc       = ln_in_valid & ln_in_ready;
  assign ob_pass_done = &(ob_took_q | ln_acc);

  always_ff @(posedge clk) begin
    if (!rst_ni || ctl.flush) begin
      ob_v_q    <= 1'b0;
      ob_pass_q <= 1'b0;
      ob_took_q <= '0;
    end else if (b_arrive) begin
      ob_v_q    <= 1'b1;
      ob_pass_q <= 1'b0;
      ob_took_q <= '0;
    end else if (ob_v_q && ob_pass_done) begin
      ob_v_q    <= ob_two_pass && !ob_pass_q;
      ob_pass_q <= 1'b1;
      ob_took_q <= '0;
    end else begin
      ob_took_q <= ob_took_q | ln_acc;
    end
  end

  always_ff @(posedge clk) begin
    if (b_arrive) ob_j_q <= fr_j_q;
  end

  // ---------------------------------------------------------------------------
  // Lane cores
  // ---------------------------------------------------------------------------
  logic   [NL-1:0]       ln_out_valid;
  logic   [NL-1:0]       ln_out_ready;
  logic   [NL-1:0][63:0] ln_res;
  flags_t [NL-1:0][ 1:0] ln_flags;
  logic   [NL-1:0]       ln_tag;
  logic   [NL-1:0][ 1:0] ln_res_err;
  logic   [NL-1:0]       ln_err_tag;
  logic   [NL-1:0][ 1:0] ln_res_inj;
  logic   [NL-1:0]       ln_busy;
  logic   [NL-1:0]       ln_iter;  // per lane: the recurrence iterates (observable)
  logic   [  63:0]       scalar_b;  // the scalar broadcast to every element
  logic                  is_sqrt;
  logic                  is_rdiv;

  assign is_sqrt = (fr_q.funct == CMD_FUNCT_W'(DIV_SQRT));
  assign is_rdiv = (fr_q.funct == CMD_FUNCT_W'(DIV_RDIV));

  always_comb begin
    unique case (fr_q.fmt)
      FMT_FP64: scalar_b = fr_q.scalar;
      FMT_FP32: scalar_b = {2{fr_q.scalar[31:0]}};
      default:  scalar_b = {4{fr_q.scalar[15:0]}};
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

    assign a_w = fr_q.vscalar ? scalar_b : opa_q[64*l+:64];
    assign b_w = opb_q[64*l+:64];
    assign x_w = is_rdiv ? a_w : b_w;
    assign y_w = is_rdiv ? b_w : a_w;

    // FP16/BF16: pass p takes the 16-bit element p of each 32-bit half.
    always_comb begin
      x_l = x_w;
      y_l = y_w;
      if (ob_two_pass) begin
        for (int h = 0; h < 2; h++) begin
          x_l[32*h+:32] = {16'b0, x_w[32*h+16*int'(ob_pass_q)+:16]};
          y_l[32*h+:32] = {16'b0, y_w[32*h+16*int'(ob_pass_q)+:16]};
        end
      end
      for (int h = 0; h < 2; h++) begin
        act[h] = lane_elem(fr_q.fmt, ob_j_q, NL, l, h, ob_pass_q) < ELEM_IDX_W'(fr_q.vl);
      end
      if (fr_q.fmt == FMT_FP64) act[1] = 1'b0;
    end

    assign ln_in_valid[l] = ob_v_q && !ob_took_q[l] && !ctl.flush;

    always_comb begin
      for (int h = 0; h < 2; h++) begin
        ln_res_inj[l][h] = inj_i.valid && (inj_i.target == ogv_safety_pkg::INJ_RESIDUE) &&
            (inj_i.pipe == DIV_PIPE) && (inj_i.block == BLK_DIV) &&
            (inj_i.lane == LANE_IDX_W'(l)) && (inj_i.sub == 1'(h));
      end
    end

    ogv_div_lane #(
        .TAG_W(1)
    ) u_lane (
        .clk          (clk),
        .rst_ni       (rst_ni),
        .flush_i      (ctl.flush),
        .in_valid_i   (ln_in_valid[l]),
        .in_ready_o   (ln_in_ready[l]),
        .fmt_i        (fr_q.fmt),
        .sqrt_i       (is_sqrt),
        .rm_i         (fr_q.rm),
        .act_i        (act),
        .x_i          (x_l),
        .y_i          (y_l),
        .tag_i        (fr_par_q),
        .out_valid_o  (ln_out_valid[l]),
        .out_ready_i  (ln_out_ready[l]),
        .res_o        (ln_res[l]),
        .flags_o      (ln_flags[l]),
        .tag_o        (ln_tag[l]),
        .res_err_o    (ln_res_err[l]),
        .res_err_tag_o(ln_err_tag[l]),
        .res_inj_i    (ln_res_inj[l]),
        .busy_o       (ln_busy[l]),
        .iter_o       (ln_iter[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Back: collection of the lanes' results of beat j into the write buffer
  // ---------------------------------------------------------------------------
  bk_state_e                  bk_st_q;
  logic                       bk_par_q;  // parity of the back's instruction
  logic      [GRP_BEAT_W-1:0] bk_j_q;
  logic                       bk_pass_q;
  logic      [        NL-1:0] wb_got_q;  // lanes delivered the current pass
  logic                       bk_two_pass;
  logic                       bk_col;  // the back collects results
  logic      [        NL-1:0] ln_take;
  logic                       col_done;
  logic                       bk_last;

  assign bk_two_pass  = is_two_pass(bk.fmt);
  assign bk_last      = (bk_j_q == bk.dst_beats - GRP_BEAT_W'(1));
  assign bk_col       = (bk_st_q == B_COL) && !cx_empty && (bk.dst_beats != '0);
  assign ln_out_ready = bk_col ? ~wb_got_q : '0;
  assign ln_take      = ln_out_valid & ln_out_ready;
  assign col_done     = bk_col && (&(wb_got_q | ln_take));

  // ---------------------------------------------------------------------------
  // Back: destination beat j, write check and write
  // ---------------------------------------------------------------------------
  gen_t gen_w;  // generation this beat's write completes
  logic sb_ok;

  assign slot_d = slot_t'(int'(bk.vd) * BPR) + slot_t'(bk_j_q);
  assign par_d = bk.par_vd[bk_j_q[JI-1:0]];
  assign gen_w = par_d + 1'b1;

  // WAW and WAR at write time, as the load path: generation p before this
  // instruction is written and has no pending reader, or this writer (of
  // generation p + 1) has passed those checks already (younger writers of the
  // slot may have issued since, and generation p may have been reused).
  assign sb_ok = (sb.written[slot_d[NS_W-1:0]][par_d] && sb.rd_idle[slot_d[NS_W-1:0]][par_d]) ||
      sb.wr_ok[slot_d[NS_W-1:0]][gen_w];

  logic   [        NL-1:0] lane_we;
  logic                    need_merge;
  logic   [        BW-1:0] wdata;
  flags_t                  beat_flags;
  logic                    beat_trap;
  logic   [ELEM_IDX_W-1:0] beat_elem;

  ogv_div_wbuf #(
      .NL(NL)
  ) u_wbuf (
      .clk         (clk),
      .fmt_i       (bk.fmt),
      .j_i         (bk_j_q),
      .vl_i        (bk.vl),
      .trap_en_i   (bk.trap_en),
      .pass_i      (bk_pass_q),
      .take_i      (ln_take),
      .res_i       (ln_res),
      .flags_i     (ln_flags),
      .old_i       (old_q),
      .wdata_o     (wdata),
      .lane_we_o   (lane_we),
      .need_merge_o(need_merge),
      .flags_o     (beat_flags),
      .trap_o      (beat_trap),
      .elem_o      (beat_elem)
  );

  assign want_b = (bk_st_q == B_WCHK) && sb_ok && need_merge;

  always_ff @(posedge clk) begin
    if (!rst_ni || ctl.flush) begin
      bk_st_q   <= B_COL;
      bk_par_q  <= 1'b0;
      bk_j_q    <= '0;
      bk_pass_q <= 1'b0;
      wb_got_q  <= '0;
    end else begin
      unique case (bk_st_q)
        B_COL: begin
          if (!cx_empty && (bk.dst_beats == '0)) begin
            bk_st_q <= B_CPL;
          end else if (col_done) begin
            wb_got_q  <= '0;
            bk_pass_q <= bk_two_pass && !bk_pass_q;
            if (!bk_two_pass || bk_pass_q) bk_st_q <= B_WCHK;
          end else begin
            wb_got_q <= wb_got_q | ln_take;
          end
        end
        B_WCHK: begin
          if (sb_ok && !need_merge) bk_st_q <= B_WR;
          else if (load_b) bk_st_q <= B_RDO;
        end
        B_RDO:   if (rd_take) bk_st_q <= B_ROW;
        B_ROW:   bk_st_q <= B_WR;
        B_WR: begin
          if (wr.gnt) begin
            bk_st_q <= bk_last ? B_CPL : B_COL;
            bk_j_q  <= bk_j_q + GRP_BEAT_W'(1);
          end
        end
        B_CPL: begin
          bk_st_q  <= B_COL;
          bk_j_q   <= '0;
          bk_par_q <= !bk_par_q;
        end
        default: bk_st_q <= B_COL;
      endcase
    end
  end

  assign bk_pop     = (bk_st_q == B_CPL) && !ctl.flush;

  // The request is the state flop's decode, without the flush: the writeback
  // network grants nothing in a flush cycle, and the flush clears the state,
  // so the request drops in the next cycle.
  assign wr.req     = (bk_st_q == B_WR);
  assign wr.slot    = slot_d;
  assign wr.par     = gen_w[0];
  assign wr.tag     = bk.tag;
  assign wr.wdata   = wdata;
  assign wr.lane_we = lane_we;

  // ---------------------------------------------------------------------------
  // Flags, lowest trapping element, machine checks
  // ---------------------------------------------------------------------------
  flags_t                  acc_flags_q;
  logic                    trap_q;
  logic   [ELEM_IDX_W-1:0] elem_q;
  logic   [           1:0] res_mc_q;  // per parity: a residue mismatch
  logic   [           1:0] ue_q;  // per parity: an operand or old value was uncorrectable

  always_ff @(posedge clk) begin
    if (!rst_ni || ctl.flush || (bk_st_q == B_CPL)) begin
      acc_flags_q <= '0;
      trap_q      <= 1'b0;
      elem_q      <= '0;
    end else if ((bk_st_q == B_WR) && wr.gnt) begin
      acc_flags_q <= acc_flags_q | beat_flags;
      if (beat_trap && (!trap_q || (beat_elem < elem_q))) begin
        trap_q <= 1'b1;
        elem_q <= beat_elem;
      end
    end
  end

  // A residue mismatch belongs to the instruction of its tag; an
  // uncorrectable source to the front's, an old value's to the back's. The
  // bits of a parity clear when an instruction of that parity starts (every
  // report of the previous one has arrived before its completion).
  logic [1:0] mc_set;
  logic [1:0] ue_set;

  always_comb begin
    mc_set = '0;
    ue_set = '0;
    for (int l = 0; l < NL; l++) begin
      if (ln_res_err[l] != '0) mc_set[ln_err_tag[l]] = 1'b1;
    end
    if ((rd_tgt_q == TGT_A || rd_tgt_q == TGT_B) && (|rd.ue)) ue_set[fr_par_q] = 1'b1;
    if ((rd_tgt_q == TGT_OLD) && (|rd.ue)) ue_set[bk_par_q] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni || ctl.flush) begin
      res_mc_q <= '0;
      ue_q     <= '0;
    end else begin
      for (int t = 0; t < 2; t++) begin
        if (f_start && (1'(t) != fr_par_q)) begin
          res_mc_q[t] <= 1'b0;
          ue_q[t]     <= 1'b0;
        end else begin
          res_mc_q[t] <= res_mc_q[t] || mc_set[t];
          ue_q[t]     <= ue_q[t] || ue_set[t];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completion report
  // ---------------------------------------------------------------------------
  logic mc_res;
  logic mc_ue;
  logic mcheck;

  assign mc_res = res_mc_q[bk_par_q];
  assign mc_ue  = ue_q[bk_par_q];
  assign mcheck = mc_res || mc_ue;

  always_comb begin
    cpl.cpl        = '0;
    cpl.cpl.tag    = bk.tag;
    cpl.cpl.flags  = mcheck ? '0 : acc_flags_q;  // a machine check reports no flags
    cpl.cpl.trap   = trap_q && !mcheck;
    cpl.cpl.mcheck = mcheck;
    if (mc_res) begin
      cpl.cpl.cause = CAUSE_RESIDUE;
    end else if (mc_ue) begin
      cpl.cpl.cause = CAUSE_ECC_UE;
    end else begin
      cpl.cpl.cause = trap_q ? CAUSE_FP : CAUSE_NONE;
    end
    cpl.cpl.elem = (trap_q && !mcheck) ? elem_q : '0;
  end

  assign cpl.valid = (bk_st_q == B_CPL) && !ctl.flush;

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
    if (!rst_ni) flt_valid_q <= 1'b0;
    else flt_valid_q <= |ln_res_err;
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

  // Idle (clock gating, registered): no instruction queued or started, no
  // lane operation or residue check pending, and no read request, read data,
  // read event or residue report pending.
  logic idle_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= q_empty && cx_empty && (fr_st_q == F_IDLE) && !ob_v_q && (ln_busy == '0) &&
          !rq_v_q && !rq_orphan_q && !evt_v_q && (rd_tgt_q == TGT_NONE) && !flt_valid_q;
    end
  end

  assign idle_o = idle_q;

endmodule
