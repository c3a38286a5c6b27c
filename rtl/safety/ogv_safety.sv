// ogv_safety: safety manager.
// Function : collects fault reports (residue checkers [NRES], VRF ECC
//            corrected/uncorrectable, command watchdog, AXI timeout, lane
//            compare), keeps a sticky syndrome bit and an 8-bit saturating
//            counter per source, the first error since the syndrome was last
//            all clear, a residue counter per block code, and the fault level
//            (the highest level of the sources whose syndrome bit is set: held
//            until software clears them).
//            Requests the fault interrupt on every reporting cycle and turns
//            an injection write into a one-shot inject_o. Keeps the
//            lane-compare diagnostic's state (armed, running, result), its
//            last result and its pass counter.
// Latency  : a report in cycle t sets syndrome, counter, first error and
//            fault_level_o in t+1 and pulses the interrupt request in t+1.
// Handshake: fault ports are valid-only (always accepted); register-block
//            controls are one-cycle pulses.
module ogv_safety #(
    parameter ogv_pkg::cfg_t CFG  = ogv_pkg::CFG_EDGE,
    parameter int unsigned   NRES = 1
) (
    // clock and reset
    input  logic                     clk,
    input  logic                     rst_ni,
    // fault reports
           ogv_fault_if.dst          residue      [NRES],
           ogv_fault_if.dst          ecc_ce,
           ogv_fault_if.dst          ecc_ue,
           ogv_fault_if.dst          wdog,
           ogv_fault_if.dst          axi_tmo,
           ogv_fault_if.dst          lane_cmp,
    // register block
           ogv_safety_regs_if.safety regs,
    // lane-compare diagnostic: armed to issue; taken, diagnosed, ended, flush
    output logic                     lc_armed_o,
    input  logic                     lc_take_i,
    input  logic                     lc_diag_i,
    input  logic                     lc_end_i,
    input  ogv_safety_pkg::lc_res_t  lc_res_i,
    input  logic                     lc_flush_i,
    // to the units: one-shot error injection
    output ogv_safety_pkg::inject_t  inject_o,
    // to the SoC safety controller (registered)
    output ogv_pkg::fault_level_e    fault_level_o
);

  import ogv_pkg::*;

  localparam int unsigned NS = NFSRC;
  localparam int unsigned CW = ogv_safety_pkg::CNT_W;
  localparam int unsigned RES_IDX_W = (NRES > 1) ? $clog2(NRES) : 1;
  localparam logic [CW-1:0] CNT_MAX = '1;

  if (NRES < 1) begin : g_chk
    $fatal(1, "ogv_safety: NRES must be at least 1");
  end
  if (!cfg_legal(CFG)) begin : g_chk_cfg
    $fatal(1, "ogv_safety: illegal configuration");
  end

  // ---------------------------------------------------------------------------
  // Reports of this cycle, per source
  // ---------------------------------------------------------------------------
  logic        [     NRES-1:0] res_valid;
  fault_info_t [     NRES-1:0] res_info;
  logic        [     NRES-1:0] res_gnt_unused;
  logic        [RES_IDX_W-1:0] res_idx;
  logic                        res_any;
  logic        [       NS-1:0] rep;  // source reported this cycle
  fault_info_t [       NS-1:0] rep_info;  // its report (residue: lowest port)

  for (genvar r = 0; r < NRES; r++) begin : g_res
    assign res_valid[r] = residue[r].valid;
    assign res_info[r]  = residue[r].info;
  end

  // Several residue checkers may report in one cycle: the lowest index is
  // recorded as the first error; the counter counts reporting cycles.
  ogv_arb_fixed #(
      .N(NRES)
  ) u_res_pick (
      .req_i      (res_valid),
      .gnt_o      (res_gnt_unused),
      .gnt_idx_o  (res_idx),
      .gnt_valid_o(res_any)
  );

  always_comb begin
    rep                     = '0;
    rep_info                = '0;
    rep[FSRC_RESIDUE]       = res_any;
    rep[FSRC_ECC_CE]        = ecc_ce.valid;
    rep[FSRC_ECC_UE]        = ecc_ue.valid;
    rep[FSRC_WATCHDOG]      = wdog.valid;
    rep[FSRC_AXI_TMO]       = axi_tmo.valid;
    rep[FSRC_LANE_CMP]      = lane_cmp.valid;
    rep_info[FSRC_RESIDUE]  = res_info[res_idx];
    rep_info[FSRC_ECC_CE]   = ecc_ce.info;
    rep_info[FSRC_ECC_UE]   = ecc_ue.info;
    rep_info[FSRC_WATCHDOG] = wdog.info;
    rep_info[FSRC_AXI_TMO]  = axi_tmo.info;
    rep_info[FSRC_LANE_CMP] = lane_cmp.info;
    // The source field names the port, whatever the checker put there.
    for (int unsigned s = 0; s < NS; s++) rep_info[s].src = fault_src_e'(s);
  end

  // ---------------------------------------------------------------------------
  // Syndrome: sticky per source; a report wins over a clear in the same cycle
  // ---------------------------------------------------------------------------
  logic [NS-1:0] synd_q;
  logic [NS-1:0] synd_d;

  always_comb begin
    synd_d = synd_q;
    if (regs.synd_clr) synd_d = synd_d & ~regs.synd_clr_mask;
    synd_d = synd_d | rep;
  end

  // ---------------------------------------------------------------------------
  // First error: the first report after the syndrome was all clear; when
  // several sources report in that cycle, the lowest source index.
  // ---------------------------------------------------------------------------
  ogv_safety_pkg::first_err_t                  first_q;
  ogv_safety_pkg::first_err_t                  first_d;
  logic                       [        NS-1:0] rep_gnt_unused;
  logic                       [$clog2(NS)-1:0] rep_idx;
  logic                                        rep_any;

  ogv_arb_fixed #(
      .N(NS)
  ) u_first_pick (
      .req_i      (rep),
      .gnt_o      (rep_gnt_unused),
      .gnt_idx_o  (rep_idx),
      .gnt_valid_o(rep_any)
  );

  always_comb begin
    first_d = first_q;
    // Re-armed when a clear leaves no syndrome bit set.
    if (regs.synd_clr && ((synd_q & ~regs.synd_clr_mask) == '0)) first_d.valid = 1'b0;
    if (rep_any && !first_d.valid) begin
      first_d.valid = 1'b1;
      first_d.info  = rep_info[rep_idx];
    end
  end

  // ---------------------------------------------------------------------------
  // Counters: +1 per reporting cycle, saturating at 255, cleared by software
  // ---------------------------------------------------------------------------
  logic [NS-1:0][CW-1:0] cnt_q;
  logic [NS-1:0][CW-1:0] cnt_d;

  always_comb begin
    cnt_d = cnt_q;
    for (int unsigned s = 0; s < NS; s++) begin
      if (regs.cnt_clr && (regs.cnt_clr_idx == 3'(s))) cnt_d[s] = '0;
      if (rep[s] && (cnt_d[s] != CNT_MAX)) cnt_d[s] = cnt_d[s] + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Residue counters per block code: +1 per cycle in which a residue port of
  // that block reports
  // ---------------------------------------------------------------------------
  localparam int unsigned NB = NRBLK;

  logic [NB-1:0]         rblk;  // block b reported this cycle
  logic [NB-1:0][CW-1:0] rcnt_q;
  logic [NB-1:0][CW-1:0] rcnt_d;

  always_comb begin
    rblk = '0;
    for (int unsigned r = 0; r < NRES; r++) begin
      for (int unsigned b = 0; b < NB; b++) begin
        if (res_valid[r] && (res_info[r].block == res_block_e'(b))) rblk[b] = 1'b1;
      end
    end
  end

  always_comb begin
    rcnt_d = rcnt_q;
    for (int unsigned b = 0; b < NB; b++) begin
      if (regs.rcnt_clr && (regs.rcnt_clr_idx == 4'(b))) rcnt_d[b] = '0;
      if (rblk[b] && (rcnt_d[b] != CNT_MAX)) rcnt_d[b] = rcnt_d[b] + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Fault level: highest level among the set syndrome bits
  // ---------------------------------------------------------------------------
  fault_level_e level_d;
  fault_level_e level_q;

  always_comb begin
    level_d = FLVL_NONE;
    for (int unsigned s = 0; s < NS; s++) begin
      if (synd_d[s] && (ogv_safety_pkg::src_level(fault_src_e'(s)) > level_d)) begin
        level_d = ogv_safety_pkg::src_level(fault_src_e'(s));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Injection: one-shot pulse per arming write
  // ---------------------------------------------------------------------------
  logic                    inj_valid_q;
  ogv_safety_pkg::inject_t inj_fields_q;  // valid field unused
  logic                    irq_req_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      synd_q      <= '0;
      first_q     <= '0;
      cnt_q       <= '0;
      rcnt_q      <= '0;
      level_q     <= FLVL_NONE;
      inj_valid_q <= 1'b0;
      irq_req_q   <= 1'b0;
    end else begin
      synd_q      <= synd_d;
      first_q     <= first_d;
      cnt_q       <= cnt_d;
      rcnt_q      <= rcnt_d;
      level_q     <= level_d;
      inj_valid_q <= regs.inj_wr;
      irq_req_q   <= |rep;
    end
  end

  // Injection fields, loaded with each arming write (reset so that inject_o
  // is fully known after reset).
  always_ff @(posedge clk) begin
    if (!rst_ni) inj_fields_q <= '0;
    else if (regs.inj_wr) inj_fields_q <= regs.inj;
  end

  always_comb begin
    inject_o       = inj_fields_q;
    inject_o.valid = inj_valid_q;
  end
  assign regs.irq_req  = irq_req_q;
  assign fault_level_o = level_q;
  assign regs.synd     = synd_q;
  assign regs.first    = first_q;
  assign regs.level    = level_q;
  assign regs.cnt      = cnt_q;
  assign regs.rcnt     = rcnt_q;

  // ---------------------------------------------------------------------------
  // Lane-compare diagnostic state and status
  // ---------------------------------------------------------------------------
  ogv_safety_pkg::lc_state_e lc_state_q;
  ogv_safety_pkg::lc_state_e lc_state_d;
  logic                      lc_done_q;
  logic                      lc_done_d;
  logic                      lc_mis_q;  // last diagnostic mismatched (RUN: so far)
  logic                      lc_mis_d;
  logic                      lc_nd_q;  // last instruction taken not diagnosed
  logic                      lc_nd_d;

  always_comb begin
    lc_state_d = lc_state_q;
    lc_done_d  = lc_done_q;
    lc_mis_d   = lc_mis_q;
    lc_nd_d    = lc_nd_q;
    case (lc_state_q)
      ogv_safety_pkg::LC_IDLE: begin
        if (regs.lc_arm) begin
          lc_state_d = ogv_safety_pkg::LC_ARMED;
          lc_done_d  = 1'b0;
          lc_mis_d   = 1'b0;
          lc_nd_d    = 1'b0;
        end
      end
      ogv_safety_pkg::LC_ARMED: begin
        if (lc_take_i && lc_diag_i) begin
          lc_state_d = ogv_safety_pkg::LC_RUN;
        end else if (lc_take_i) begin
          lc_state_d = ogv_safety_pkg::LC_IDLE;
          lc_done_d  = 1'b1;
          lc_nd_d    = 1'b1;
        end
      end
      ogv_safety_pkg::LC_RUN: begin
        if (lane_cmp.valid) lc_mis_d = 1'b1;
        if (lc_end_i) begin
          lc_state_d = ogv_safety_pkg::LC_IDLE;
          lc_done_d  = 1'b1;
        end else if (lc_flush_i) begin
          lc_state_d = ogv_safety_pkg::LC_IDLE;
        end
      end
      default: lc_state_d = ogv_safety_pkg::LC_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      lc_state_q <= ogv_safety_pkg::LC_IDLE;
      lc_done_q  <= 1'b0;
      lc_mis_q   <= 1'b0;
      lc_nd_q    <= 1'b0;
    end else begin
      lc_state_q <= lc_state_d;
      lc_done_q  <= lc_done_d;
      lc_mis_q   <= lc_mis_d;
      lc_nd_q    <= lc_nd_d;
    end
  end

  assign lc_armed_o = (lc_state_q == ogv_safety_pkg::LC_ARMED);

  // Last result: taken at the end of a diagnostic, cleared when arming.
  logic lc_fin;  // a diagnosed instruction completes
  logic lc_clean;  // ... and no pass mismatched
  ogv_safety_pkg::lc_last_t lc_last_q;
  logic [ogv_safety_pkg::LC_PCNT_W-1:0] lc_pcnt_q;

  assign lc_fin   = (lc_state_q == ogv_safety_pkg::LC_RUN) && lc_end_i;
  assign lc_clean = lc_fin && !lc_mis_q && !lane_cmp.valid;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      lc_last_q <= '0;
    end else if (lc_fin) begin
      lc_last_q.valid <= 1'b1;
      lc_last_q.res   <= lc_res_i;
    end else if (regs.lc_arm && (lc_state_q == ogv_safety_pkg::LC_IDLE)) begin
      lc_last_q <= '0;
    end
  end

  // Pass counter: a clear in the cycle of an increment leaves 1.
  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      lc_pcnt_q <= '0;
    end else if (regs.lc_cnt_clr) begin
      lc_pcnt_q <= ogv_safety_pkg::LC_PCNT_W'(lc_clean);
    end else if (lc_clean && !(&lc_pcnt_q)) begin
      lc_pcnt_q <= lc_pcnt_q + 1'b1;
    end
  end

  assign regs.lc_last    = lc_last_q;
  assign regs.lc_passcnt = lc_pcnt_q;

  always_comb begin
    regs.lc_status                              = '0;
    regs.lc_status[ogv_safety_pkg::LC_BUSY]     = (lc_state_q != ogv_safety_pkg::LC_IDLE);
    regs.lc_status[ogv_safety_pkg::LC_DONE]     = lc_done_q;
    regs.lc_status[ogv_safety_pkg::LC_MISMATCH] = lc_mis_q;
    regs.lc_status[ogv_safety_pkg::LC_NOT_DIAG] = lc_nd_q;
  end

endmodule
