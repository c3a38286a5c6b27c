// ogv_vrf_chk: bound assertion checker of ogv_vrf (bound by ogv_vrf_bind).
// Function : FMA read ports: at most one pipe per bank port and cycle, slots in
//            range, orphan low. Shared ports: grant only to a requester of the
//            granting bank, at most one grant per bank (the scrubber's read
//            included), a waiting client holds req, slot and tag and never
//            lowers orphan, and is granted within SH_WAIT_BOUND cycles. ECC_UE,
//            from the client ports and its own per-tag record (cleared by an
//            allocation, set by a live read's uncorrectable word): the reports
//            of each cycle are the tags reading their first uncorrectable word,
//            a walk read and a restore; ecc_ue carries one a cycle, new ones
//            first, with the lowest lane of that cycle's sources. Marks: the
//            per-port sets are, per bank word, the live client reads' and the
//            walk read's uncorrectable lanes (orphaned reads set none).
// Latency  : none (checker only).
// Handshake: observes the read-port req/gnt handshakes and the reports.
module ogv_vrf_chk #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NRF = CFG.nread_fma,
    localparam int unsigned   NFP = CFG.nfma * CFG.nread_fma,
    localparam int unsigned   NSH = ogv_vrf_pkg::NSH,
    localparam int unsigned   NL  = CFG.nlanes,
    localparam int unsigned   NB  = CFG.nbank,
    localparam int unsigned   IW  = $clog2(CFG.cq_depth),
    localparam int unsigned   AW  = $clog2(ogv_pkg::bank_depth(CFG))
) (
    // clock and reset
    input logic                                           clk,
    input logic                                           rst_ni,
    // FMA read ports (flat views inside ogv_vrf)
    input logic                 [NFP-1:0]                 fma_req,
    input ogv_pkg::slot_t       [NFP-1:0]                 fma_slot,
    input logic                 [NFP-1:0]                 fma_bank,
    input logic                 [NFP-1:0][IW-1:0]         fma_idx,
    input logic                 [NFP-1:0]                 fma_orphan,
    input logic                 [NFP-1:0][NL-1:0]         fma_ue,
    // shared read ports
    input logic                 [NSH-1:0]                 sh_req,
    input ogv_pkg::slot_t       [NSH-1:0]                 sh_slot,
    input logic                 [NSH-1:0]                 sh_bank,
    input logic                 [NSH-1:0]                 sh_gnt,
    input ogv_pkg::tag_t        [NSH-1:0]                 sh_tag,
    input logic                 [NSH-1:0]                 sh_orphan,
    input logic                 [NSH-1:0][NL-1:0]         sh_ue,
    // completion-queue allocation
    input logic                                           alloc_valid,
    input logic                                           alloc_ready,
    input logic                 [ IW-1:0]                 alloc_idx,
    // scrubber: read grant per bank, slot, C1 walk read and lanes
    input logic                 [ NB-1:0]                 sc_take,
    input ogv_pkg::slot_t                                 sc_rd_slot,
    input logic                                           sc_walk,
    input logic                 [ NL-1:0]                 sc_ue,
    // the restore's report and the ECC_UE report
    input logic                                           hb_ue_valid,
    input logic                 [    2:0]                 hb_ue_lane,
    input logic                                           ecc_ue_valid,
    input ogv_pkg::fault_info_t                           ecc_ue_info,
    // uncorrectable lanes per bank port that set the marks, and its address
    input logic                 [ NB-1:0][ NRF:0][NL-1:0] ue_rep,
    input logic                 [ NB-1:0][ NRF:0][AW-1:0] raddr_q
);

  localparam int unsigned NFMA = CFG.nfma;
  localparam int unsigned NBANK = CFG.nbank;
  localparam int unsigned NSLOT = ogv_pkg::nslot(CFG);
  localparam int unsigned WAIT_W = $clog2(ogv_vrf_pkg::SH_WAIT_BOUND + 2);

  // Checks are off while rst_ni is low and in the cycle after its release
  // (rst_ni of the previous edge, the $past of the reset input): the design
  // and this checker's counters are then known without any initial value,
  // given a reset that is low for at least one clock edge.
  logic rst_past_q;
  logic chk_off;
  always_ff @(posedge clk) begin
    rst_past_q <= rst_ni;
  end
  assign chk_off = !rst_ni || !rst_past_q;

  // FMA bank ports: one pipe per bank and operand port in a cycle.
  for (genvar b = 0; b < NBANK; b++) begin : g_bank
    for (genvar k = 0; k < NRF; k++) begin : g_port
      logic [NFMA-1:0] users;
      for (genvar p = 0; p < NFMA; p++) begin : g_pipe
        assign users[p] = fma_req[p*NRF+k] && (fma_bank[p*NRF+k] == 1'(b));
      end
      a_fma_port_one_pipe :
      assert property (@(posedge clk) disable iff (chk_off) $onehot0(users))
      else $error("ogv_vrf: two FMA pipes on bank %0d read port %0d", b, k);
    end

    logic [NSH-1:0] sh_in_bank;
    for (genvar c = 0; c < NSH; c++) begin : g_sh
      assign sh_in_bank[c] = sh_gnt[c] && (sh_bank[c] == 1'(b));
    end
    a_sh_gnt_onehot :
    assert property (@(posedge clk) disable iff (chk_off) $onehot0({sc_take[b], sh_in_bank}))
    else $error("ogv_vrf: two shared-port grants in bank %0d", b);
  end

  for (genvar i = 0; i < NFP; i++) begin : g_fma
    a_fma_slot_range :
    assert property (@(posedge clk) disable iff (chk_off) fma_req[i] |-> (32'(fma_slot[i]) < NSLOT))
    else $error("ogv_vrf: FMA read port %0d slot out of range", i);

    a_fma_no_orphan :
    assert property (@(posedge clk) disable iff (chk_off) fma_req[i] |-> !fma_orphan[i])
    else $error("ogv_vrf: FMA read port %0d requests with orphan set", i);
  end

  for (genvar c = 0; c < NSH; c++) begin : g_client
    logic [WAIT_W-1:0] wait_q;

    always_ff @(posedge clk) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else if (sh_req[c] && !sh_gnt[c]) begin
        wait_q <= wait_q + 1'b1;
      end else begin
        wait_q <= '0;
      end
    end

    a_sh_slot_range :
    assert property (@(posedge clk) disable iff (chk_off) sh_req[c] |-> (32'(sh_slot[c]) < NSLOT))
    else $error("ogv_vrf: shared read port %0d slot out of range", c);

    a_sh_gnt_to_req :
    assert property (@(posedge clk) disable iff (chk_off) sh_gnt[c] |-> sh_req[c])
    else $error("ogv_vrf: shared read port %0d granted without a request", c);

    a_sh_hold :
    assert property (@(posedge clk) disable iff (chk_off)
        sh_req[c] && !sh_gnt[c] |=> sh_req[c] && $stable(
        sh_slot[c]
    ) && $stable(
        sh_tag[c]
    ) && !$fell(
        sh_orphan[c]
    ))
    else $error("ogv_vrf: shared read client %0d dropped or changed a waiting request", c);

    a_sh_fair :
    assert property (@(posedge clk) disable iff (chk_off) 32'(wait_q) < ogv_vrf_pkg::SH_WAIT_BOUND)
    else $error("ogv_vrf: shared read client %0d waited %0d cycles", c, wait_q);
  end

  // ---------------------------------------------------------------------------
  // ECC_UE reports from the client ports. Every read as its client sees it:
  // registered at the request (FMA) or grant (shared), its ue in the next
  // cycle. The record holds, per completion-queue index, "a live read of this
  // tag returned an uncorrectable word since the tag's last allocation".
  // ---------------------------------------------------------------------------
  localparam int unsigned NCP = NFP + NSH;  // client ports: FMA first, then shared
  localparam int unsigned NCQ = CFG.cq_depth;
  localparam int unsigned CNT_W = 8;  // the checker's own counts (no saturation)
  localparam int unsigned DEPTH = ogv_pkg::bank_depth(CFG);

  logic           [  NCP-1:0]         cl_rd;  // the client port reads this cycle
  logic           [  NCP-1:0][IW-1:0] cl_idx;
  logic           [  NCP-1:0]         cl_orphan;
  ogv_pkg::slot_t [  NCP-1:0]         cl_slot;
  logic           [  NCP-1:0]         cl_rd_q;
  logic           [  NCP-1:0][IW-1:0] cl_idx_q;
  logic           [  NCP-1:0]         cl_orphan_q;
  ogv_pkg::slot_t [  NCP-1:0]         cl_slot_q;
  logic           [  NCP-1:0][NL-1:0] cl_ue;  // C1: the lanes the client gets as ue
  logic           [  NCQ-1:0]         rec_q;
  logic           [  NCQ-1:0]         tag_ue;  // a live read of the tag returns ue
  logic           [  NCQ-1:0]         tag_first;  // and the tag had not reported
  logic           [   NL-1:0]         exp_lanes;
  logic           [   NL-1:0]         hb_lanes;
  logic                               walk_rep;
  logic           [CNT_W-1:0]         n_new;
  logic           [CNT_W-1:0]         n_new_q;
  logic           [CNT_W-1:0]         pend_q;
  logic                               exp_valid;
  logic           [   NL-1:0]         lanes_q;
  logic                               sub_q;

  for (genvar i = 0; i < NFP; i++) begin : g_cl_fma
    assign cl_rd[i]     = fma_req[i];
    assign cl_idx[i]    = fma_idx[i];
    assign cl_orphan[i] = fma_orphan[i];
    assign cl_slot[i]   = fma_slot[i];
    assign cl_ue[i]     = fma_ue[i];
  end
  for (genvar c = 0; c < NSH; c++) begin : g_cl_sh
    assign cl_rd[NFP+c]     = sh_gnt[c];
    assign cl_idx[NFP+c]    = sh_tag[c].idx[IW-1:0];
    assign cl_orphan[NFP+c] = sh_orphan[c];
    assign cl_slot[NFP+c]   = sh_slot[c];
    assign cl_ue[NFP+c]     = sh_ue[c];
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) cl_rd_q <= '0;
    else cl_rd_q <= cl_rd;
  end
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NCP; i++) begin
      if (cl_rd[i]) begin
        cl_idx_q[i]    <= cl_idx[i];
        cl_orphan_q[i] <= cl_orphan[i];
        cl_slot_q[i]   <= cl_slot[i];
      end
    end
  end

  always_comb begin
    tag_ue    = '0;
    exp_lanes = '0;
    for (int unsigned i = 0; i < NCP; i++) begin
      if (cl_rd_q[i] && !cl_orphan_q[i]) begin
        if (|cl_ue[i]) tag_ue[cl_idx_q[i]] = 1'b1;
        if (!rec_q[cl_idx_q[i]]) exp_lanes = exp_lanes | cl_ue[i];
      end
    end
    tag_first = tag_ue & ~rec_q;
    walk_rep  = sc_walk && (|sc_ue);
    for (int unsigned l = 0; l < NL; l++) hb_lanes[l] = hb_ue_valid && (hb_ue_lane == 3'(l));
    if (walk_rep) exp_lanes = exp_lanes | sc_ue;
    exp_lanes = exp_lanes | hb_lanes;
    n_new     = CNT_W'(walk_rep) + CNT_W'(hb_ue_valid);
    for (int unsigned x = 0; x < NCQ; x++) n_new = n_new + CNT_W'(tag_first[x]);
  end

  // Reports leave one a cycle: a cycle with new ones (registered: the cycle
  // after their C1) and then the pending ones.
  assign exp_valid = (n_new_q != '0) || (pend_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      rec_q   <= '0;
      n_new_q <= '0;
      pend_q  <= '0;
    end else begin
      for (int unsigned x = 0; x < NCQ; x++) begin
        if (alloc_valid && alloc_ready && alloc_idx == IW'(x)) rec_q[x] <= 1'b0;
        else if (tag_ue[x]) rec_q[x] <= 1'b1;
      end
      n_new_q <= n_new;
      pend_q  <= pend_q + n_new_q - CNT_W'(exp_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (n_new != '0) begin
      lanes_q <= exp_lanes;
      sub_q   <= walk_rep && (tag_first == '0) && !hb_ue_valid;
    end
  end

  logic [2:0] exp_lane;
  always_comb begin
    exp_lane = '0;
    for (int l = NL - 1; l >= 0; l--) begin
      if (lanes_q[l]) exp_lane = 3'(l);
    end
  end

  a_ue_report_count :
  assert property (@(posedge clk) disable iff (chk_off) ecc_ue_valid == exp_valid)
  else
    $error(
        "ogv_vrf: ecc_ue valid %0b, expected %0b (new %0d, pending %0d)",
        ecc_ue_valid,
        exp_valid,
        n_new_q,
        pend_q
    );

  ogv_pkg::fault_info_t exp_info;
  always_comb begin
    exp_info      = '0;
    exp_info.src  = ogv_pkg::FSRC_ECC_UE;
    exp_info.lane = exp_lane;
    exp_info.sub  = sub_q;
  end

  a_ue_report_info :
  assert property (@(posedge clk) disable iff (chk_off) ecc_ue_valid |-> ecc_ue_info == exp_info)
  else $error("ogv_vrf: ecc_ue info lane %0d sub %0b", ecc_ue_info.lane, ecc_ue_info.sub);

  a_hb_lane :
  assert property (@(posedge clk) disable iff (chk_off) hb_ue_valid |-> 32'(hb_ue_lane) < NL)
  else $error("ogv_vrf: restore report lane %0d", hb_ue_lane);

  // ---------------------------------------------------------------------------
  // Marks: per bank word, the lanes the bank ports set equal the live client
  // reads' and the walk read's uncorrectable lanes of that word.
  // ---------------------------------------------------------------------------
  ogv_pkg::slot_t sc_slot_q;
  logic           sc_rd_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) sc_rd_q <= 1'b0;
    else sc_rd_q <= |sc_take;
  end
  always_ff @(posedge clk) begin
    if (|sc_take) sc_slot_q <= sc_rd_slot;
  end

  for (genvar b = 0; b < NB; b++) begin : g_mark_bank
    for (genvar w = 0; w < DEPTH; w++) begin : g_word
      logic           [NL-1:0] got;
      logic           [NL-1:0] exp;
      ogv_pkg::slot_t          slot;
      always_comb begin
        slot = ogv_pkg::slot_t'(w * NB + b);
        got  = '0;
        exp  = '0;
        for (int unsigned p = 0; p <= NRF; p++) begin
          if (raddr_q[b][p] == AW'(w)) got = got | ue_rep[b][p];
        end
        for (int unsigned i = 0; i < NCP; i++) begin
          if (cl_rd_q[i] && !cl_orphan_q[i] && cl_slot_q[i] == slot) exp = exp | cl_ue[i];
        end
        if (sc_rd_q && sc_walk && sc_slot_q == slot) exp = exp | sc_ue;
      end

      a_mark_sets :
      assert property (@(posedge clk) disable iff (chk_off) got == exp)
      else $error("ogv_vrf: bank %0d word %0d mark sets %0h, reads give %0h", b, w, got, exp);
    end
  end

endmodule
