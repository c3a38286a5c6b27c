// ogv_commit_hb_chk: assertions of a history-buffer bank, bound into every
// ogv_commit_hb_bank.
// Function : head and tail at most HBD apart, occupancy plus reservations
//            never above HBD, no push without a reservation, no push while
//            full, no push and no freeing during a restore, the restore
//            pointer between head and tail, restore reads in strictly
//            decreasing push order (youngest first) and only of live entries;
//            a restore write carries its entry's push_we and push_rep as the
//            marks to put back (wr_mark_we_o, wr_mark_o; zero between writes);
//            a restored lane reported as new (wr_ue_unrep_o, the cycle after
//            its write) is exactly an uncorrectable lane (wr_ue_o) not marked:
//            its push's mark (push_rep) where the push's lane enable
//            (push_we) is set, else the VRF's mark returned then (rst_rep_i);
//            busy_o covers that decision cycle.
// Latency  : none (checker only).
// Handshake: none.
module ogv_commit_hb_chk #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   HBD = CFG.hb_depth / CFG.nbank,
    localparam int unsigned   PW  = $clog2(HBD),
    localparam int unsigned   CW  = $clog2(HBD + 1)
) (
    input logic                  clk,
    input logic                  rst_ni,
    input logic                  clear_i,
    input logic [          PW:0] head_q,
    input logic [          PW:0] tail_q,
    input logic [          PW:0] rp_q,
    input logic [          PW:0] rp_step,
    input logic [        CW-1:0] resv_q,
    input logic [        CW-1:0] resv_add_i,
    input logic                  push_i,
    input logic                  free_i,
    input logic                  start_i,
    input logic                  rs_busy_q,
    input logic                  rd_en,
    input logic [       HBD-1:0] live_q,
    // marks of the pushes and the restore's uncorrectable lanes
    input logic [CFG.nlanes-1:0] push_we_i,
    input logic [CFG.nlanes-1:0] push_rep_i,
    input logic                  wr_valid_o,
    input logic [CFG.nlanes-1:0] wr_ue_o,
    input logic [CFG.nlanes-1:0] wr_mark_we_o,
    input logic [CFG.nlanes-1:0] wr_mark_o,
    input logic [CFG.nlanes-1:0] rst_rep_i,
    input logic [CFG.nlanes-1:0] wr_ue_unrep_o,
    input logic                  busy_o
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_ni);

  logic [PW:0] occ;
  logic [PW:0] rp_dist;
  logic [PW:0] step_dist;
  logic [PW:0] prev_dist_q;
  logic        prev_q;

  assign occ       = tail_q - head_q;
  assign rp_dist   = rp_q - head_q;
  assign step_dist = rp_step - head_q;

  // Distance from the head of the previous restore read of this restore.
  always_ff @(posedge clk) begin
    if (!rst_ni || clear_i || start_i) begin
      prev_q <= 1'b0;
    end else if (rd_en) begin
      prev_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) prev_dist_q <= step_dist;
  end

  // Lane enables and marks per entry as pushed (checker copy), those of the
  // entry whose restore write is in this cycle (read the cycle before), and
  // those with the write's uncorrectable lanes in the cycle after the write.
  logic [CFG.nlanes-1:0] we_q       [HBD];
  logic [CFG.nlanes-1:0] mark_q     [HBD];
  logic [CFG.nlanes-1:0] rd_we_q;
  logic [CFG.nlanes-1:0] rd_mark_q;
  logic [CFG.nlanes-1:0] dec_we_q;
  logic [CFG.nlanes-1:0] dec_mark_q;
  logic [CFG.nlanes-1:0] dec_ue_q;
  logic                  dec_q;
  logic [CFG.nlanes-1:0] exp_marked;

  always_ff @(posedge clk) begin
    if (push_i) begin
      we_q[tail_q[PW-1:0]]   <= push_we_i;
      mark_q[tail_q[PW-1:0]] <= push_rep_i;
    end
    if (rd_en) begin
      rd_we_q   <= we_q[rp_step[PW-1:0]];
      rd_mark_q <= mark_q[rp_step[PW-1:0]];
    end
    dec_we_q   <= rd_we_q;
    dec_mark_q <= rd_mark_q;
    dec_ue_q   <= wr_valid_o ? wr_ue_o : '0;
    dec_q      <= wr_valid_o;
  end

  // Marked: by the save where the saving write wrote the lane, else by the VRF.
  assign exp_marked = (dec_we_q & dec_mark_q) | (~dec_we_q & rst_rep_i);

  a_ptr_bound :
  assert property (32'(occ) <= HBD)
  else $error("ogv_commit_hb: head and tail more than the depth apart");

  a_occ_resv :
  assert property (32'(occ) + 32'(resv_q) <= HBD)
  else $error("ogv_commit_hb: occupancy plus reservations above the depth");

  a_push_resv :
  assert property (push_i && !clear_i |-> resv_q != '0)
  else $error("ogv_commit_hb: save pushed without a reservation");

  a_push_room :
  assert property (push_i |-> 32'(occ) < HBD)
  else $error("ogv_commit_hb: save pushed into a full buffer");

  a_restore_quiet :
  assert property (rs_busy_q |-> !push_i && !free_i && resv_add_i == '0)
  else $error("ogv_commit_hb: push, free or reservation during a restore");

  a_rp_bound :
  assert property (rs_busy_q |-> rp_dist <= occ)
  else $error("ogv_commit_hb: restore pointer outside head..tail");

  a_restore_live :
  assert property (rd_en |-> live_q[rp_step[PW-1:0]] && step_dist < occ)
  else $error("ogv_commit_hb: restore of an entry that is not live");

  a_restore_order :
  assert property (rd_en && prev_q |-> step_dist < prev_dist_q)
  else $error("ogv_commit_hb: restore not youngest-first");

  a_mark_back :
  assert property (wr_valid_o ? (wr_mark_we_o == rd_we_q && wr_mark_o == rd_mark_q) :
      (wr_mark_we_o == '0 && wr_mark_o == '0))
  else $error("ogv_commit_hb: restore write marks differ from its entry's lane enables and marks");

  a_rep_mask :
  assert property (wr_ue_unrep_o == (dec_ue_q & ~exp_marked))
  else $error("ogv_commit_hb: restored uncorrectable lanes to report are not the unmarked ones");

  a_busy_dec :
  assert property (dec_q |-> busy_o)
  else $error("ogv_commit_hb: restore not busy in the report decision of its last write");

endmodule

bind ogv_commit_hb_bank ogv_commit_hb_chk #(
    .CFG(CFG)
) u_hb_chk (
    .clk          (clk),
    .rst_ni       (rst_ni),
    .clear_i      (clear_i),
    .head_q       (head_q),
    .tail_q       (tail_q),
    .rp_q         (rp_q),
    .rp_step      (rp_step),
    .resv_q       (resv_q),
    .resv_add_i   (resv_add_i),
    .push_i       (push_i),
    .free_i       (free_i),
    .start_i      (start_i),
    .rs_busy_q    (rs_busy_q),
    .rd_en        (rd_en),
    .live_q       (live_q),
    .push_we_i    (push_we_i),
    .push_rep_i   (push_rep_i),
    .wr_valid_o   (wr_valid_o),
    .wr_ue_o      (wr_ue_o),
    .wr_mark_we_o (wr_mark_we_o),
    .wr_mark_o    (wr_mark_o),
    .rst_rep_i    (rst_rep_i),
    .wr_ue_unrep_o(wr_ue_unrep_o),
    .busy_o       (busy_o)
);
