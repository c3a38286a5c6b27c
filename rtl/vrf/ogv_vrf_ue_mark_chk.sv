// ogv_vrf_ue_mark_chk: bound assertion checker of ogv_vrf_ue_mark (bound by
// ogv_vrf_bind).
// Function : from its own record, per word and lane, of the cycle of the last
//            mark write (a write of the lane, but of a restore write only the
//            lanes of rst_mark_we), the value it set (a restore write's
//            rst_mark, else 0) and the latest read cycle whose read reported
//            the lane uncorrectable: a mark rises only in the cycle after such
//            a report of that word or after a restore write setting it; after
//            a mark write the mark equals the value set; a restore write keeps
//            the marks of its other lanes; every mark equals "set by the last
//            mark write, or a report of a read after it"; and old_rep equals
//            "set by the word's last mark write, or a read after that write
//            and no later than the save or restore write reported it" in the
//            cycle after every save and restore write, for every lane.
// Latency  : none (checker only).
// Handshake: observes the bank write, the saves, restores and read reports.
module ogv_vrf_ue_mark_chk #(
    parameter  ogv_pkg::cfg_t CFG   = ogv_pkg::CFG_EDGE,
    parameter  int unsigned   NREAD = 4,
    localparam int unsigned   NL    = CFG.nlanes,
    localparam int unsigned   DEPTH = ogv_pkg::bank_depth(CFG),
    localparam int unsigned   AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    // clock and reset
    input logic                     clk,
    input logic                     rst_ni,
    // the checked module's inputs, mark array and output
    input logic [   NL-1:0]         we_i,
    input logic [   AW-1:0]         waddr_i,
    input logic                     save_i,
    input logic                     rst_i,
    input logic [   NL-1:0]         rst_mark_we_i,
    input logic [   NL-1:0]         rst_mark_i,
    input logic [NREAD-1:0][NL-1:0] rep_i,
    input logic [NREAD-1:0][AW-1:0] rep_addr_i,
    input logic [DEPTH-1:0][NL-1:0] mark_q,
    input logic [   NL-1:0]         old_rep_o
);

  localparam int unsigned CW = 32;  // cycle stamps (0: never)

  // Checks are off while rst_ni is low and in the cycle after its release
  // (rst_ni of the previous edge): the record is reset with the design.
  logic rst_past_q;
  logic chk_off;
  always_ff @(posedge clk) begin
    rst_past_q <= rst_ni;
  end
  assign chk_off = !rst_ni || !rst_past_q;

  // cyc_q: this cycle's stamp. wr_cyc_q: the cycle of the last mark write of
  // each lane word (before this cycle). rd_cyc_q: the latest read cycle of a read
  // that reported the lane word uncorrectable, from reports before this cycle.
  logic [   CW-1:0]                 cyc_q;
  logic [DEPTH-1:0][NL-1:0][CW-1:0] wr_cyc_q;
  logic [DEPTH-1:0][NL-1:0][CW-1:0] rd_cyc_q;
  logic [DEPTH-1:0][NL-1:0][CW-1:0] rd_cyc_now;  // with this cycle's reports
  logic [DEPTH-1:0][NL-1:0]         rep_now;  // reported this cycle
  logic [DEPTH-1:0][NL-1:0]         wr_now;  // mark written this cycle
  logic [DEPTH-1:0][NL-1:0]         kept_now;  // written back by a restore, mark kept
  logic [DEPTH-1:0][NL-1:0]         inst_q;  // value set by the last mark write
  logic [   NL-1:0]                 inst_now;  // value this cycle's mark write sets
  logic                             save_q;
  logic [   AW-1:0]                 sav_addr_q;
  logic [   NL-1:0][CW-1:0]         sav_wr_cyc_q;  // saved word's last write
  logic [   NL-1:0]                 sav_inst_q;  // and the value it set

  always_comb begin
    for (int unsigned w = 0; w < DEPTH; w++) begin
      for (int unsigned l = 0; l < NL; l++) begin
        rep_now[w][l] = 1'b0;
        for (int unsigned p = 0; p < NREAD; p++) begin
          if (rep_i[p][l] && rep_addr_i[p] == AW'(w)) rep_now[w][l] = 1'b1;
        end
        // The read of this cycle's report was addressed in the previous cycle.
        rd_cyc_now[w][l] = rep_now[w][l] ? cyc_q - 1'b1 : rd_cyc_q[w][l];
        wr_now[w][l]     = we_i[l] && waddr_i == AW'(w) && (!rst_i || rst_mark_we_i[l]);
        kept_now[w][l]   = we_i[l] && waddr_i == AW'(w) && rst_i && !rst_mark_we_i[l];
      end
    end
    inst_now = rst_mark_i & {NL{rst_i}};
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      cyc_q    <= CW'(2);
      wr_cyc_q <= '0;
      rd_cyc_q <= '0;
      inst_q   <= '0;
      save_q   <= 1'b0;
    end else begin
      cyc_q    <= cyc_q + 1'b1;
      rd_cyc_q <= rd_cyc_now;
      save_q   <= save_i || rst_i;
      for (int unsigned w = 0; w < DEPTH; w++) begin
        for (int unsigned l = 0; l < NL; l++) begin
          if (wr_now[w][l]) begin
            wr_cyc_q[w][l] <= cyc_q;
            inst_q[w][l]   <= inst_now[l];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (save_i || rst_i) begin
      sav_addr_q   <= waddr_i;
      sav_wr_cyc_q <= wr_cyc_q[waddr_i];
      sav_inst_q   <= inst_q[waddr_i];
    end
  end

  for (genvar w = 0; w < DEPTH; w++) begin : g_word
    for (genvar l = 0; l < NL; l++) begin : g_lane
      a_set_after_report :
      assert property (@(posedge clk) disable iff (chk_off) $rose(
          mark_q[w][l]
      ) |-> $past(
          rep_now[w][l] || (wr_now[w][l] && inst_now[l])
      ))
      else $error("ogv_vrf_ue_mark: word %0d lane %0d marked without a report", w, l);

      // A mark write clears the mark; a restore write puts back its rst_mark.
      a_write_sets :
      assert property (@(posedge clk) disable iff (chk_off) wr_now[w][l] |=> mark_q[w][l] == $past(
          inst_now[l]
      ))
      else $error("ogv_vrf_ue_mark: word %0d lane %0d mark after a write", w, l);

      // A lane a restore write writes back with its mark kept: not cleared.
      a_restore_keeps :
      assert property (@(posedge clk) disable iff (chk_off)
          kept_now[w][l] && mark_q[w][l] |=> mark_q[w][l])
      else $error("ogv_vrf_ue_mark: word %0d lane %0d mark lost by a restore write", w, l);

      // The mark as the record gives it: set by the last mark write, or a
      // reporting read after it.
      a_mark_exact :
      assert property (@(posedge clk) disable iff (chk_off)
          mark_q[w][l] == (inst_q[w][l] || rd_cyc_q[w][l] > wr_cyc_q[w][l]))
      else $error("ogv_vrf_ue_mark: word %0d lane %0d mark differs from its reports", w, l);
    end
  end

  // old_rep after a save or a restore write: the value set by the word's
  // last mark write before it, or a reporting read of the word after that
  // write and no later than the save cycle (this cycle's reports included).
  for (genvar l = 0; l < NL; l++) begin : g_rep
    logic exp_rep;
    assign exp_rep = sav_inst_q[l] || rd_cyc_now[sav_addr_q][l] > sav_wr_cyc_q[l];

    a_old_rep :
    assert property (@(posedge clk) disable iff (chk_off) save_q |-> old_rep_o[l] == exp_rep)
    else
      $error(
          "ogv_vrf_ue_mark: old_rep lane %0d is %0b, its reports give %0b", l, old_rep_o[l], exp_rep
      );
  end

endmodule
