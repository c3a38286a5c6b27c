// ogv_commit_hb_ctl_chk: assertions of ogv_commit_hb (bound into it).
// Function : checks the per-instruction save bits (save_q) against the commit
//            chapter's save decision (set at allocation when the instruction
//            may trap or the completion queue holds an entry, clear after
//            retirement or a clear) and the reservation counters (left_q)
//            against its reservation rule: set at allocation to ceil(dst_beats
//            / 2) entries in bank 0 and floor(dst_beats / 2) in bank 1 for a
//            saving destination writer, else zero, never above one largest
//            group's share (no overflow), one entry less per push of the
//            instruction's own tag, never a push with no entry left (no
//            underflow), zero after the instruction retires or the buffer is
//            cleared, unchanged otherwise. Restore reports: hb_ue at most once
//            per restore, only after a bank's decision found an uncorrectable
//            restored lane word not marked, always in the cycle after the
//            first such decision (whatever follows), ECC_UE with the lowest
//            such lane of that cycle; no restore start or clear while busy;
//            ue_o set after any uncorrectable restored word, marked or not.
// Latency  : none (checker only).
// Handshake: none.
module ogv_commit_hb_ctl_chk #(
    parameter  ogv_pkg::cfg_t CFG      = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NB       = CFG.nbank,
    localparam int unsigned   NL       = CFG.nlanes,
    localparam int unsigned   DEPTH    = CFG.cq_depth,
    localparam int unsigned   IDX_W    = $clog2(DEPTH),
    localparam int unsigned   HBD      = CFG.hb_depth / CFG.nbank,
    localparam int unsigned   CW       = $clog2(HBD + 1),
    localparam int unsigned   MAX_NEED = (ogv_pkg::MAX_LMUL * ogv_pkg::bpr(CFG) + NB - 1) / NB
) (
    input logic                                                                   clk,
    input logic                                                                   rst_ni,
    input logic                                                                   alloc_i,
    input logic                 [              IDX_W-1:0]                         alloc_idx,
    // the allocated uop's fields that the save decision and reservation use
    input ogv_pkg::unit_e                                                         alloc_unit,
    input ogv_pkg::flags_t                                                        alloc_trap_en,
    input ogv_pkg::rsp_status_e                                                   alloc_pre_status,
    input logic                                                                   alloc_wr_vd,
    input logic                 [ogv_pkg::GRP_BEAT_W-1:0]                         alloc_dst_beats,
    input logic                                                                   cq_busy,
    input logic                                                                   retire_i,
    input logic                 [              IDX_W-1:0]                         ret_idx,
    input logic                                                                   clear_i,
    input logic                 [                 NB-1:0]                         push_valid,
    input ogv_pkg::tag_t        [                 NB-1:0]                         push_tag,
    input logic                 [              DEPTH-1:0][        NB-1:0][CW-1:0] left_q,
    input logic                 [              DEPTH-1:0]                         save_q,
    // restore: uncorrectable lanes of the banks' restore writes (all; not marked)
    input logic                                                                   restore_i,
    input logic                 [                 NB-1:0][CFG.nlanes-1:0]         bue,
    input logic                 [                 NB-1:0][CFG.nlanes-1:0]         bue_unrep,
    input logic                                                                   hb_ue_valid,
    input ogv_pkg::fault_info_t                                                   hb_ue_info,
    input logic                                                                   busy_o,
    input logic                                                                   ue_o
);

  import ogv_pkg::*;

  // Checks start with the first reset: before it, state and inputs are unknown
  // (random initial values in simulation). Checker-only state.
  logic rst_seen_q;
  logic chk_off;
  initial rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  assign chk_off = !rst_ni || !rst_seen_q;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (chk_off);

  localparam int unsigned BW = ogv_pkg::GRP_BEAT_W;

  logic [BW-1:0] half_up;  // ceil(dst_beats / 2): bank 0's share
  logic [BW-1:0] half_dn;  // floor(dst_beats / 2): bank 1's share

  if (NB != 2) begin : g_chk
    $fatal(1, "ogv_commit_hb_ctl_chk: two banks expected");
  end

  assign half_up = BW'(({1'b0, alloc_dst_beats} + 1'b1) >> 1);
  assign half_dn = alloc_dst_beats >> 1;

  // The save decision, written from the chapter's rule: the instruction may
  // trap (enabled FP traps of an FMA, DIV or MISC instruction; any load or
  // store; an illegal command), or an older entry is in the queue.
  logic may_trap;
  logic exp_save;
  logic exp_resv;  // the allocation reserves its destination beats

  always_comb begin
    may_trap = 1'b0;
    case (alloc_unit)
      UNIT_FMA, UNIT_DIV, UNIT_MISC: may_trap = (alloc_trap_en != '0);
      UNIT_LOAD, UNIT_STORE:         may_trap = 1'b1;
      default:                       may_trap = 1'b0;
    endcase
    if (alloc_pre_status == ST_TRAP) may_trap = 1'b1;
  end

  assign exp_save = may_trap || cq_busy;
  assign exp_resv = exp_save && alloc_wr_vd &&
      (alloc_unit inside {UNIT_FMA, UNIT_DIV, UNIT_MISC, UNIT_LOAD});

  // The expected next values are registered here (the same clock edge as the
  // counters) and compared with the counters in the next cycle.
  for (genvar i = 0; i < DEPTH; i++) begin : g_idx
    logic          here_alloc;
    logic          here_retire;
    logic          alloc_q;  // allocated in the previous cycle
    logic          zero_q;  // retired or cleared in the previous cycle
    logic [BW-1:0] up_q;
    logic [BW-1:0] dn_q;
    logic          save_exp_q;  // expected save bit of the allocation
    logic          resv_exp_q;  // the allocation reserves

    assign here_alloc  = alloc_i && (alloc_idx == IDX_W'(i));
    assign here_retire = retire_i && (ret_idx == IDX_W'(i));

    always_ff @(posedge clk) begin
      if (!rst_ni) begin
        alloc_q <= 1'b0;
        zero_q  <= 1'b0;
      end else begin
        alloc_q <= here_alloc && !clear_i;
        zero_q  <= !here_alloc && (here_retire || clear_i);
      end
      up_q       <= half_up;
      dn_q       <= half_dn;
      save_exp_q <= exp_save;
      resv_exp_q <= exp_resv;
    end

    a_alloc_save :
    assert property (alloc_q |-> save_q[i] == save_exp_q)
    else $error("ogv_commit_hb: save bit of index %0d is not the save decision", i);

    a_alloc_resv :
    assert property (alloc_q |->
                     (resv_exp_q ?
                      (32'(left_q[i][0]) == 32'(up_q) && 32'(left_q[i][1]) == 32'(dn_q)) :
                      (left_q[i] == '0)))
    else $error("ogv_commit_hb: reservation of index %0d is not its destination beats", i);

    a_retire_zero :
    assert property (zero_q |-> left_q[i] == '0 && !save_q[i])
    else $error("ogv_commit_hb: reservation or save of index %0d kept after retirement", i);

    for (genvar b = 0; b < NB; b++) begin : g_bank
      logic        push_here;
      logic        step_q;  // neither allocated, retired nor cleared
      logic [31:0] exp_q;  // expected count after a step

      assign push_here = push_valid[b] && (push_tag[b].idx[IDX_W-1:0] == IDX_W'(i));

      always_ff @(posedge clk) begin
        if (!rst_ni) step_q <= 1'b0;
        else step_q <= !here_alloc && !here_retire && !clear_i;
        exp_q <= 32'(left_q[i][b]) - 32'(push_here);
      end

      a_no_overflow :
      assert property (32'(left_q[i][b]) <= MAX_NEED)
      else $error("ogv_commit_hb: reservation of index %0d bank %0d above a group", i, b);

      a_no_underflow :
      assert property (push_here && !clear_i && !here_alloc |-> left_q[i][b] != '0)
      else $error("ogv_commit_hb: push of index %0d bank %0d with no entry left", i, b);

      a_step :
      assert property (step_q |-> 32'(left_q[i][b]) == exp_q)
      else $error("ogv_commit_hb: reservation of index %0d bank %0d changed without a push", i, b);
    end
  end

  // Restore reports, since the restore's start. A restore starts, and a
  // clear comes, only when the previous restore's decisions are over, so a
  // report in a start cycle is the previous restore's (counted before the
  // reset of the record).
  logic                              ue_now;
  logic                              unrep_now;
  logic                              ue_seen_q;
  logic                              unrep_seen_q;
  logic                              rep_seen_q;
  logic [                    NL-1:0] unrep_lanes;
  logic [$bits(hb_ue_info.lane)-1:0] first_lane;
  logic [$bits(hb_ue_info.lane)-1:0] first_lane_q;

  assign ue_now    = (bue != '0);
  assign unrep_now = (bue_unrep != '0);

  always_comb begin
    unrep_lanes = '0;
    for (int unsigned b = 0; b < NB; b++) unrep_lanes = unrep_lanes | bue_unrep[b];
    first_lane = '0;
    for (int l = NL - 1; l >= 0; l--) begin
      if (unrep_lanes[l]) first_lane = $bits(first_lane)'(l);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni || clear_i || restore_i) ue_seen_q <= 1'b0;
    else ue_seen_q <= ue_seen_q || ue_now;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni || restore_i) begin
      unrep_seen_q <= 1'b0;
      rep_seen_q   <= 1'b0;
    end else begin
      unrep_seen_q <= unrep_seen_q || unrep_now;
      rep_seen_q   <= rep_seen_q || hb_ue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (unrep_now && !unrep_seen_q) first_lane_q <= first_lane;
  end

  // The report's record: ECC_UE with the lane, no pipe, block or sub-datapath
  // (the scrubber's reports alone have sub set).
  fault_info_t exp_info;

  always_comb begin
    exp_info      = '0;
    exp_info.src  = FSRC_ECC_UE;
    exp_info.lane = first_lane_q;
  end

  a_start_idle :
  assert property (restore_i || clear_i |-> !busy_o)
  else $error("ogv_commit_hb: restore start or clear while a restore is busy");

  a_rep_once :
  assert property (hb_ue_valid |-> !rep_seen_q)
  else $error("ogv_commit_hb: second uncorrectable-word report in one restore");

  a_rep_unmarked :
  assert property (hb_ue_valid |-> unrep_seen_q)
  else $error("ogv_commit_hb: restore report without an unmarked uncorrectable word");

  a_rep_made :
  assert property (unrep_now && !unrep_seen_q |=> hb_ue_valid)
  else $error("ogv_commit_hb: unmarked uncorrectable restored word not reported");

  a_rep_lane :
  assert property (hb_ue_valid |-> hb_ue_info == exp_info)
  else $error("ogv_commit_hb: restore report not of the first unmarked uncorrectable lane");

  a_ue_status :
  assert property (ue_o == ue_seen_q)
  else $error("ogv_commit_hb: restore status not set by every uncorrectable restored word");

endmodule

bind ogv_commit_hb ogv_commit_hb_ctl_chk #(
    .CFG(CFG)
) u_hb_ctl_chk (
    .clk             (clk),
    .rst_ni          (rst_ni),
    .alloc_i         (alloc_i),
    .alloc_idx       (alloc_idx),
    .alloc_unit      (alloc_uop_i.unit),
    .alloc_trap_en   (alloc_uop_i.trap_en),
    .alloc_pre_status(alloc_uop_i.pre_status),
    .alloc_wr_vd     (alloc_uop_i.wr_vd),
    .alloc_dst_beats (alloc_uop_i.dst_beats),
    .cq_busy         (cq_busy_i),
    .retire_i        (retire_i),
    .ret_idx         (ret_idx),
    .clear_i         (clear_q),
    .push_valid      (hb.push_valid),
    .push_tag        (hb.push_tag),
    .left_q          (left_q),
    .save_q          (save_q),
    .restore_i       (restore_i),
    .bue             (bue),
    .bue_unrep       (bue_unrep),
    .hb_ue_valid     (hb_ue.valid),
    .hb_ue_info      (hb_ue.info),
    .busy_o          (busy_o),
    .ue_o            (ue_o)
);
