// ogv_fifo_ram: first-in first-out queue with storage in a synchronous RAM.
// Function : same ports and behaviour as ogv_fifo (show-ahead, DEPTH entries
//            in total). Entries live in an ogv_ram_1wnr (one read port); a
//            3-entry flop output queue with two write slots per cycle (RAM
//            read data, bypassed push) holds the head, so rdata_o is valid
//            whenever count_o is nonzero. A push bypasses the RAM when the
//            RAM holds nothing older; otherwise the RAM is read ahead.
// Latency  : a pushed entry is visible the cycle after the push when the
//            queue was empty, as in ogv_fifo. Sustains one push and one pop
//            per cycle.
// Handshake: as ogv_fifo: push_i illegal while full_o, pop_i illegal while
//            empty_o, flush_i empties it (an in-flight RAM read is dropped).
module ogv_fifo_ram #(
    parameter  int unsigned WIDTH       = 8,
    parameter  int unsigned DEPTH       = 4,
    parameter  bit          FORCE_MACRO = 1'b0,
    localparam int unsigned CNT_W       = $clog2(DEPTH + 1)
) (
    // clock and reset
    input  logic             clk,
    input  logic             rst_ni,
    // control
    input  logic             flush_i,
    // write side
    input  logic             push_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic             full_o,
    // read side
    input  logic             pop_i,
    output logic [WIDTH-1:0] rdata_o,
    output logic             empty_o,
    output logic [CNT_W-1:0] count_o
);

  localparam int unsigned RDEPTH = (DEPTH > 2) ? DEPTH : 2;  // RAM words
  localparam int unsigned PTR_W = $clog2(RDEPTH);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(RDEPTH - 1);
  localparam int unsigned RCNT_W = $clog2(RDEPTH + 1);
  localparam logic [CNT_W-1:0] FULL_CNT = CNT_W'(DEPTH);
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OCNT_W = $clog2(OUT_DEPTH + 1);

  if (DEPTH < 1 || WIDTH < 1) begin : g_chk
    $fatal(1, "ogv_fifo_ram: WIDTH and DEPTH must be at least 1");
  end

  localparam int unsigned OPTR_W = $clog2(OUT_DEPTH);
  localparam logic [OPTR_W-1:0] OLAST_PTR = OPTR_W'(OUT_DEPTH - 1);

  // control state
  logic [ PTR_W-1:0] wptr_q;
  logic [ PTR_W-1:0] rptr_q;
  logic [RCNT_W-1:0] ram_cnt_q;  // entries in the RAM not yet read out
  logic              rd_pend_q;  // a RAM read is in flight (data next cycle)
  logic [ CNT_W-1:0] cnt_q;  // all entries: RAM, in flight, output queue
  logic [OPTR_W-1:0] oq_wptr_q;
  logic [OPTR_W-1:0] oq_rptr_q;
  logic [OCNT_W-1:0] oq_cnt_q;
  // output queue storage (datapath)
  logic [ WIDTH-1:0] oq_mem_q                                                   [OUT_DEPTH];
  // RAM read data
  logic [ WIDTH-1:0] ram_rdata;
  // decisions of this cycle
  logic              do_push;
  logic              do_pop;
  logic              bypass;  // push goes straight to the output queue
  logic              ram_wr;
  logic              ram_rd;
  logic [  OCNT_W:0] oq_busy;  // output-queue entries plus the read in flight
  logic [  OCNT_W:0] oq_after;  // the same next cycle, before this cycle's read
  logic [OPTR_W-1:0] oq_wptr_next;  // slot after oq_wptr_q
  logic [OCNT_W-1:0] oq_nwr;  // output-queue writes this cycle (0 to 2)

  assign do_push      = push_i && !full_o;
  assign do_pop       = pop_i && !empty_o;

  // A push bypasses the RAM when nothing older is in the RAM and the output
  // queue has room for it behind the read in flight; the RAM read data (older)
  // and the bypassed word (younger) may both enter the output queue in one
  // cycle. Otherwise the push goes to the RAM.
  assign oq_busy      = (OCNT_W + 1)'(oq_cnt_q) + (OCNT_W + 1)'(rd_pend_q);
  assign bypass       = do_push && (ram_cnt_q == '0) && (oq_busy < (OCNT_W + 1)'(OUT_DEPTH));
  assign ram_wr       = do_push && !bypass;

  // Read ahead when the data arriving next cycle will find a free slot.
  assign oq_after     = oq_busy - (OCNT_W + 1)'(do_pop);
  assign ram_rd       = (ram_cnt_q != '0) && (oq_after < (OCNT_W + 1)'(OUT_DEPTH)) && !flush_i;

  assign oq_wptr_next = (oq_wptr_q == OLAST_PTR) ? '0 : oq_wptr_q + 1'b1;
  assign oq_nwr       = OCNT_W'(rd_pend_q) + OCNT_W'(bypass);

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      wptr_q    <= '0;
      rptr_q    <= '0;
      ram_cnt_q <= '0;
      rd_pend_q <= 1'b0;
      cnt_q     <= '0;
      oq_wptr_q <= '0;
      oq_rptr_q <= '0;
      oq_cnt_q  <= '0;
    end else begin
      if (ram_wr) wptr_q <= (wptr_q == LAST_PTR) ? '0 : wptr_q + 1'b1;
      if (ram_rd) rptr_q <= (rptr_q == LAST_PTR) ? '0 : rptr_q + 1'b1;
      if (ram_wr && !ram_rd) ram_cnt_q <= ram_cnt_q + 1'b1;
      if (!ram_wr && ram_rd) ram_cnt_q <= ram_cnt_q - 1'b1;
      rd_pend_q <= ram_rd;
      if (do_push && !do_pop) cnt_q <= cnt_q + 1'b1;
      if (!do_push && do_pop) cnt_q <= cnt_q - 1'b1;
      if (oq_nwr == OCNT_W'(1)) oq_wptr_q <= oq_wptr_next;
      if (oq_nwr == OCNT_W'(2)) oq_wptr_q <= (oq_wptr_next == OLAST_PTR) ? '0 : oq_wptr_next + 1'b1;
      if (do_pop) oq_rptr_q <= (oq_rptr_q == OLAST_PTR) ? '0 : oq_rptr_q + 1'b1;
      oq_cnt_q <= oq_cnt_q + oq_nwr - OCNT_W'(do_pop);
    end
  end

  // Output queue writes: the RAM read data first (older), then the bypass.
  always_ff @(posedge clk) begin
    if (!flush_i) begin
      if (rd_pend_q) oq_mem_q[oq_wptr_q] <= ram_rdata;
      if (bypass && !rd_pend_q) oq_mem_q[oq_wptr_q] <= wdata_i;
      if (bypass && rd_pend_q) oq_mem_q[oq_wptr_next] <= wdata_i;
    end
  end

  ogv_ram_1wnr #(
      .WIDTH      (WIDTH),
      .DEPTH      (RDEPTH),
      .NREAD      (1),
      .FORCE_MACRO(FORCE_MACRO)
  ) u_ram (
      .clk    (clk),
      .we_i   (ram_wr && !flush_i),
      .waddr_i(wptr_q),
      .wdata_i(wdata_i),
      .re_i   (ram_rd),
      .raddr_i(rptr_q),
      .rdata_o(ram_rdata)
  );

  assign rdata_o = oq_mem_q[oq_rptr_q];
  assign full_o  = (cnt_q == FULL_CNT);
  assign empty_o = (oq_cnt_q == '0);
  assign count_o = cnt_q;

endmodule
