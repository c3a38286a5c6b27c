// ogv_fifo_ram: first-in first-out queue with storage in a synchronous RAM.
// Function : same ports and behaviour as ogv_fifo (show-ahead, DEPTH entries
//            in total). Entries live in an ogv_ram_1wnr (one read port); a
//            3-entry flop output queue holds the head so that rdata_o is valid
//            while empty_o is low (three entries cover the write-read-load
//            delay, so empty_o is low whenever count_o is nonzero). A push into an empty queue goes straight to
//            the output queue; otherwise the RAM is read ahead of pops.
// Latency  : a pushed entry is visible the cycle after the push when the
//            queue was empty, as in ogv_fifo. Sustains one push and one pop
//            per cycle.
// Handshake: as ogv_fifo: push_i illegal while full_o, pop_i illegal while
//            empty_o, flush_i empties it (an in-flight RAM read is dropped).
module ogv_fifo_ram #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    parameter bit FORCE_MACRO = 1'b0,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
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

  // control state
  logic [ PTR_W-1:0] wptr_q;
  logic [ PTR_W-1:0] rptr_q;
  logic [RCNT_W-1:0] ram_cnt_q;  // entries in the RAM not yet read out
  logic              rd_pend_q;  // a RAM read is in flight (data next cycle)
  logic [ CNT_W-1:0] cnt_q;  // all entries: RAM, in flight, output queue
  // output queue
  logic              oq_push;
  logic [ WIDTH-1:0] oq_wdata;
  logic              oq_full;
  logic              oq_empty;
  logic [OCNT_W-1:0] oq_cnt;
  // RAM ports
  logic [ WIDTH-1:0] ram_rdata;
  // decisions of this cycle
  logic              do_push;
  logic              do_pop;
  logic              bypass;  // push goes straight to the output queue
  logic              ram_wr;
  logic              ram_rd;
  logic [OCNT_W:0]   oq_after;  // output-queue entries next cycle, before this read

  assign do_push = push_i && !full_o;
  assign do_pop  = pop_i && !empty_o;

  // Bypass only when nothing older is in the RAM or in flight (keeps order).
  assign bypass  = do_push && (ram_cnt_q == '0) && !rd_pend_q && !oq_full;
  assign ram_wr  = do_push && !bypass;

  // Read ahead when the data arriving next cycle will find a free slot.
  assign oq_after = (OCNT_W + 1)'(oq_cnt) + (OCNT_W + 1)'(rd_pend_q)
                  - (OCNT_W + 1)'(do_pop);
  assign ram_rd   = (ram_cnt_q != '0) && (oq_after < (OCNT_W + 1)'(OUT_DEPTH)) && !flush_i;

  assign oq_push  = bypass || rd_pend_q;
  assign oq_wdata = rd_pend_q ? ram_rdata : wdata_i;

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      wptr_q    <= '0;
      rptr_q    <= '0;
      ram_cnt_q <= '0;
      rd_pend_q <= 1'b0;
      cnt_q     <= '0;
    end else begin
      if (ram_wr) wptr_q <= (wptr_q == LAST_PTR) ? '0 : wptr_q + 1'b1;
      if (ram_rd) rptr_q <= (rptr_q == LAST_PTR) ? '0 : rptr_q + 1'b1;
      if (ram_wr && !ram_rd) ram_cnt_q <= ram_cnt_q + 1'b1;
      if (!ram_wr && ram_rd) ram_cnt_q <= ram_cnt_q - 1'b1;
      rd_pend_q <= ram_rd;
      if (do_push && !do_pop) cnt_q <= cnt_q + 1'b1;
      if (!do_push && do_pop) cnt_q <= cnt_q - 1'b1;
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

  ogv_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk    (clk),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (oq_push),
      .wdata_i(oq_wdata),
      .full_o (oq_full),
      .pop_i  (do_pop),
      .rdata_o(rdata_o),
      .empty_o(oq_empty),
      .count_o(oq_cnt)
  );

  assign full_o  = (cnt_q == FULL_CNT);
  assign empty_o = oq_empty;
  assign count_o = cnt_q;

endmodule
