// ogv_fifo: flop-based first-in first-out queue.
// Function : DEPTH entries of WIDTH bits in flops; rdata_o shows the head
//            entry (show-ahead) whenever empty_o is low. DEPTH is any value
//            from 1 up; the pointers wrap by compare.
// Latency  : an entry pushed in cycle t is visible at rdata_o in cycle t+1.
// Handshake: push_i writes wdata_i (illegal while full_o); pop_i removes the
//            head (illegal while empty_o). Push and pop may happen in the same
//            cycle. flush_i empties the queue and overrides push and pop in
//            that cycle. full_o, empty_o and count_o depend on state only.
module ogv_fifo #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 4,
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

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [CNT_W-1:0] FULL_CNT = CNT_W'(DEPTH);

  if (DEPTH < 1 || WIDTH < 1) begin : g_chk
    $fatal(1, "ogv_fifo: WIDTH and DEPTH must be at least 1");
  end

  logic [WIDTH-1:0] mem_q   [DEPTH];
  logic [PTR_W-1:0] wptr_q;
  logic [PTR_W-1:0] wptr_d;
  logic [PTR_W-1:0] rptr_q;
  logic [PTR_W-1:0] rptr_d;
  logic [CNT_W-1:0] cnt_q;
  logic [CNT_W-1:0] cnt_d;
  logic             do_push;
  logic             do_pop;

  // Illegal requests are dropped so that state stays consistent; the bound
  // checker flags them.
  assign do_push = push_i && !full_o;
  assign do_pop  = pop_i && !empty_o;

  always_comb begin
    wptr_d = wptr_q;
    if (do_push) wptr_d = (wptr_q == LAST_PTR) ? '0 : wptr_q + 1'b1;
  end

  always_comb begin
    rptr_d = rptr_q;
    if (do_pop) rptr_d = (rptr_q == LAST_PTR) ? '0 : rptr_q + 1'b1;
  end

  always_comb begin
    cnt_d = cnt_q;
    if (do_push && !do_pop) cnt_d = cnt_q + 1'b1;
    if (!do_push && do_pop) cnt_d = cnt_q - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      wptr_q <= '0;
      rptr_q <= '0;
      cnt_q  <= '0;
    end else begin
      wptr_q <= wptr_d;
      rptr_q <= rptr_d;
      cnt_q  <= cnt_d;
    end
  end

  // Storage: datapath, written only on an accepted push, no reset.
  always_ff @(posedge clk) begin
    if (do_push && !flush_i) mem_q[wptr_q] <= wdata_i;
  end

  assign rdata_o = mem_q[rptr_q];
  assign full_o  = (cnt_q == FULL_CNT);
  assign empty_o = (cnt_q == '0);
  assign count_o = cnt_q;

endmodule
