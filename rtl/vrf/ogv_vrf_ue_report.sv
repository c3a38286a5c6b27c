// ogv_vrf_ue_report: the VRF's ECC_UE fault report, one report per reading
// instruction, counted.
// Function : per completion-queue index a "reported" bit: cleared by an
//            allocation of that index (alloc_i), set when a read of that tag
//            (live_i: an instruction read, not orphaned) returns an
//            uncorrectable lane word; the allocation wins. A bank read port
//            makes a new report when its read returns an uncorrectable lane
//            word, is live, its tag's bit is clear and no lower port makes the
//            report for the same tag; a scrubber walk read with an
//            uncorrectable lane word and a restore's report (hb_valid_i) are
//            one new report each. A cycle with new reports emits one with that
//            cycle's info (the lowest uncorrectable lane among its sources;
//            sub = 1 when the walk read is the only source) and adds the
//            others to a saturating pending count; a cycle without one emits a
//            pending report, with the info of the last cycle that had new ones.
// Latency  : inputs in C1 (the read's data cycle); valid_o, lane_o, sub_o in
//            C2 from flops. The new-report flags are registered in C1 and
//            counted in C2, so the uncorrectable decode meets only the flag
//            logic; a first report always leaves in C2.
// Handshake: none (valid-only report; the safety manager always accepts).
module ogv_vrf_ue_report #(
    parameter  ogv_pkg::cfg_t CFG   = ogv_pkg::CFG_EDGE,
    parameter  int unsigned   NPORT = 8,
    localparam int unsigned   NL    = CFG.nlanes,
    localparam int unsigned   NCQ   = CFG.cq_depth,
    localparam int unsigned   IW    = (NCQ > 1) ? $clog2(NCQ) : 1,
    localparam int unsigned   LIW   = ogv_vrf_pkg::LANE_IDX_W
) (
    // clock and reset
    input  logic                     clk,
    input  logic                     rst_ni,
    // completion-queue allocation (valid && ready) and its index
    input  logic                     alloc_i,
    input  logic [   IW-1:0]         alloc_idx_i,
    // C1 per bank read port: live read (registered), its tag index
    // (registered) and its uncorrectable lanes (decode, late in the cycle)
    input  logic [NPORT-1:0]         live_i,
    input  logic [NPORT-1:0][IW-1:0] idx_i,
    input  logic [NPORT-1:0][NL-1:0] ue_i,
    // C1: uncorrectable lanes of a scrubber walk read
    input  logic [   NL-1:0]         walk_ue_i,
    // a history restore's report and its lane
    input  logic                     hb_valid_i,
    input  logic [  LIW-1:0]         hb_lane_i,
    // ECC_UE report (C2)
    output logic                     valid_o,
    output logic [  LIW-1:0]         lane_o,
    output logic                     sub_o
);

  // Report sources: the bank read ports, the walk read, the restore.
  localparam int unsigned NSRC = NPORT + 2;
  localparam int unsigned SRC_WALK = NPORT;
  localparam int unsigned SRC_HB = NPORT + 1;
  // Pending reports: one per completion-queue entry (each instruction reports
  // once between allocations) plus one cycle with every source reporting.
  localparam int unsigned PEND_W = $clog2(NCQ + NSRC + 1);
  localparam int unsigned CNT_W = $clog2(NSRC + 1);
  localparam int unsigned LW = (NL > 1) ? $clog2(NL) : 1;

  if (NPORT < 1 || NCQ < 2 || (1 << IW) != NCQ || NL > (1 << LIW)) begin : g_chk
    $fatal(1, "ogv_vrf_ue_report: NPORT >= 1, cq_depth a power of two, lanes within LANE_IDX_W");
  end

  // ---------------------------------------------------------------------------
  // Early in C1 (registered tags and the record): eligible ports (live, tag not
  // yet reported) and, per port, the lower eligible ports of the same tag.
  // ---------------------------------------------------------------------------
  logic [  NCQ-1:0]            rec_q;
  logic [NPORT-1:0]            elig;
  logic [NPORT-1:0][NPORT-1:0] lower_same;
  logic [NPORT-1:0][  NCQ-1:0] idx_oh;

  always_comb begin
    for (int unsigned j = 0; j < NPORT; j++) begin
      elig[j] = live_i[j] && !rec_q[idx_i[j]];
      for (int unsigned x = 0; x < NCQ; x++) idx_oh[j][x] = live_i[j] && (idx_i[j] == IW'(x));
    end
    for (int unsigned j = 0; j < NPORT; j++) begin
      for (int unsigned i = 0; i < NPORT; i++) begin
        lower_same[j][i] = (i < j) && elig[i] && (idx_i[i] == idx_i[j]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Late in C1 (the decoders' ue): new reports, the record's sets, the lanes.
  // ---------------------------------------------------------------------------
  logic [NPORT-1:0] hit;
  logic [NPORT-1:0] rd_new;
  logic [ NSRC-1:0] src_new;
  logic             any_rd;
  logic             any_new;
  logic [  NCQ-1:0] rec_set;
  logic [  NCQ-1:0] rec_clr;
  logic [   NL-1:0] rd_lanes;
  logic [   NL-1:0] hb_lanes;
  logic [   NL-1:0] lane_req;
  logic [   LW-1:0] lane_idx;
  logic             sub_now;

  always_comb begin
    rd_lanes = '0;
    rec_set  = '0;
    for (int unsigned j = 0; j < NPORT; j++) begin
      hit[j]    = |ue_i[j];
      rd_new[j] = hit[j] && elig[j] && !(|(hit & lower_same[j]));
      rd_lanes  = rd_lanes | (ue_i[j] & {NL{elig[j]}});
      rec_set   = rec_set | (idx_oh[j] & {NCQ{hit[j]}});
    end
    for (int unsigned l = 0; l < NL; l++) begin
      hb_lanes[l] = hb_valid_i && (hb_lane_i == LIW'(l));
    end
    for (int unsigned x = 0; x < NCQ; x++) rec_clr[x] = alloc_i && (alloc_idx_i == IW'(x));
  end

  assign src_new[NPORT-1:0] = rd_new;
  assign src_new[SRC_WALK]  = |walk_ue_i;
  assign src_new[SRC_HB]    = hb_valid_i;
  // The lowest eligible port that hits always makes a report: any_rd (and
  // any_new) need not wait for rd_new.
  assign any_rd             = |(hit & elig);
  assign any_new            = any_rd || (|walk_ue_i) || hb_valid_i;
  assign lane_req           = rd_lanes | walk_ue_i | hb_lanes;
  assign sub_now            = (|walk_ue_i) && !any_rd && !hb_valid_i;

  // Lowest lane: a priority chain over NL bits.
  always_comb begin
    lane_idx = '0;
    for (int l = NL - 1; l >= 0; l--) begin
      if (lane_req[l]) lane_idx = LW'(l);
    end
  end

  // ---------------------------------------------------------------------------
  // C2: count this cycle's new reports (from the flags' flops) into the
  // pending count; one report leaves per cycle.
  // ---------------------------------------------------------------------------
  localparam logic [PEND_W-1:0] PEND_MAX = '1;

  logic [  NSRC-1:0] new_q;
  logic              valid_q;
  logic [PEND_W-1:0] pend_q;
  logic [PEND_W-1:0] pend_d;
  logic [ CNT_W-1:0] new_cnt;
  logic [  PEND_W:0] pend_sum;
  logic [    LW-1:0] lane_q;
  logic              sub_q;

  always_comb begin
    new_cnt = '0;
    for (int unsigned s = 0; s < NSRC; s++) new_cnt = new_cnt + CNT_W'(new_q[s]);
  end

  // valid_q is high exactly when new_q has a flag or pend_q is non-zero, so
  // the sum never goes below zero.
  assign pend_sum = (PEND_W + 1)'(pend_q) + (PEND_W + 1)'(new_cnt) - (PEND_W + 1)'(valid_q);
  assign pend_d   = (pend_sum > (PEND_W + 1)'(PEND_MAX)) ? PEND_MAX : pend_sum[PEND_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      rec_q   <= '0;
      new_q   <= '0;
      valid_q <= 1'b0;
      pend_q  <= '0;
    end else begin
      rec_q   <= (rec_q | rec_set) & ~rec_clr;
      new_q   <= src_new;
      valid_q <= any_new || (pend_d != '0);
      pend_q  <= pend_d;
    end
  end

  always_ff @(posedge clk) begin
    if (any_new) begin
      lane_q <= lane_idx;
      sub_q  <= sub_now;
    end
  end

  assign valid_o = valid_q;
  assign lane_o  = LIW'(lane_q);
  assign sub_o   = sub_q;

endmodule
