// ogv_fma_cpl: completion of an FMA pipe at C8.
// Function : keeps the flags and residue errors of the earlier passes of a
//            beat per hold index; collects the flags of the active elements
//            of a beat (each unit from the pass that computed it: a 16-bit
//            beat from both passes, a lane-compare beat from the written
//            copy; a reduction step: the units of its combines, c8_fen_i)
//            and its lowest trapping element; accumulates flags, the
//            lowest trapping element, ECC, residue and lane-compare machine
//            checks over the beats of an instruction and registers the
//            completion after its last beat (a machine check reports no
//            flags; cause order ECC, residue, lane compare, FP trap).
// Latency  : cpl_valid_o one cycle after the last beat's last pass at C8.
// Handshake: cpl valid only (never stalls); flush_i clears the accumulation
//            and withdraws the completion; lc_end_o stays with a flush.
module ogv_fma_cpl #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NL  = CFG.nlanes,
    localparam int unsigned   NU  = 4 * NL              // 16-bit units per beat
) (
    // clock, reset, flush
    input  logic                                            clk,
    input  logic                                            rst_ni,
    input  logic                                            flush_i,
    // C8 step record
    input  logic                                            c8_valid_i,
    input  logic                                            c8_pass_b_i,
    input  logic             [                    1:0]      c8_pnum_i,
    input  logic             [                    1:0]      c8_prem_i,
    input  logic                                            c8_lc_i,
    input  logic                                            c8_hidx_i,
    input  logic                                            c8_last_i,
    input  ogv_pkg::tag_t                                   c8_tag_i,
    input  ogv_pkg::fp_fmt_e                                c8_fmt_i,
    input  logic                                            c8_widen_i,
    input  logic             [                 NU-1:0]      c8_act16_i,
    // units whose flags count (a reduction step: the units of its combines)
    input  logic             [                 NU-1:0]      c8_fen_i,
    input  ogv_pkg::flags_t                                 c8_trap_en_i,
    input  logic             [ogv_pkg::ELEM_IDX_W-1:0]      c8_elem_base_i,
    input  logic                                            c8_ue_i,
    input  logic                                            c8_red_i,
    input  logic                                            c8_red_nv_i,
    // lane flags, residue errors and the lane-compare mismatch of the beat
    input  ogv_pkg::flags_t  [                 NL-1:0][1:0] ln_flags_i,
    input  logic             [                 NL-1:0]      ln_res_err_i,
    input  logic                                            beat_lc_i,
    // completion report; completion of a diagnosed instruction
    output logic                                            cpl_valid_o,
    output ogv_pkg::cpl_t                                   cpl_o,
    output logic                                            lc_end_o
);

  import ogv_pkg::*;

  if (!ogv_pkg::cfg_legal(CFG)) begin : g_chk
    $fatal(1, "ogv_fma_cpl: illegal configuration");
  end

  // ---------------------------------------------------------------------------
  // C8: flags, lowest trapping element, completion
  // ---------------------------------------------------------------------------
  flags_t [        NU-1:0]         uflags;  // flags of the element starting at each unit
  logic   [        NU-1:0]         ustart;  // unit starts an active element
  logic   [           1:0]         ushift;  // log2(element width / 16)
  flags_t                          beat_flags;
  logic                            beat_trap;
  logic   [ELEM_IDX_W-1:0]         beat_elem;
  logic                            acc_valid_q;
  flags_t                          acc_flags_q;
  logic                            acc_trap_q;
  logic                            acc_mcheck_q;
  logic                            acc_res_q;
  logic   [ELEM_IDX_W-1:0]         acc_elem_q;
  logic                            cpl_valid_q;
  cpl_t                            cpl_q;

  // Flags of the units computed by the earlier passes of a multi-pass beat
  // and their residue errors, per hold index (ogv_issue_pkg::unit_pass).
  flags_t [           1:0][NU-1:0] uflags_h_q;
  logic   [           1:0]         res_err_h_q;
  flags_t [        NU-1:0]         uflags_live;  // flags of this pass per unit
  logic   [        NU-1:0]         own;  // unit computed by this pass
  logic                            two16;

  assign two16 = (c8_fmt_i == FMT_FP16 || c8_fmt_i == FMT_BF16) && !c8_widen_i;

  always_comb begin
    if (c8_fmt_i == FMT_FP64) ushift = 2'd2;
    else if (c8_fmt_i == FMT_FP32 || c8_widen_i) ushift = 2'd1;
    else ushift = 2'd0;
    for (int n = 0; n < NU; n++) begin
      int l;
      int u4;
      l  = n >> 2;
      u4 = n & 3;
      case (ushift)
        2'd2:    uflags_live[n] = ln_flags_i[l][0];
        2'd1:    uflags_live[n] = ln_flags_i[l][u4/2];
        default: uflags_live[n] = ln_flags_i[l][u4%2];
      endcase
      own[n]    = ogv_issue_pkg::unit_pass(two16, c8_lc_i, NL == 1, 1'(l % 2), 2'(u4)) == c8_pnum_i;
      // A later pass takes the units of the earlier passes from the hold.
      uflags[n] = (c8_pass_b_i && !own[n]) ? uflags_h_q[c8_hidx_i][n] : uflags_live[n];
      ustart[n] = c8_act16_i[n] && c8_fen_i[n] && ((n & ((1 << ushift) - 1)) == 0);
    end
  end

  always_ff @(posedge clk) begin
    if (c8_valid_i && (c8_prem_i != '0)) begin
      for (int n = 0; n < NU; n++) begin
        if (own[n]) uflags_h_q[c8_hidx_i][n] <= uflags_live[n];
      end
      res_err_h_q[c8_hidx_i] <= (|ln_res_err_i) || (c8_pass_b_i && res_err_h_q[c8_hidx_i]);
    end
  end

  always_comb begin
    beat_flags = '0;
    for (int n = 0; n < NU; n++) begin
      if (ustart[n]) beat_flags = beat_flags | uflags[n];
    end
  end

  // Lowest trapping element of the beat. The element index of every unit and
  // its order against the accumulated lowest element are formed beside the
  // flags (from the step record and the accumulation register); the unit
  // flags and the trap-enable match then only select among them, through a
  // balanced tree that prefers the lower unit, so that no adder or
  // comparator follows the flag match.
  localparam int unsigned TL = (NU > 1) ? $clog2(NU) : 1;  // tree levels
  localparam int unsigned NUP = 1 << TL;

  logic [NU-1:0]                 utrap;  // unit starts an active trapping element
  logic [NU-1:0][ELEM_IDX_W-1:0] uelem;  // element index of the unit
  logic [NU-1:0]                 ubelow;  // accumulated lowest element is below it
  logic                          beat_below;  // acc_elem_q < beat_elem

  always_comb begin
    for (int n = 0; n < NU; n++) begin
      utrap[n]  = ustart[n] && ((uflags[n] & c8_trap_en_i) != '0);
      uelem[n]  = c8_elem_base_i + ELEM_IDX_W'(n >> ushift);
      ubelow[n] = acc_elem_q < uelem[n];
    end
  end

  for (genvar t = 0; t <= TL; t++) begin : g_trap_lvl
    localparam int unsigned NN = NUP >> t;
    logic [NN-1:0]                 v;
    logic [NN-1:0][ELEM_IDX_W-1:0] e;
    logic [NN-1:0]                 b;
    if (t == 0) begin : g_leaf
      for (genvar n = 0; n < NN; n++) begin : g_n
        if (n < NU) begin : g_unit
          assign v[n] = utrap[n];
          assign e[n] = uelem[n];
          assign b[n] = ubelow[n];
        end else begin : g_pad
          assign v[n] = 1'b0;
          assign e[n] = '0;
          assign b[n] = 1'b0;
        end
      end
    end else begin : g_node
      for (genvar n = 0; n < NN; n++) begin : g_n
        logic lo;
        assign lo   = g_trap_lvl[t-1].v[2*n];
        assign v[n] = lo || g_trap_lvl[t-1].v[2*n+1];
        assign e[n] = lo ? g_trap_lvl[t-1].e[2*n] : g_trap_lvl[t-1].e[2*n+1];
        assign b[n] = lo ? g_trap_lvl[t-1].b[2*n] : g_trap_lvl[t-1].b[2*n+1];
      end
    end
  end

  assign beat_trap  = g_trap_lvl[TL].v[0];
  assign beat_elem  = g_trap_lvl[TL].e[0];  // used only with beat_trap
  assign beat_below = g_trap_lvl[TL].b[0];

  logic                    done_step;  // a step that closes a beat reaches C8
  flags_t                  sum_flags;
  logic                    sum_trap;
  logic                    sum_mcheck;
  logic                    sum_res;
  logic   [ELEM_IDX_W-1:0] sum_elem;
  logic                    beat_res;  // residue error on this beat (any pass)
  logic                    sum_lc;
  logic                    acc_lc_q;
  logic                    cpl_lc_q;  // the completion is a diagnosed instruction's

  assign done_step = c8_valid_i && (c8_prem_i == '0);
  assign beat_res  = (|ln_res_err_i) || (c8_pass_b_i && res_err_h_q[c8_hidx_i]);

  // Beats of one instruction reach C8 in launch order, instructions too, but
  // a widening instruction's beats are not in element order: keep the minimum.
  always_comb begin
    logic prev;
    prev       = acc_valid_q;
    // A reduction compare's invalid flag joins the step's flags.
    sum_flags  = (prev ? acc_flags_q : '0) | beat_flags | (flags_t'(c8_red_nv_i) << FLAG_NV);
    sum_res    = (prev && acc_res_q) || beat_res;
    sum_lc     = (prev && acc_lc_q) || beat_lc_i;
    sum_mcheck = (prev && acc_mcheck_q) || c8_ue_i;
    sum_trap   = (prev && acc_trap_q) || beat_trap || (c8_red_nv_i && c8_trap_en_i[FLAG_NV]);
    sum_elem   = beat_elem;
    if (prev && acc_trap_q && (!beat_trap || beat_below)) sum_elem = acc_elem_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      acc_valid_q <= 1'b0;
      cpl_valid_q <= 1'b0;
    end else begin
      cpl_valid_q <= done_step && c8_last_i;
      if (done_step) acc_valid_q <= !c8_last_i;
    end
  end

  always_ff @(posedge clk) begin
    if (done_step) begin
      acc_flags_q  <= sum_flags;
      acc_trap_q   <= sum_trap;
      acc_mcheck_q <= sum_mcheck;
      acc_res_q    <= sum_res;
      acc_lc_q     <= sum_lc;
      acc_elem_q   <= sum_elem;
    end
    if (done_step && c8_last_i) begin
      cpl_q.tag <= c8_tag_i;
      cpl_lc_q <= c8_lc_i;
      // A machine check reports no flags: the computation is not trusted.
      cpl_q.flags <= (sum_mcheck || sum_res || sum_lc) ? '0 : sum_flags;
      cpl_q.trap <= sum_trap && !sum_mcheck && !sum_res && !sum_lc;
      cpl_q.mcheck <= sum_mcheck || sum_res || sum_lc;
      // An uncorrectable operand error precedes a residue error, which
      // precedes a lane-compare mismatch.
      cpl_q.cause  <= sum_mcheck ? CAUSE_ECC_UE : (sum_res ? CAUSE_RESIDUE :
          (sum_lc ? CAUSE_LANE_CMP : (sum_trap ? CAUSE_FP : CAUSE_NONE)));
      // A reduction reports element 0 (its flags are those of every add).
      cpl_q.elem <= (sum_trap && !sum_mcheck && !sum_res && !sum_lc && !c8_red_i) ? sum_elem : '0;
      cpl_q.result <= '0;
    end
  end

  assign cpl_valid_o = cpl_valid_q && !flush_i;
  // Completion of a diagnosed instruction, also when the flush withdraws cpl.
  assign lc_end_o    = cpl_valid_q && cpl_lc_q;
  assign cpl_o       = cpl_q;

endmodule
