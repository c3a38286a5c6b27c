// ogv_commit_hb_bank: one VRF bank's history buffer.
// Function : a circular buffer of HBD saved beats in push order: the raw old
//            word (NLANES x 72 bits, check bits as stored) in an ogv_ram_1wnr,
//            slot, writer tag, the save's lane enables (push_we), reported
//            lanes (push_rep) and live bit in flops. Keeps the count of
//            reserved, unused entries. A free request (the parent's registered
//            OK retirement) frees the tag's entries; the head moves to the
//            first live entry (find-first) or to the tail. A restore walks from
//            the tail down to the head, one entry per cycle, and writes every
//            live entry back (youngest first) with its decode (wr_ue_o: lanes uncorrectable)
//            and its marks (wr_mark_we_o, wr_mark_o: push_we, push_rep); the cycle after,
//            wr_ue_unrep_o gives those lanes not marked: by push_rep where the save wrote
//            the lane, else by the VRF's mark that the restore write kept (rst_rep_i).
// Latency  : a push, free or clear acts at the clock edge (the head follows a
//            free one cycle later); a restore write follows the read of its
//            entry by one cycle, its decision the write by one; busy_o falls
//            at most n + 3 cycles after start_i for n entries (2 for none).
// Handshake: none (valid-only inputs): the parent admits an allocation only
//            when occ_o + resv_o + its need fits HBD; start_i only while no
//            push, free or allocation can happen and busy_o is low.
module ogv_commit_hb_bank #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   HBD = CFG.hb_depth / CFG.nbank,
    localparam int unsigned   PW  = $clog2(HBD),
    localparam int unsigned   CW  = $clog2(HBD + 1)
) (
    // clock and reset
    input logic clk,
    input logic clk_ram_i,  // gated clock of the saved words and entry records
    input logic rst_ni,
    // reservation bookkeeping
    input logic [CW-1:0] resv_add_i,  // reserved at allocation
    input logic [CW-1:0] resv_rel_i,  // released at commit
    input logic clear_i,  // empty everything
    output logic [PW:0] occ_o,  // entries head to tail
    output logic [CW-1:0] resv_o,  // reserved, unused
    // saves pushed by the writeback network
    input logic push_i,
    input ogv_pkg::slot_t push_slot_i,
    input ogv_pkg::tag_t push_tag_i,
    input logic [CFG.nlanes-1:0][ogv_pkg::LANE_ECC_W-1:0] push_word_i,
    input logic [CFG.nlanes-1:0] push_we_i,  // lane written by the saving write
    input logic [CFG.nlanes-1:0] push_rep_i,  // lane error already reported
    // freeing: the instruction with free_tag_i retired OK (registered request)
    input logic free_i,
    input ogv_pkg::tag_t free_tag_i,
    // restore
    input logic start_i,  // begin a restore
    output logic busy_o,  // restore running
    output logic wr_valid_o,  // restore write
    output ogv_pkg::slot_t wr_slot_o,
    output logic [CFG.nlanes-1:0][ogv_pkg::LANE_ECC_W-1:0] wr_word_o,
    output logic [CFG.nlanes-1:0] wr_ue_o,  // lane uncorrectable (status, write cycle)
    output logic [CFG.nlanes-1:0] wr_mark_we_o,  // lane written by the saving write
    output logic [CFG.nlanes-1:0] wr_mark_o,  // ... its mark at the save (to put back)
    input logic [CFG.nlanes-1:0] rst_rep_i,  // VRF marks overwritten (cycle after the write)
    output logic [CFG.nlanes-1:0] wr_ue_unrep_o  // ... not marked (report, cycle after)
);

  localparam int unsigned NL = CFG.nlanes;
  localparam int unsigned WW = ogv_pkg::LANE_ECC_W;
  localparam int unsigned DW = ogv_pkg::LANE_W;
  localparam int unsigned EW = ogv_pkg::ECC_W;

  if (HBD < 2 || (HBD & (HBD - 1)) != 0) begin : g_chk
    $fatal(1, "ogv_commit_hb_bank: hb_depth / nbank must be a power of two of at least 2");
  end

  typedef logic [PW:0] ptr_t;  // index and a wrap bit

  function automatic ptr_t ptr_inc(ptr_t p);
    return p + 1'b1;
  endfunction

  function automatic ptr_t ptr_dec(ptr_t p);
    return p - 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Pointers, per-entry control and the reservation count
  // ---------------------------------------------------------------------------
  ptr_t                     head_q;
  ptr_t                     head_d;
  ptr_t                     tail_q;
  ptr_t                     tail_d;
  logic           [HBD-1:0] live_q;
  ogv_pkg::slot_t           ent_slot_q[HBD];
  ogv_pkg::tag_t            ent_tag_q [HBD];
  logic           [ NL-1:0] ent_we_q  [HBD];
  logic           [ NL-1:0] ent_rep_q [HBD];
  logic           [ CW-1:0] resv_q;
  logic           [ CW-1:0] resv_d;
  logic                     rs_busy_q;

  assign occ_o  = tail_q - head_q;
  assign resv_o = resv_q;
  assign tail_d = push_i ? ptr_inc(tail_q) : tail_q;

  always_comb begin
    resv_d = resv_q + resv_add_i - resv_rel_i - CW'(push_i);
    if (clear_i) resv_d = resv_add_i;
  end

  // Head: the first live entry at or after the head in push order, else the
  // tail (entries outside head..tail are never live). Frozen while a restore
  // walks the buffer.
  logic [HBD-1:0] hi_mask;
  logic [HBD-1:0] live_hi;
  logic [ PW-1:0] first_hi;
  logic [ PW-1:0] first_any;
  logic           any_hi;
  logic           any_live;

  always_comb begin
    for (int unsigned i = 0; i < HBD; i++) hi_mask[i] = (PW'(i) >= head_q[PW-1:0]);
  end
  assign live_hi = live_q & hi_mask;

  ogv_arb_fixed #(
      .N(HBD)
  ) u_first_hi (
      .req_i      (live_hi),
      .gnt_o      (),
      .gnt_idx_o  (first_hi),
      .gnt_valid_o(any_hi)
  );

  ogv_arb_fixed #(
      .N(HBD)
  ) u_first_any (
      .req_i      (live_q),
      .gnt_o      (),
      .gnt_idx_o  (first_any),
      .gnt_valid_o(any_live)
  );

  always_comb begin
    head_d = head_q;
    if (!rs_busy_q) begin
      if (any_hi) head_d = {head_q[PW], first_hi};
      else if (any_live) head_d = {!head_q[PW], first_any};
      else head_d = tail_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      resv_q <= '0;
    end else if (clear_i) begin
      head_q <= '0;
      tail_q <= '0;
      resv_q <= resv_d;
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
      resv_q <= resv_d;
    end
  end

  // Live bits: set by a push, cleared by the free request of the writer (every
  // push of a writer comes before its free request).
  for (genvar i = 0; i < HBD; i++) begin : g_ent
    logic here_push;
    logic here_free;

    assign here_push = push_i && (tail_q[PW-1:0] == PW'(i));
    assign here_free = free_i && (ent_tag_q[i] == free_tag_i);

    always_ff @(posedge clk) begin
      if (!rst_ni || clear_i) live_q[i] <= 1'b0;
      else if (here_push) live_q[i] <= 1'b1;
      else if (here_free) live_q[i] <= 1'b0;
    end

    // Entry records: written only by a save, on the storage's gated clock.
    always_ff @(posedge clk_ram_i) begin
      if (here_push) begin
        ent_slot_q[i] <= push_slot_i;
        ent_tag_q[i]  <= push_tag_i;
        ent_we_q[i]   <= push_we_i;
        ent_rep_q[i]  <= push_rep_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Restore walk: rp from the tail (including a push of the start cycle) down
  // to the head; a live entry is read, and written back the next cycle.
  // ---------------------------------------------------------------------------
  ptr_t                    rp_q;
  ptr_t                    rp_step;
  logic                    step;
  logic                    rd_en;
  logic                    rd_q;
  ogv_pkg::slot_t          rd_slot_q;
  logic           [NL-1:0] rd_we_q;
  logic           [NL-1:0] rd_rep_q;
  logic           [PW-1:0] rd_idx;

  assign step    = rs_busy_q && (rp_q != head_q);
  assign rp_step = ptr_dec(rp_q);
  assign rd_idx  = rp_step[PW-1:0];
  assign rd_en   = step && live_q[rd_idx];

  always_ff @(posedge clk) begin
    if (!rst_ni || clear_i) begin
      rs_busy_q <= 1'b0;
      rd_q      <= 1'b0;
    end else begin
      if (start_i) rs_busy_q <= 1'b1;
      else if (rs_busy_q && !step) rs_busy_q <= 1'b0;
      rd_q <= rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni || clear_i) rp_q <= '0;
    else if (start_i) rp_q <= tail_d;
    else if (step) rp_q <= rp_step;
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_slot_q <= ent_slot_q[rd_idx];
      rd_we_q   <= ent_we_q[rd_idx];
      rd_rep_q  <= ent_rep_q[rd_idx];
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  logic [NL*WW-1:0] ram_rdata;

  ogv_ram_1wnr #(
      .WIDTH      (NL * WW),
      .DEPTH      (HBD),
      .NREAD      (1),
      .FORCE_MACRO(CFG.force_macro != 0)
  ) u_ram (
      .clk    (clk_ram_i),
      .we_i   (push_i),
      .waddr_i(tail_q[PW-1:0]),
      .wdata_i(push_word_i),
      .re_i   (rd_en),
      .raddr_i(rd_idx),
      .rdata_o(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Decode of the restored word and the report decision
  // ---------------------------------------------------------------------------
  // Only the uncorrectable status is used (the word is written back as
  // stored); it goes out in the write cycle (status). A lane that the saving
  // write wrote is marked by its mark at the save (reads after the save read
  // newer data), which the restore write puts back in the VRF; a lane it did
  // not write is the word still in the VRF, marked by the VRF's mark, which
  // the restore write keeps and the VRF returns the cycle after. So the write
  // cycle's terms are registered and the decision is made in the next cycle,
  // with rst_rep_i.
  logic          dec_q;  // a restore write was made in the cycle before
  logic [NL-1:0] unrep_save_q;  // uncorrectable, written by the save, not marked
  logic [NL-1:0] unrep_vrf_q;  // uncorrectable, not written by the save
  logic [NL-1:0] dec_ue;

  for (genvar l = 0; l < NL; l++) begin : g_dec
    ogv_secded_dec u_dec (
        .data_i    (ram_rdata[l*WW+:DW]),
        .check_i   (ram_rdata[l*WW+DW+:EW]),
        .data_o    (),
        .ce_o      (),
        .ue_o      (dec_ue[l]),
        .syndrome_o()
    );
  end

  assign wr_ue_o      = {NL{rd_q}} & dec_ue;
  assign wr_mark_we_o = {NL{rd_q}} & rd_we_q;
  assign wr_mark_o    = {NL{rd_q}} & rd_rep_q;

  // Not reset by a clear: a decision and its report are never cut short (the
  // parent clears or restarts only after busy_o has fallen).
  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      dec_q        <= 1'b0;
      unrep_save_q <= '0;
      unrep_vrf_q  <= '0;
    end else begin
      dec_q        <= rd_q;
      unrep_save_q <= wr_ue_o & rd_we_q & ~rd_rep_q;
      unrep_vrf_q  <= wr_ue_o & ~rd_we_q;
    end
  end

  assign wr_ue_unrep_o = unrep_save_q | (unrep_vrf_q & ~rst_rep_i);

  assign busy_o        = rs_busy_q || rd_q || dec_q;
  assign wr_valid_o    = rd_q;
  assign wr_slot_o     = rd_slot_q;
  assign wr_word_o     = ram_rdata;

endmodule
