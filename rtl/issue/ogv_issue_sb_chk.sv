// ogv_issue_sb_chk: bound assertion checker of ogv_issue_sb.
// Function : pending-reader counts never go below zero (no read event without
//            a counted reader) and never overflow; an issuing writer reuses a
//            generation number only when it is written, has no pending reader
//            and the next generation's writer has passed its checks; a write
//            event's parity is that of the slot's oldest unwritten generation,
//            and a slot with every generation written gets no write event.
// Latency  : none (checker only).
// Handshake: observes the scoreboard events.
module ogv_issue_sb_chk #(
    parameter  ogv_pkg::cfg_t CFG   = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NS    = ogv_pkg::nslot(CFG),
    localparam int unsigned   NG    = ogv_pkg::NGEN,
    localparam int unsigned   NEVT  = CFG.nfma * ogv_issue_pkg::NRD + 4,
    localparam int unsigned   NWR   = CFG.nbank,
    localparam int unsigned   CNT_W = $clog2(3 * CFG.cq_depth + 1)
) (
    // clock and reset
    input logic                                             clk,
    input logic                                             rst_ni,
    input logic                                             flush_i,
    // issue event
    input logic                                             iss_valid_i,
    input logic           [      NS-1:0][   1:0]            iss_inc_i,
    input logic           [      NS-1:0]                    iss_wr_i,
    // read events
    input logic           [    NEVT-1:0]                    rd_en_i,
    input logic           [CFG.nfma-1:0]                    rd_go_i,
    input ogv_pkg::slot_t [    NEVT-1:0]                    rd_slot_i,
    input ogv_pkg::gen_t  [    NEVT-1:0]                    rd_par_i,
    // write events
    input logic           [     NWR-1:0]                    wr_valid_i,
    input ogv_pkg::slot_t [     NWR-1:0]                    wr_slot_i,
    input logic           [     NWR-1:0]                    wr_par_i,
    // state
    input ogv_pkg::gen_t  [      NS-1:0]                    gen_o,
    input logic           [      NS-1:0][NG-1:0]            wpend_o,
    input logic           [      NS-1:0][NG-1:0]            written_o,
    input logic           [      NS-1:0][NG-1:0]            wr_now_o,
    input logic           [      NS-1:0][NG-1:0][CNT_W-1:0] rdcnt_o
);

  localparam int unsigned MAXC = (1 << CNT_W) - 1;
  localparam int unsigned NRD = ogv_issue_pkg::NRD;

  // Read events: an FMA port's read counts when its step launches.
  logic [NEVT-1:0] rd_valid;

  always_comb begin
    rd_valid = rd_en_i;
    for (int q = 0; q < CFG.nfma; q++) begin
      for (int k = 0; k < NRD; k++) begin
        rd_valid[q*NRD+k] = rd_en_i[q*NRD+k] && rd_go_i[q];
      end
    end
  end
  localparam int unsigned GW = ogv_pkg::GEN_W;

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
    ogv_pkg::gen_t n;
    logic          wr_here;
    logic          wr_par;
    logic          any_unwritten;
    logic          oldest_par;  // parity of the oldest unwritten generation

    assign n = gen_o[s] + 1'b1;

    for (genvar p = 0; p < NG; p++) begin : g_gen
      int unsigned dec;
      int unsigned inc;
      always_comb begin
        dec = 0;
        for (int e = 0; e < NEVT; e++) begin
          if (rd_valid[e] && 32'(rd_slot_i[e]) == s && rd_par_i[e] == GW'(p)) dec++;
        end
        inc = (iss_valid_i && gen_o[s] == GW'(p)) ? int'(iss_inc_i[s]) : 0;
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
        (wr_now_o[s][n] && rdcnt_o[s][n] == '0 && !wpend_o[s][n+1'b1]))
    else $error("ogv_issue_sb: slot %0d: generation reused while pending", s);

    // Oldest unwritten generation, counted from the oldest possible one.
    always_comb begin
      wr_here = 1'b0;
      wr_par  = 1'b0;
      for (int w = 0; w < NWR; w++) begin
        if (wr_valid_i[w] && 32'(wr_slot_i[w]) == s) begin
          wr_here = 1'b1;
          wr_par  = wr_par_i[w];
        end
      end
      any_unwritten = 1'b0;
      oldest_par    = 1'b0;
      for (int d = 1; d <= NG; d++) begin
        if (!any_unwritten && !written_o[s][GW'(gen_o[s]+GW'(d))]) begin
          any_unwritten = 1'b1;
          oldest_par    = gen_o[s][0] ^ d[0];
        end
      end
    end

    a_wr_in_order :
    assert property (@(posedge clk) disable iff (chk_off)
        wr_here |-> (any_unwritten && oldest_par == wr_par))
    else $error("ogv_issue_sb: slot %0d: write event out of generation order", s);
  end

endmodule
