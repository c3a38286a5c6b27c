// ogv_issue_sb_chk: bound assertion checker of ogv_issue_sb.
// Function : pending-reader counts never go below zero (no read event without
//            a counted reader) and never overflow; an issuing writer reuses a
//            generation only when it is written and has no pending reader.
// Latency  : none (checker only).
// Handshake: observes the scoreboard events.
module ogv_issue_sb_chk #(
    parameter  ogv_pkg::cfg_t CFG   = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NS    = ogv_pkg::nslot(CFG),
    localparam int unsigned   NEVT  = CFG.nfma * ogv_issue_pkg::NRD + 3,
    localparam int unsigned   CNT_W = $clog2(3 * CFG.cq_depth + 1)
) (
    // clock and reset
    input logic                                      clk,
    input logic                                      rst_ni,
    input logic                                      flush_i,
    // issue event
    input logic                                      iss_valid_i,
    input logic           [  NS-1:0][1:0]            iss_inc_i,
    input logic           [  NS-1:0]                 iss_wr_i,
    // read events
    input logic           [NEVT-1:0]                 rd_valid_i,
    input ogv_pkg::slot_t [NEVT-1:0]                 rd_slot_i,
    input logic           [NEVT-1:0]                 rd_par_i,
    // state
    input logic           [  NS-1:0]                 gen_o,
    input logic           [  NS-1:0]                 wpend_o,
    input logic           [  NS-1:0][1:0]            wr_now_o,
    input logic           [  NS-1:0][1:0][CNT_W-1:0] rdcnt_o
);

  localparam int unsigned MAXC = (1 << CNT_W) - 1;

  // Checks start with the first reset: before it, state and inputs are unknown
  // (random initial values in simulation). Checker-only state.
  logic rst_seen_q;
  logic chk_off;
  initial rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  assign chk_off = !rst_ni || !rst_seen_q || flush_i;

  for (genvar s = 0; s < NS; s++) begin : g_slot
    for (genvar p = 0; p < 2; p++) begin : g_gen
      int unsigned dec;
      int unsigned inc;
      always_comb begin
        dec = 0;
        for (int e = 0; e < NEVT; e++) begin
          if (rd_valid_i[e] && 32'(rd_slot_i[e]) == s && rd_par_i[e] == 1'(p)) dec++;
        end
        inc = (iss_valid_i && gen_o[s] == 1'(p)) ? int'(iss_inc_i[s]) : 0;
      end

      a_cnt_no_underflow :
      assert property (@(posedge clk) disable iff (chk_off) dec <= int'(rdcnt_o[s][p]) + inc)
      else $error("ogv_issue_sb: slot %0d generation %0d: read without a pending reader", s, p);

      a_cnt_no_overflow :
      assert property (@(posedge clk) disable iff (chk_off) int'(rdcnt_o[s][p]) + inc <= MAXC)
      else $error("ogv_issue_sb: slot %0d generation %0d: reader count overflow", s, p);
    end

    a_reuse_free :
    assert property (@(posedge clk) disable iff (chk_off)
        (iss_valid_i && iss_wr_i[s]) |->
        (wr_now_o[s][!gen_o[s]] && rdcnt_o[s][!gen_o[s]] == '0 && !wpend_o[s]))
    else $error("ogv_issue_sb: slot %0d: generation reused while pending", s);
  end

endmodule
