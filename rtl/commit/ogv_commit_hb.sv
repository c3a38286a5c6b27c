// ogv_commit_hb: history-buffer control of the commit unit.
// Function : per completion-queue index: the save decision (hb_save: the
//            instruction may trap, or the completion queue already holds an
//            older entry, which may take a machine check) and per bank the
//            reserved entries it has not used yet. At allocation an
//            instruction with hb_save that writes its destination reserves
//            one entry per destination beat and bank; fits_o is low while
//            that does not fit. Holds one ogv_commit_hb_bank per VRF bank; an
//            OK retirement's tag and unused reservation, and a trap
//            retirement's clear, reach the banks in the next cycle. A restore
//            runs every bank in parallel, each write with its entry's lane
//            enables and marks (hb.rst_mark_we, hb.rst_mark: the VRF puts them
//            back); an uncorrectable restored word sets ue_o; the first one
//            not marked reported (the bank's decision, the cycle after its
//            write) is reported (hb_ue), once per restore.
// Latency  : fits_o is combinational on the allocation's uop; pushes and
//            reservations act at the clock edge; a retirement in cycle t
//            frees and releases in t+1 and a clear empties in t+1; restore:
//            see the bank; hb_ue the cycle after the decision.
// Handshake: none (valid-only inputs from the commit unit).
module ogv_commit_hb #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   HBD = CFG.hb_depth / CFG.nbank,
    localparam int unsigned   CW  = $clog2(HBD + 1)
) (
    // clock and reset
    input  logic            clk,
    input  logic            clk_ram_i,     // gated clock of the banks' storage
    input  logic            rst_ni,
    // allocation (the uop on the allocation interface)
    input  logic            alloc_i,       // an allocation is made
    input  ogv_pkg::uop_t   alloc_uop_i,
    output logic            fits_o,        // its reservation fits
    input  logic            cq_busy_i,     // the completion queue holds an entry
    // retirement of the head
    input  logic            retire_i,      // the head retires (any outcome)
    input  logic            retire_ok_i,   // ... and commits OK
    input  ogv_pkg::tag_t   retire_tag_i,
    // trap sequence
    input  logic            clear_i,       // empty the buffer (trap retires; next cycle)
    input  logic            restore_i,     // start the restore of every bank
    output logic            busy_o,        // restore running
    output logic            ue_o,          // a restored word was uncorrectable
    // saves from and restore writes to the writeback network
           ogv_hb_if.commit hb,
    // uncorrectable restored word (to the VRF's ECC report)
           ogv_fault_if.src hb_ue,
    // clock gating: a bank holds or reserves an entry or restores (registered)
    output logic            cg_busy_o
);

  import ogv_pkg::*;

  localparam int unsigned NB = CFG.nbank;
  localparam int unsigned NL = CFG.nlanes;
  localparam int unsigned DEPTH = CFG.cq_depth;
  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned MAX_NEED = (MAX_LMUL * bpr(CFG) + NB - 1) / NB;
  localparam int unsigned LW = (NL > 1) ? $clog2(NL) : 1;

  if (NB != 2 || HBD < MAX_NEED || HBD * NB != CFG.hb_depth) begin : g_chk
    $fatal(1, "ogv_commit_hb: hb_depth must split over two banks and hold one largest group");
  end

  // ---------------------------------------------------------------------------
  // Allocation: may trap, save decision, reservation per bank
  // ---------------------------------------------------------------------------
  logic [DEPTH-1:0]                 save_q;  // hb_save
  logic [DEPTH-1:0][NB-1:0][CW-1:0] left_q;  // reserved, unused entries
  logic                             self_mt;
  logic                             writes;
  logic                             save_new;
  logic [   NB-1:0][CW-1:0]         need;
  logic [   NB-1:0][CW-1:0]         add;
  logic [   NB-1:0]                 fits_b;

  always_comb begin
    self_mt = 1'b0;
    if (alloc_uop_i.unit inside {UNIT_FMA, UNIT_DIV, UNIT_MISC}) begin
      self_mt = (alloc_uop_i.trap_en != '0);
    end
    if (alloc_uop_i.unit inside {UNIT_LOAD, UNIT_STORE}) self_mt = 1'b1;
    if (alloc_uop_i.pre_status == ST_TRAP) self_mt = 1'b1;
  end

  assign writes = alloc_uop_i.wr_vd &&
      (alloc_uop_i.unit inside {UNIT_FMA, UNIT_DIV, UNIT_MISC, UNIT_LOAD});
  // Every entry already in the queue is older and may take a machine check,
  // whose restore must undo this instruction's writes (commit chapter, History
  // buffer: save decision); cq_busy_i is the registered count, so an entry
  // retiring in this cycle still counts (a save more, never one less).
  assign save_new = self_mt || cq_busy_i;

  // The group starts on an even slot: bank 0 holds beats 0, 2, ...
  logic [GRP_BEAT_W:0] dst_inc;  // dst_beats + 1; bits above bit 0 are the bank-0 count

  assign dst_inc = {1'b0, alloc_uop_i.dst_beats} + 1'b1;

  always_comb begin
    need = '0;
    if (save_new && writes) begin
      need[0] = CW'(dst_inc[GRP_BEAT_W:1]);
      need[1] = CW'(alloc_uop_i.dst_beats[GRP_BEAT_W-1:1]);
    end
  end

  for (genvar b = 0; b < NB; b++) begin : g_add
    assign add[b] = alloc_i ? need[b] : '0;
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  logic [   NB-1:0][CW-1:0] occ;
  logic [   NB-1:0][CW-1:0] resv;
  logic [   NB-1:0][CW-1:0] rel;
  logic [   NB-1:0]         bbusy;
  logic [   NB-1:0][NL-1:0] bue;
  logic [   NB-1:0][NL-1:0] bue_unrep;
  logic [IDX_W-1:0]         ret_idx;

  assign ret_idx = retire_tag_i.idx[IDX_W-1:0];

  // The retirement reaches the banks through a register (commit chapter,
  // History buffer: freeing): the OK retirement's tag and unused reservation
  // per bank, and the clear of a trap retirement, act one cycle later.
  logic                  free_q;
  tag_t                  free_tag_q;
  logic [NB-1:0][CW-1:0] rel_q;
  logic                  clear_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      free_q  <= 1'b0;
      clear_q <= 1'b0;
      rel_q   <= '0;
    end else begin
      free_q  <= retire_ok_i;
      clear_q <= clear_i;
      rel_q   <= rel;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_ok_i) free_tag_q <= retire_tag_i;
  end

  for (genvar b = 0; b < NB; b++) begin : g_bank
    logic [CW-1:0] occ_b;

    // Unused reservation of the retiring instruction, less a push of it now.
    always_comb begin
      rel[b] = '0;
      if (retire_ok_i) begin
        rel[b] = left_q[ret_idx][b];
        if (hb.push_valid[b] && hb.push_tag[b] == retire_tag_i && rel[b] != '0) begin
          rel[b] = rel[b] - 1'b1;
        end
      end
    end

    ogv_commit_hb_bank #(
        .CFG(CFG)
    ) u_bank (
        .clk          (clk),
        .clk_ram_i    (clk_ram_i),
        .rst_ni       (rst_ni),
        .resv_add_i   (add[b]),
        .resv_rel_i   (rel_q[b]),
        .clear_i      (clear_q),
        .occ_o        (occ_b),
        .resv_o       (resv[b]),
        .push_i       (hb.push_valid[b]),
        .push_slot_i  (hb.push_slot[b]),
        .push_tag_i   (hb.push_tag[b]),
        .push_word_i  (hb.push_word[b]),
        .push_we_i    (hb.push_we[b]),
        .push_rep_i   (hb.push_rep[b]),
        .free_i       (free_q),
        .free_tag_i   (free_tag_q),
        .start_i      (restore_i),
        .busy_o       (bbusy[b]),
        .wr_valid_o   (hb.rst_valid[b]),
        .wr_slot_o    (hb.rst_slot[b]),
        .wr_word_o    (hb.rst_word[b]),
        .wr_ue_o      (bue[b]),
        .wr_mark_we_o (hb.rst_mark_we[b]),
        .wr_mark_o    (hb.rst_mark[b]),
        .rst_rep_i    (hb.rst_rep[b]),
        .wr_ue_unrep_o(bue_unrep[b])
    );

    assign occ[b]    = occ_b;
    // HBD + CW-bit values: compare one bit wider to avoid a wrap.
    assign fits_b[b] = ({1'b0, occ[b]} + {1'b0, resv[b]} + {1'b0, need[b]}) <= (CW + 1)'(HBD);
  end

  assign fits_o = &fits_b;
  assign busy_o = |bbusy;

  // Busy term of the storage's clock gate (registered): a save can come only
  // against a reservation, a restore reads only held entries.
  logic cg_busy_q;
  logic cg_busy_d;

  always_comb begin
    cg_busy_d = restore_i;
    for (int b = 0; b < NB; b++) begin
      if (occ[b] != '0 || resv[b] != '0 || bbusy[b]) cg_busy_d = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) cg_busy_q <= 1'b1;
    else cg_busy_q <= cg_busy_d;
  end

  assign cg_busy_o = cg_busy_q;

  // ---------------------------------------------------------------------------
  // Per-index state
  // ---------------------------------------------------------------------------
  logic [IDX_W-1:0] alloc_idx;

  assign alloc_idx = alloc_uop_i.tag.idx[IDX_W-1:0];

  for (genvar i = 0; i < DEPTH; i++) begin : g_idx
    logic here_alloc;
    logic here_retire;

    assign here_alloc  = alloc_i && (alloc_idx == IDX_W'(i));
    assign here_retire = retire_i && (ret_idx == IDX_W'(i));

    always_ff @(posedge clk) begin
      if (!rst_ni) begin
        save_q[i] <= 1'b0;
        left_q[i] <= '0;
      end else if (here_alloc) begin
        save_q[i] <= save_new;
        left_q[i] <= need;
      end else if (here_retire || clear_q) begin
        save_q[i] <= 1'b0;
        left_q[i] <= '0;
      end else begin
        for (int unsigned b = 0; b < NB; b++) begin
          if (hb.push_valid[b] && (hb.push_tag[b].idx[IDX_W-1:0] == IDX_W'(i)) &&
              (left_q[i][b] != '0)) begin
            left_q[i][b] <= left_q[i][b] - 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    hb.save = '0;
    for (int unsigned i = 0; i < DEPTH; i++) hb.save[i] = save_q[i];
  end

  // ---------------------------------------------------------------------------
  // Uncorrectable restored words: the status from every such word, one report
  // per restore from the words not marked reported (the banks' decisions, a
  // cycle after the writes: a read since the word's last write made the VRF
  // report it). The report of a restore's last decision comes in the cycle
  // after its busy has fallen, when a clear or a new restore may already
  // come: neither resets the report.
  // ---------------------------------------------------------------------------
  logic [NL-1:0] ue_lanes;
  logic [NL-1:0] rep_lanes;
  logic          ue_any;
  logic          rep_any;
  logic [LW-1:0] rep_idx;
  logic          ue_q;
  logic          rep_done_q;
  logic          rep_q;
  logic [LW-1:0] rep_lane_q;

  always_comb begin
    ue_lanes  = '0;
    rep_lanes = '0;
    for (int unsigned b = 0; b < NB; b++) begin
      ue_lanes  = ue_lanes | bue[b];
      rep_lanes = rep_lanes | bue_unrep[b];
    end
  end

  assign ue_any = |ue_lanes;

  ogv_arb_fixed #(
      .N(NL)
  ) u_rep_first (
      .req_i      (rep_lanes),
      .gnt_o      (),
      .gnt_idx_o  (rep_idx),
      .gnt_valid_o(rep_any)
  );

  always_ff @(posedge clk) begin
    if (!rst_ni || clear_q || restore_i) ue_q <= 1'b0;
    else ue_q <= ue_q || ue_any;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni || restore_i) rep_done_q <= 1'b0;
    else rep_done_q <= rep_done_q || rep_any;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) rep_q <= 1'b0;
    else rep_q <= rep_any && !rep_done_q;
  end

  always_ff @(posedge clk) begin
    if (rep_any && !rep_done_q) rep_lane_q <= rep_idx;
  end

  assign ue_o = ue_q;

  fault_info_t ue_info;

  always_comb begin
    ue_info      = '0;
    ue_info.src  = FSRC_ECC_UE;
    ue_info.lane = $bits(ue_info.lane)'(rep_lane_q);
  end

  assign hb_ue.valid = rep_q;
  assign hb_ue.info  = ue_info;

endmodule
