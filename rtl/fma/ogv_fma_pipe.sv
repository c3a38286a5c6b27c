// ogv_fma_pipe: FMA pipe shell: operand stage, NLANES lanes, writeback.
// Function : C0 takes the launched step (the issue unit drives its VRF
//            reads); C1 (operand stage) selects VRF data, a forwarding bus or
//            the scalar, maps the function onto the lanes, swizzles the lane
//            inputs of a lane-compare pass and registers them; C2..C7 lanes;
//            C7 early result on fwd_early (32/16-bit); C8 the tail-merged beat
//            on wr and fwd_final. Later passes, half buses, widening spread:
//            FMA pipe chapter. Flags, the lowest trapping element, ECC,
//            residue and lane-compare machine checks go on cpl after the last
//            beat; residue checkers report on res_fault, a lane-compare
//            mismatch on lc_fault (also for a flushed beat); inject_i arms a
//            residue flip or a lane-data flip at C8. The in-flight view and
//            perf_beat_o leave from registers.
// Latency  : launch to write 8 cycles (16-bit and lane-compare beats: 10
//            from the first pass, diagnosed 16-bit beats 14); early bus one
//            cycle before the write; completion 9 after the last pass.
// Handshake: beat valid only (never stalls); VRF FMA reads and the write are
//            always granted; ctl.flush clears every stage (no write, no
//            completion after it).
module ogv_fma_pipe #(
    parameter  ogv_pkg::cfg_t CFG  = ogv_pkg::CFG_EDGE,
    parameter  int unsigned   PIPE = 0,
    localparam int unsigned   NFMA = CFG.nfma,
    localparam int unsigned   NCHK = CFG.nlanes * ogv_pkg::FMA_NCHK_LANE
) (
    // clock and reset
    input  logic                     clk,
    input  logic                     rst_ni,
    // step launch from the sequencer, in-flight view back
           ogv_fma_beat_if.pipe      beat,
    // VRF read data: 0 vs1 (a), 1 vs2 (b), 2 vd (old value); the requests
    // come from the issue unit
           ogv_vrf_rd_if.client_data rd          [   3],
    // writeback (reserved at launch, always granted)
           ogv_vrf_wr_if.client      wr,
    // result buses of this pipe
           ogv_fwd_if.src            fwd_early,
           ogv_fwd_if.src            fwd_final,
    // result buses of every pipe
           ogv_fwd_if.dst            fwd_in_early[NFMA],
           ogv_fwd_if.dst            fwd_in_final[NFMA],
           ogv_fwd_if.dst            fwd_in_misc,
    // completion report
           ogv_cpl_if.unit           cpl,
    // commit broadcast (flush)
           ogv_ctl_if.unit           ctl,
    // residue checkers (index lane * FMA_NCHK_LANE + sub * FMA_NCHK_SUB + i)
    // and the safety manager's injection request
           ogv_fault_if.src          res_fault   [NCHK],
    input  ogv_safety_pkg::inject_t  inject_i,
    // lane-compare diagnostic: mismatch report, completion of the instruction
    // and its result summary (valid with lc_end_o)
           ogv_fault_if.src          lc_fault,
    output logic                     lc_end_o,
    output ogv_safety_pkg::lc_res_t  lc_res_o,
    // performance event
    output logic                     perf_beat_o          // a beat started
);

  import ogv_pkg::*;
  import ogv_issue_pkg::*;

  localparam int unsigned NL = CFG.nlanes;
  localparam int unsigned BW = ogv_pkg::beat_w(CFG);
  localparam int unsigned NU = 4 * NL;  // 16-bit units per beat
  localparam int unsigned NST = FMA_NST;

  if (PIPE >= NFMA || !ogv_pkg::cfg_legal(CFG)) begin : g_chk
    $fatal(1, "ogv_fma_pipe: illegal PIPE or configuration");
  end

  typedef ogv_fma_red_pkg::red_step_t red_t;

  // Step record carried from C1 to C8.
  typedef struct packed {
    logic                   pass_a;     // first pass of a beat of several passes
    logic                   pass_b;     // a later pass (record and operands from the hold)
    logic [1:0]             pnum;       // pass number within the beat
    logic [1:0]             prem;       // passes of the beat still to start after this one
    logic                   lc;         // lane-compare diagnosed instruction
    logic [NRD-1:0]         rd_en;
    slot_t [NRD-1:0]        rd_slot;
    gen_t [NRD-1:0]         rd_par;     // two-bit generations (FMA buses: parity)
    logic                   src_hold;
    logic                   half;
    logic                   hidx;       // hold index: phase of the launch cycle
    logic                   wr;
    slot_t                  wr_slot;
    logic                   wr_par;
    tag_t                   tag;
    logic                   last;
    logic [CMD_FUNCT_W-1:0] funct;
    fp_fmt_e                fmt;
    logic                   widen;
    logic                   vscalar;
    fp8_fmt_e               f8a;        // FDOT4 FP8 formats
    fp8_fmt_e               f8b;
    rm_e                    rm;
    flags_t                 trap_en;
    logic [LANE_W-1:0]      scalar;
    logic [NU-1:0]          act16;
    logic [ELEM_IDX_W-1:0]  elem_base;
    logic                   ue;         // uncorrectable VRF error on an operand
    logic [NRD-1:0]         half_rd;    // 16-bit first pass: operand from a half bus
    red_t                   red;        // reduction step (ogv_fma_red)
    logic                   red_nv;     // reduction compare: invalid (a signaling NaN)
  } rec_t;

  // ---------------------------------------------------------------------------
  // C0: the step record into C1
  // ---------------------------------------------------------------------------
  rec_t rec_c0;
  rec_t c1_q;
  logic c1_valid_q;

  always_comb begin
    rec_c0.pass_a    = beat.pass_a;
    rec_c0.pass_b    = beat.pass_b;
    rec_c0.pnum      = '0;
    rec_c0.prem      = '0;  // set in C1
    rec_c0.lc        = beat.lc;
    rec_c0.rd_en     = beat.rd_en;
    rec_c0.rd_slot   = beat.rd_slot;
    rec_c0.rd_par    = beat.rd_par;
    rec_c0.src_hold  = beat.src_hold;
    rec_c0.half      = beat.half;
    rec_c0.hidx      = beat.phase;
    rec_c0.wr        = beat.wr;
    rec_c0.wr_slot   = beat.wr_slot;
    rec_c0.wr_par    = beat.wr_par;
    rec_c0.tag       = beat.tag;
    rec_c0.last      = beat.last;
    rec_c0.funct     = beat.funct;
    rec_c0.fmt       = beat.fmt;
    rec_c0.widen     = beat.widen;
    rec_c0.vscalar   = beat.vscalar;
    rec_c0.f8a       = beat.f8a;
    rec_c0.f8b       = beat.f8b;
    rec_c0.rm        = beat.rm;
    rec_c0.trap_en   = beat.trap_en;
    rec_c0.scalar    = beat.scalar;
    rec_c0.act16     = beat.act16;
    rec_c0.elem_base = beat.elem_base;
    rec_c0.ue        = 1'b0;
    rec_c0.half_rd   = '0;
    rec_c0.red       = beat.red;
    rec_c0.red_nv    = 1'b0;
  end

  // A beat started: counted from its C1 cycle (the launch's own valid and
  // record, registered here). The sequencer launches nothing in a flush
  // cycle, so every launch reaches C1 and the count is the launch count, one
  // cycle later.
  logic perf_beat_q;

  always_ff @(posedge clk) begin
    if (!rst_ni || ctl.flush) perf_beat_q <= 1'b0;
    else perf_beat_q <= beat.valid && !beat.pass_b && beat.wr;
  end

  assign perf_beat_o = perf_beat_q;

  // Reduction steps: operand sources, swap network and holds (ogv_fma_red).
  logic [NRD-1:0][BW-1:0] opnd_x;  // operands into the function mapping
  logic                   red_ue;  // a held reduction source had an uncorrectable error
  logic                   red_nv;  // the reduction compare's invalid flag
  logic [ BW-1:0]         early_beat;
  logic [ BW-1:0]         final_beat;

  always_ff @(posedge clk) begin
    if (!rst_ni || ctl.flush) c1_valid_q <= 1'b0;
    else c1_valid_q <= beat.valid;
  end

  always_ff @(posedge clk) begin
    if (beat.valid) c1_q <= rec_c0;
  end

  // ---------------------------------------------------------------------------
  // C1: operand collection (VRF or forwarding bus), holds
  // ---------------------------------------------------------------------------
  logic  [NFMA-1:0]         fin_d_valid_q;  // final buses delayed by one cycle
  slot_t [NFMA-1:0]         fin_d_slot_q;
  logic  [NFMA-1:0]         fin_d_par_q;
  logic  [NFMA-1:0][BW-1:0] fin_d_data_q;
  logic  [NFMA-1:0]         ein_valid;
  slot_t [NFMA-1:0]         ein_slot;
  logic  [NFMA-1:0]         ein_par;
  logic  [NFMA-1:0][BW-1:0] ein_data;
  logic  [NFMA-1:0]         fin_valid;
  slot_t [NFMA-1:0]         fin_slot;
  logic  [NFMA-1:0]         fin_par;
  logic  [NFMA-1:0][BW-1:0] fin_data;

  for (genvar q = 0; q < NFMA; q++) begin : g_bus
    assign ein_valid[q] = fwd_in_early[q].valid;
    assign ein_slot[q]  = fwd_in_early[q].slot;
    assign ein_par[q]   = fwd_in_early[q].par;
    assign ein_data[q]  = fwd_in_early[q].data;
    assign fin_valid[q] = fwd_in_final[q].valid;
    assign fin_slot[q]  = fwd_in_final[q].slot;
    assign fin_par[q]   = fwd_in_final[q].par;
    assign fin_data[q]  = fwd_in_final[q].data;

    always_ff @(posedge clk) begin
      if (!rst_ni) fin_d_valid_q[q] <= 1'b0;
      else fin_d_valid_q[q] <= fin_valid[q];
    end

    always_ff @(posedge clk) begin
      if (fin_valid[q]) begin
        fin_d_slot_q[q] <= fin_slot[q];
        fin_d_par_q[q]  <= fin_par[q];
        fin_d_data_q[q] <= fin_data[q];
      end
    end
  end

  logic [NRD-1:0][BW-1:0] vrf_data;
  logic [NRD-1:0][NL-1:0] vrf_ue;

  for (genvar k = 0; k < NRD; k++) begin : g_rdata
    assign vrf_data[k] = rd[k].rdata;
    assign vrf_ue[k]   = rd[k].ue;
  end

  rec_t hold_rec_q[2];  // first pass of a multi-pass beat: record
  logic [1:0][1:0] hold_pn_q;  // number of the last pass started, per hold index
  logic [1:0] pnum_c1;  // pass number of the C1 step
  logic [1:0] prem_c1;  // passes of its beat still to start after it
  logic two16_c1;  // 16-bit non-widening step
  logic [NRD-1:0][BW-1:0] hold_opnd_q[2];  // 16-bit first pass: operands
  logic [1:0][BW-1:0] src_hold_q;  // widening: vs1, vs2 of the source beat
  rec_t c1;  // effective record in C1
  logic [NRD-1:0][BW-1:0] opnd;  // operands after forwarding and holds
  logic [NRD-1:0] opnd_ue;
  logic [NRD-1:0] opnd_half;  // operand from a half bus only
  logic [NRD-1:0] opnd_whole;  // operand from a whole-beat bus
  logic [NL-1:0] lane_act;
  logic [1:0] half_valid;  // this pipe's half-result buses: [0] C7, [1] C8
  slot_t [1:0] half_slot;
  logic [1:0] half_par;
  logic [1:0][BW-1:0] half_data;  // elements 0 and 1 of every lane word valid

  // A later pass takes the first pass's record and operands.
  assign c1       = c1_q.pass_b ? hold_rec_q[c1_q.hidx] : c1_q;
  assign pnum_c1  = c1_q.pass_b ? hold_pn_q[c1_q.hidx] + 2'd1 : 2'd0;
  assign prem_c1  = 2'(npass(c1.fmt, c1.widen, c1.lc) - 3'd1 - 3'(pnum_c1));
  assign two16_c1 = is_two_pass(c1.fmt, c1.widen);

  // Any bus carrying the generation read holds its value: a generation is
  // written once, and its readers keep the next-but-one writer from issuing.
  // A 16-bit first pass may also take a half result of this pipe (it only
  // uses elements 0 and 1 of each lane word); its second pass then finds the
  // whole beat on the early or final bus, as the producing beat's second
  // pass runs two cycles behind its first. A second pass therefore compares
  // its held read slots with the whole-beat buses again and falls back to
  // the held operands.
  always_comb begin
    for (int k = 0; k < NRD; k++) begin
      logic half_hit;
      logic whole_hit;
      half_hit  = 1'b0;
      whole_hit = 1'b0;
      opnd[k]   = c1_q.pass_b ? hold_opnd_q[c1_q.hidx][k] : vrf_data[k];
      if (c1_q.pass_a && !c1_q.lc) begin
        for (int h = 0; h < 2; h++) begin
          if (half_valid[h] && half_slot[h] == c1.rd_slot[k] &&
              half_par[h] == c1.rd_par[k][0]) begin
            half_hit = 1'b1;
            opnd[k]  = half_data[h];
          end
        end
      end
      if (fwd_in_misc.valid && fwd_in_misc.slot == c1.rd_slot[k] &&
          fwd_in_misc.par == c1.rd_par[k]) begin
        whole_hit = 1'b1;
        opnd[k]   = fwd_in_misc.data;
      end
      for (int q = 0; q < NFMA; q++) begin
        if (fin_d_valid_q[q] && fin_d_slot_q[q] == c1.rd_slot[k] &&
            fin_d_par_q[q] == c1.rd_par[k][0]) begin
          whole_hit = 1'b1;
          opnd[k]   = fin_d_data_q[q];
        end
        if (fin_valid[q] && fin_slot[q] == c1.rd_slot[k] && fin_par[q] == c1.rd_par[k][0]) begin
          whole_hit = 1'b1;
          opnd[k]   = fin_data[q];
        end
        if (ein_valid[q] && ein_slot[q] == c1.rd_slot[k] && ein_par[q] == c1.rd_par[k][0]) begin
          whole_hit = 1'b1;
          opnd[k]   = ein_data[q];
        end
      end
      opnd_half[k]  = c1_q.rd_en[k] && half_hit && !whole_hit;
      opnd_whole[k] = whole_hit;
      opnd_ue[k]    = c1_q.rd_en[k] && !half_hit && !whole_hit && (|vrf_ue[k]);
      // (a second pass's operands are its first pass's, from the hold)
      if (c1_q.src_hold && !c1_q.pass_b && k != RD_VD) begin
        opnd[k]    = src_hold_q[k];
        opnd_ue[k] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      lane_act[l] = c1.widen ? (|c1.act16) : (|c1.act16[4*l+:4]);
    end
  end

  // ---------------------------------------------------------------------------
  // C1: operand formatting and function mapping (per lane), lane inputs
  // (ogv_fma_opnd)
  // ---------------------------------------------------------------------------
  logic                    ue_c1;
  logic                    lane_vld_q;
  fma_op_t                 op_q;
  fma_dot_t                dot_q;
  logic     [NL-1:0][63:0] la_q;
  logic     [NL-1:0][63:0] lb_q;
  logic     [NL-1:0][63:0] lc_q;

  assign ue_c1 = c1_q.pass_b ? hold_rec_q[c1_q.hidx].ue :
      (((|(opnd_ue[0] | opnd_ue[1] | opnd_ue[2])) && (|lane_act)) || red_ue);

  ogv_fma_opnd #(
      .CFG(CFG)
  ) u_opnd (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .flush_i   (ctl.flush),
      .valid_i   (c1_valid_q),
      .half16_i  ((two16_c1 && c1.lc) ? pnum_c1[1] : pnum_c1[0]),
      .copy_i    (pnum_c1[0]),
      .lc_i      (c1.lc),
      .funct_i   (c1.funct),
      .f8a_i     (c1.f8a),
      .f8b_i     (c1.f8b),
      .fmt_i     (c1.fmt),
      .widen_i   (c1.widen),
      .rm_i      (c1.rm),
      .half_i    (c1.half),
      .vscalar_i (c1.vscalar),
      .scalar_i  (c1.scalar),
      .opnd_i    (opnd_x),
      .lane_vld_o(lane_vld_q),
      .op_o      (op_q),
      .dot_o     (dot_q),
      .la_o      (la_q),
      .lb_o      (lb_q),
      .lc_o      (lc_q)
  );

  // ---------------------------------------------------------------------------
  // C2..C8: step records and old destination values beside the lanes
  // ---------------------------------------------------------------------------
  logic [ NST:2] st_valid_q;
  rec_t          st_q       [NST:2];
  logic [BW-1:0] old_q      [NST:2];
  rec_t          rec_c1;

  ogv_fma_red #(
      .CFG(CFG)
  ) u_red (
      .clk        (clk),
      .c1_valid_i (c1_valid_q),
      .c1_pass_b_i(c1_q.pass_b),
      .c1_hidx_i  (c1_q.hidx),
      .c1_red_i   (c1.red),
      .c1_fmt_i   (c1.fmt),
      .c1_widen_i (c1.widen),
      .c1_act16_i (c1.act16),
      .c1_rm_i    (c1.rm),
      .c1_rd_en_i (c1_q.rd_en),
      .opnd_i     (opnd),
      .held_i     (hold_opnd_q[c1_q.hidx]),
      .opnd_ue_i  (opnd_ue),
      .early_i    (early_beat),
      .final_i    (final_beat),
      .c8_valid_i (st_valid_q[8]),
      .c8_red_i   (st_q[8].red),
      .c8_prem_i  (st_q[8].prem),
      .opnd_o     (opnd_x),
      .ue_o       (red_ue),
      .nv_o       (red_nv)
  );

  always_comb begin
    rec_c1         = c1;
    rec_c1.ue      = ue_c1;
    rec_c1.half_rd = c1_q.pass_a ? opnd_half : '0;
    rec_c1.pnum    = pnum_c1;
    rec_c1.prem    = prem_c1;
    if (!c1_q.pass_b) rec_c1.red_nv = red_nv;
    if (c1_q.pass_b) begin
      rec_c1.pass_a = 1'b0;
      rec_c1.pass_b = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (c1_valid_q && c1_q.pass_a) begin
      hold_rec_q[c1_q.hidx]  <= rec_c1;
      hold_opnd_q[c1_q.hidx] <= {opnd[RD_VD], opnd_x[RD_VS2], opnd_x[RD_VS1]};
    end
    if (c1_valid_q && (c1_q.pass_a || c1_q.pass_b)) hold_pn_q[c1_q.hidx] <= pnum_c1;
    if (c1_valid_q && c1_q.widen && !c1_q.src_hold && !c1_q.pass_b) begin
      src_hold_q[0] <= opnd[RD_VS1];
      src_hold_q[1] <= opnd[RD_VS2];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni || ctl.flush) begin
      st_valid_q <= '0;
    end else begin
      st_valid_q[2] <= c1_valid_q;
      for (int c = 3; c <= NST; c++) st_valid_q[c] <= st_valid_q[c-1];
    end
  end

  // Old destination value, merged into the result's inactive elements. A
  // reduction step that does not read vd merges zero: the port's read data
  // (and a later pass's held copy of it) was never written, and the step's
  // partial result carries its inactive elements into later steps' operands.
  logic [BW-1:0] old_c1;

  assign old_c1 = (c1.red.red && !c1.rd_en[RD_VD]) ? '0 : opnd[RD_VD];

  always_ff @(posedge clk) begin
    if (c1_valid_q) begin
      st_q[2]  <= rec_c1;
      old_q[2] <= old_c1;
    end
    for (int c = 3; c <= NST; c++) begin
      if (st_valid_q[c-1]) begin
        st_q[c]  <= st_q[c-1];
        old_q[c] <= old_q[c-1];
      end
    end
  end

  // In-flight view for the sequencers (index 0 is C1, 1..7 are C2..C8).
  //
  // C1 is shown from a view register of its own, loaded at C0 from the step
  // being launched, so that the sequencers' launch checks (a cycle-long path
  // in ogv_fma_seq) start from flops with a small fanout, not from the
  // datapath's C1 record and its hold select. A later pass takes its
  // first pass's record and last pass number from the hold of its hold index
  // (the bank phase of the launch cycle): that pass started PASS_GAP = 2
  // cycles earlier, in the same phase, and its C1 cycle, the cycle before
  // this launch, wrote hold_rec_q and hold_pn_q at that index (a first pass
  // both, a later pass hold_pn_q). The C1 step of the launch cycle has the
  // other phase, so neither hold of this index changes at the end of the
  // launch cycle, and C1 of the later pass reads the same values (its
  // rec_c1). ogv_fma_pipe_chk checks the view against rec_c1 every cycle.
  // The view's valid is kept as two flops (first or single pass, later pass)
  // so that synthesis does not merge it with c1_valid_q, which has the same
  // input and drives the enables of the whole C1 datapath.
  logic                 view_first_q;  // C1 holds a single or first pass
  logic                 view_later_q;  // C1 holds a later pass
  logic                 view_wr_q;  // ... that writes a beat
  slot_t                view_slot_q;
  logic                 view_par_q;
  logic    [DIST_W-1:0] view_dist_q;
  logic                 view_early_q;
  logic                 view_half_q;
  fp_fmt_e              hold_fmt;  // hold record of the launch's phase: the
  logic                 hold_widen;  // first pass of a later pass launched now
  logic                 hold_lc;
  logic                 hold_wr;
  slot_t                hold_slot;
  logic                 hold_par;
  logic    [       1:0] view_pnum;  // pass number of the launched step
  logic    [       1:0] view_prem;  // passes of its beat still to start after it
  fp_fmt_e              view_fmt;
  logic                 view_wr;

  assign hold_fmt   = hold_rec_q[beat.phase].fmt;
  assign hold_widen = hold_rec_q[beat.phase].widen;
  assign hold_lc    = hold_rec_q[beat.phase].lc;
  assign hold_wr    = hold_rec_q[beat.phase].wr;
  assign hold_slot  = hold_rec_q[beat.phase].wr_slot;
  assign hold_par   = hold_rec_q[beat.phase].wr_par;

  always_comb begin
    if (beat.pass_b) begin
      view_pnum = hold_pn_q[beat.phase] + 2'd1;
      view_prem = 2'(npass(hold_fmt, hold_widen, hold_lc) - 3'd1 - 3'(view_pnum));
      view_fmt  = hold_fmt;
      view_wr   = hold_wr;
    end else begin
      view_pnum = 2'd0;
      view_prem = 2'(npass(beat.fmt, beat.widen, beat.lc) - 3'd1);
      view_fmt  = beat.fmt;
      view_wr   = beat.wr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni || ctl.flush) begin
      view_first_q <= 1'b0;
      view_later_q <= 1'b0;
      view_wr_q    <= 1'b0;
    end else begin
      view_first_q <= beat.valid && !beat.pass_b;
      view_later_q <= beat.valid && beat.pass_b;
      view_wr_q    <= beat.valid && view_wr;
    end
  end

  always_ff @(posedge clk) begin
    if (beat.valid) begin
      view_slot_q  <= beat.pass_b ? hold_slot : beat.wr_slot;
      view_par_q   <= beat.pass_b ? hold_par : beat.wr_par;
      view_dist_q  <= DIST_W'(FMA_WLAT + PASS_GAP * int'(view_prem) - 1);
      view_early_q <= (view_fmt != FMT_FP64);
      view_half_q  <= !beat.pass_b && beat.pass_a && !beat.lc;
    end
  end

  // C2..C8 of the view: a shift register of its own beside the stage records,
  // loaded from the C1 view register and moved with the stages (the write
  // distance counts down by one per stage). The launch checks of both
  // sequencers start from these flops, whose only loads are the sequencers'
  // comparators; the stage records' valid bits and fields, which drive the
  // enables and multiplexers of the whole datapath, reach no sequencer. The
  // flush clears the view's valid and write bits with the stages' valid
  // bits. ogv_fma_pipe_chk checks every stage of the view against its stage
  // record every cycle.
  logic  [NST:2]             vw_valid_q;  // stage c holds a step
  logic  [NST:2]             vw_wr_q;  // ... that writes a beat
  slot_t [NST:2]             vw_slot_q;
  logic  [NST:2]             vw_par_q;
  logic  [NST:2][DIST_W-1:0] vw_dist_q;
  logic  [NST:2]             vw_early_q;
  logic  [NST:2]             vw_half_q;

  always_ff @(posedge clk) begin
    if (!rst_ni || ctl.flush) begin
      vw_valid_q <= '0;
      vw_wr_q    <= '0;
    end else begin
      vw_valid_q[2] <= view_first_q || view_later_q;
      vw_wr_q[2]    <= view_wr_q;
      for (int c = 3; c <= NST; c++) begin
        vw_valid_q[c] <= vw_valid_q[c-1];
        vw_wr_q[c]    <= vw_wr_q[c-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (view_first_q || view_later_q) begin
      vw_slot_q[2]  <= view_slot_q;
      vw_par_q[2]   <= view_par_q;
      vw_dist_q[2]  <= view_dist_q - 1'b1;
      vw_early_q[2] <= view_early_q;
      vw_half_q[2]  <= view_half_q;
    end
    for (int c = 3; c <= NST; c++) begin
      if (vw_valid_q[c-1]) begin
        vw_slot_q[c]  <= vw_slot_q[c-1];
        vw_par_q[c]   <= vw_par_q[c-1];
        vw_dist_q[c]  <= vw_dist_q[c-1] - 1'b1;
        vw_early_q[c] <= vw_early_q[c-1];
        vw_half_q[c]  <= vw_half_q[c-1];
      end
    end
  end

  always_comb begin
    beat.flt_valid[0] = view_first_q || view_later_q;
    beat.flt_wr[0]    = view_wr_q;
    beat.flt_slot[0]  = view_slot_q;
    beat.flt_par[0]   = view_par_q;
    beat.flt_dist[0]  = view_dist_q;
    beat.flt_early[0] = view_early_q;
    beat.flt_half[0]  = view_half_q;
    for (int c = 2; c <= NST; c++) begin
      beat.flt_valid[c-1] = vw_valid_q[c];
      beat.flt_wr[c-1]    = vw_wr_q[c];
      beat.flt_slot[c-1]  = vw_slot_q[c];
      beat.flt_par[c-1]   = vw_par_q[c];
      beat.flt_dist[c-1]  = vw_dist_q[c];
      beat.flt_early[c-1] = vw_early_q[c];
      beat.flt_half[c-1]  = vw_half_q[c];
    end
  end

  // The view as the stage records show it, for ogv_fma_pipe_chk only (it
  // drives no output and no logic of the pipe).
  logic  [NST:2]             rv_valid;
  logic  [NST:2]             rv_wr;
  slot_t [NST:2]             rv_slot;
  logic  [NST:2]             rv_par;
  logic  [NST:2][DIST_W-1:0] rv_dist;
  logic  [NST:2]             rv_early;
  logic  [NST:2]             rv_half;

  always_comb begin
    for (int c = 2; c <= NST; c++) begin
      rv_valid[c] = st_valid_q[c];
      rv_wr[c]    = st_valid_q[c] && st_q[c].wr;
      rv_slot[c]  = st_q[c].wr_slot;
      rv_par[c]   = st_q[c].wr_par;
      rv_dist[c]  = DIST_W'(FMA_WLAT + PASS_GAP * int'(st_q[c].prem) - c);
      rv_early[c] = (st_q[c].fmt != FMT_FP64);
      rv_half[c]  = st_q[c].pass_a && !st_q[c].lc;
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  logic [NL-1:0] ln_early_valid;
  logic [NL-1:0][63:0] ln_early_res;
  logic [NL-1:0] ln_out_valid;
  logic [NL-1:0][63:0] ln_res;
  flags_t [NL-1:0][1:0] ln_flags;
  logic [NL-1:0] ln_res_err;  // a residue checker mismatched on the lane's beat
  logic [NL-1:0][FMA_NCHK_LANE-1:0] ln_chk_err;

  for (genvar l = 0; l < NL; l++) begin : g_lane
    res_inj_t inj;

    // A residue injection for this pipe and lane arms the lane's checker.
    assign inj.valid = inject_i.valid && (inject_i.target == ogv_safety_pkg::INJ_RESIDUE) &&
        (inject_i.pipe == 2'(PIPE)) && (inject_i.lane == 3'(l));
    assign inj.block = inject_i.block;
    assign inj.sub = inject_i.sub;

    // Each checker reports by itself (registered in the lane), whatever
    // happens to the beat in the pipe.
    for (genvar k = 0; k < FMA_NCHK_LANE; k++) begin : g_rep
      assign res_fault[l*FMA_NCHK_LANE+k].valid = ln_chk_err[l][k];
      assign res_fault[l*FMA_NCHK_LANE+k].info.src = FSRC_RESIDUE;
      assign res_fault[l*FMA_NCHK_LANE+k].info.pipe = 2'(PIPE);
      assign res_fault[l*FMA_NCHK_LANE+k].info.lane = 3'(l);
      assign res_fault[l*FMA_NCHK_LANE+k].info.block = fma_chk_block(
          (k >= FMA_NCHK_SUB) ? k - FMA_NCHK_SUB : k
      );
      assign res_fault[l*FMA_NCHK_LANE+k].info.sub = (k >= FMA_NCHK_SUB);
    end

    ogv_fma_lane u_lane (
        .clk          (clk),
        .rst_ni       (rst_ni),
        .in_valid_i   (lane_vld_q),
        .op_i         (op_q),
        .dot_i        (dot_q),
        .a_i          (la_q[l]),
        .b_i          (lb_q[l]),
        .c_i          (lc_q[l]),
        .early_valid_o(ln_early_valid[l]),
        .early_res_o  (ln_early_res[l]),
        .out_valid_o  (ln_out_valid[l]),
        .res_o        (ln_res[l]),
        .flags_o      (ln_flags[l]),
        .inj_i        (inj),
        .res_err_o    (ln_res_err[l]),
        .chk_err_o    (ln_chk_err[l])
    );
  end

  // ---------------------------------------------------------------------------
  // C8: lane-data injection, lane compare, mismatch report and result summary
  // (ogv_fma_lcmp)
  // ---------------------------------------------------------------------------
  logic [NL-1:0][63:0] ln_res_x;  // lane results after the injection
  logic                beat_lc;  // lane-compare mismatch on this beat (any pass)

  ogv_fma_lcmp #(
      .CFG (CFG),
      .PIPE(PIPE)
  ) u_lcmp (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .flush_i       (ctl.flush),
      .inject_i      (inject_i),
      .c8_valid_i    (st_valid_q[8]),
      .c8_lc_i       (st_q[8].lc),
      .c8_pass_b_i   (st_q[8].pass_b),
      .c8_pnum_i     (st_q[8].pnum),
      .c8_prem_i     (st_q[8].prem),
      .c8_hidx_i     (st_q[8].hidx),
      .c8_fmt_i      (st_q[8].fmt),
      .c8_widen_i    (st_q[8].widen),
      .c8_elem_base_i(st_q[8].elem_base),
      .ln_res_i      (ln_res),
      .ln_flags_i    (ln_flags),
      .end_i         (lc_end_o),
      .ln_res_o      (ln_res_x),
      .beat_lc_o     (beat_lc),
      .lc_valid_o    (lc_fault.valid),
      .lc_info_o     (lc_fault.info),
      .lc_res_o      (lc_res_o)
  );

  // ---------------------------------------------------------------------------
  // C7/C8: merge of the passes of a beat, tail merge, buses and write
  // ---------------------------------------------------------------------------
  // Every pass of a multi-pass beat but the last stores at C8 the 16-bit units
  // it computed (ogv_issue_pkg::unit_pass) into the merge hold of its hold
  // index; the last pass takes its own units live (C7 early result, C8
  // result) and the others from that hold. A 16-bit result is in bits
  // [32 e[0] +: 16] of its lane word, any other unit in its own bits.
  logic [   1:0][BW-1:0] mrg_q;  // merged units of a beat, per hold index
  rec_t                  r7;
  rec_t                  r8;
  logic [BW-1:0]         res8_units;  // C8 lane results in unit order
  logic [BW-1:0]         early7_units;  // C7 early results in unit order
  logic [NU-1:0]         own7;  // unit computed by the C7 pass
  logic [NU-1:0]         own8;  // unit computed by the C8 pass
  logic [NL-1:0]         lane_we;

  assign r7 = st_q[7];
  assign r8 = st_q[8];

  function automatic logic [BW-1:0] tail_merge(logic [BW-1:0] nw, logic [BW-1:0] old,
                                               logic [NU-1:0] act);
    logic [BW-1:0] m;
    for (int n = 0; n < NU; n++) m[16*n+:16] = act[n] ? nw[16*n+:16] : old[16*n+:16];
    return m;
  endfunction

  // Lane results in unit order (16-bit formats: bits [15:0] and [47:32] of a
  // pass hold the two units the pass computes in each word).
  function automatic logic [BW-1:0] units_of(logic [NL-1:0][63:0] res, logic two16);
    logic [BW-1:0] u;
    for (int l = 0; l < NL; l++) begin
      for (int e = 0; e < 4; e++) begin
        u[64*l+16*e+:16] = two16 ? res[l][32*(e%2)+:16] : res[l][16*e+:16];
      end
    end
    return u;
  endfunction

  function automatic logic [NU-1:0] owned(logic two16, logic lc, logic [1:0] pnum);
    logic [NU-1:0] o;
    for (int n = 0; n < NU; n++) begin
      o[n] = unit_pass(two16, lc, NL == 1, 1'((n / 4) % 2), 2'(n % 4)) == pnum;
    end
    return o;
  endfunction

  assign res8_units   = units_of(ln_res_x, is_two_pass(r8.fmt, r8.widen));
  assign early7_units = units_of(ln_early_res, is_two_pass(r7.fmt, r7.widen));
  assign own7         = owned(is_two_pass(r7.fmt, r7.widen), r7.lc, r7.pnum);
  assign own8         = owned(is_two_pass(r8.fmt, r8.widen), r8.lc, r8.pnum);

  always_comb begin
    logic [BW-1:0] e;
    logic [BW-1:0] f;
    e = ln_early_res;
    f = ln_res_x;
    if (r7.pass_b) begin
      for (int n = 0; n < NU; n++) begin
        e[16*n+:16] = own7[n] ? early7_units[16*n+:16] : mrg_q[r7.hidx][16*n+:16];
      end
    end
    if (r8.pass_b) begin
      for (int n = 0; n < NU; n++) begin
        f[16*n+:16] = own8[n] ? res8_units[16*n+:16] : mrg_q[r8.hidx][16*n+:16];
      end
    end
    for (int l = 0; l < NL; l++) lane_we[l] = |r8.act16[4*l+:4];
    early_beat = tail_merge(e, old_q[7], r7.act16);
    final_beat = tail_merge(f, old_q[8], r8.act16);
  end

  // Half results of a 16-bit first pass at C7 (early) and C8 for this pipe's
  // own operand stage: elements 0 and 1 of every lane word, tail-merged; the
  // upper half of each word keeps the old value.
  always_comb begin
    logic [BW-1:0] he;
    logic [BW-1:0] hf;
    for (int l = 0; l < NL; l++) begin
      he[64*l+:64] = {old_q[7][64*l+32+:32], ln_early_res[l][47:32], ln_early_res[l][15:0]};
      hf[64*l+:64] = {old_q[8][64*l+32+:32], ln_res_x[l][47:32], ln_res_x[l][15:0]};
    end
    half_valid[0] = st_valid_q[7] && r7.wr && r7.pass_a && !r7.lc && !ctl.flush;
    half_valid[1] = st_valid_q[8] && r8.wr && r8.pass_a && !r8.lc && !ctl.flush;
    half_slot[0]  = r7.wr_slot;
    half_slot[1]  = r8.wr_slot;
    half_par[0]   = r7.wr_par;
    half_par[1]   = r8.wr_par;
    half_data[0]  = tail_merge(he, old_q[7], r7.act16);
    half_data[1]  = tail_merge(hf, old_q[8], r8.act16);
  end

  always_ff @(posedge clk) begin
    if (st_valid_q[8] && (r8.prem != '0)) begin
      for (int n = 0; n < NU; n++) begin
        if (own8[n]) mrg_q[r8.hidx][16*n+:16] <= res8_units[16*n+:16];
      end
    end
  end

  logic wr_step;

  assign wr_step = st_valid_q[8] && r8.wr && (r8.prem == '0);

  // From the stage record, without the flush: the writeback network grants
  // nothing in a flush cycle, and the flush clears the stage.
  assign wr.req = wr_step;
  assign wr.slot = r8.wr_slot;
  assign wr.par = r8.wr_par;
  assign wr.tag = r8.tag;
  assign wr.wdata = final_beat;
  assign wr.lane_we = lane_we;

  assign fwd_final.valid = wr_step && !ctl.flush;
  assign fwd_final.slot = r8.wr_slot;
  assign fwd_final.par = r8.wr_par;
  assign fwd_final.data = final_beat;
  assign fwd_final.lane_we = lane_we;

  assign fwd_early.valid = st_valid_q[7] && r7.wr && (r7.prem == '0) && (r7.fmt != FMT_FP64) &&
      !ctl.flush;
  assign fwd_early.slot = r7.wr_slot;
  assign fwd_early.par = r7.wr_par;
  assign fwd_early.data = early_beat;
  always_comb begin
    for (int l = 0; l < NL; l++) fwd_early.lane_we[l] = |r7.act16[4*l+:4];
  end

  // ---------------------------------------------------------------------------
  // C8: flags, lowest trapping element, completion (ogv_fma_cpl)
  // ---------------------------------------------------------------------------
  // Units whose flags count: all but the units of a reduction step whose
  // results the tree order does not use (decoded from the record's flops).
  logic [ogv_fma_red_pkg::RED_MAX_NU-1:0] c8_fen;

  assign c8_fen = ogv_fma_red_pkg::flag_units(r8.red);

  ogv_fma_cpl #(
      .CFG(CFG)
  ) u_cpl (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .flush_i       (ctl.flush),
      .c8_valid_i    (st_valid_q[8]),
      .c8_pass_b_i   (r8.pass_b),
      .c8_pnum_i     (r8.pnum),
      .c8_prem_i     (r8.prem),
      .c8_lc_i       (r8.lc),
      .c8_hidx_i     (r8.hidx),
      .c8_last_i     (r8.last),
      .c8_tag_i      (r8.tag),
      .c8_fmt_i      (r8.fmt),
      .c8_widen_i    (r8.widen),
      .c8_act16_i    (r8.act16),
      .c8_fen_i      (c8_fen[NU-1:0]),
      .c8_trap_en_i  (r8.trap_en),
      .c8_elem_base_i(r8.elem_base),
      .c8_ue_i       (r8.ue),
      .c8_red_i      (r8.red.red),
      .c8_red_nv_i   (r8.red_nv),
      .ln_flags_i    (ln_flags),
      .ln_res_err_i  (ln_res_err),
      .beat_lc_i     (beat_lc),
      .cpl_valid_o   (cpl.valid),
      .cpl_o         (cpl.cpl),
      .lc_end_o      (lc_end_o)
  );


endmodule
