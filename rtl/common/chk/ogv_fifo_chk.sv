// ogv_fifo_chk: protocol and state checker of ogv_fifo and ogv_fifo_ram.
// Function : concurrent assertions: no push while full, no pop while empty,
//            count within 0..DEPTH, full/empty consistent with the count,
//            count changes by push minus pop (zero after flush), head data
//            stable while not popped. Bound by common_bind.sv.
// Latency  : checks every clk edge outside reset.
// Handshake: none (observer only).
module ogv_fifo_chk #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             push_i,
    input logic             full_o,
    input logic             pop_i,
    input logic [WIDTH-1:0] rdata_o,
    input logic             empty_o,
    input logic [CNT_W-1:0] count_o
);

  localparam logic [CNT_W-1:0] FULL_CNT = CNT_W'(DEPTH);

  // Checks start with the first reset: before it, state and inputs are unknown
  // (random initial values in simulation). Checker-only state.
  logic rst_seen_q;
  logic chk_off;
  initial rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  assign chk_off = !rst_ni || !rst_seen_q;

  a_no_push_full :
  assert property (@(posedge clk) disable iff (chk_off) !(push_i && full_o && !flush_i))
  else $error("ogv_fifo: push while full");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (chk_off) !(pop_i && empty_o && !flush_i))
  else $error("ogv_fifo: pop while empty");

  // The range check is meaningful only when count_o can encode values above DEPTH.
  if ((1 << CNT_W) - 1 > DEPTH) begin : g_range
    a_count_range :
    assert property (@(posedge clk) disable iff (chk_off) count_o <= FULL_CNT)
    else $error("ogv_fifo: count above DEPTH");
  end

  a_empty_consistent :
  assert property (@(posedge clk) disable iff (chk_off) empty_o == (count_o == '0))
  else $error("ogv_fifo: empty_o disagrees with count_o");

  a_full_consistent :
  assert property (@(posedge clk) disable iff (chk_off) full_o == (count_o == FULL_CNT))
  else $error("ogv_fifo: full_o disagrees with count_o");

  // Expected count one cycle later, from the accepted events of this cycle.
  logic             check_step_q;
  logic [CNT_W-1:0] exp_cnt_q;
  logic [WIDTH-1:0] head_q;
  logic             head_hold_q;

  always_ff @(posedge clk) begin
    check_step_q <= rst_ni;
    if (flush_i) exp_cnt_q <= '0;
    else exp_cnt_q <= count_o + CNT_W'(push_i && !full_o) - CNT_W'(pop_i && !empty_o);
    head_hold_q <= rst_ni && !empty_o && !pop_i && !flush_i;
    head_q      <= rdata_o;
  end

  a_count_step :
  assert property (@(posedge clk) disable iff (chk_off) check_step_q |-> count_o == exp_cnt_q)
  else $error("ogv_fifo: count does not follow push and pop");

  a_head_stable :
  assert property (@(posedge clk) disable iff (chk_off) head_hold_q |-> rdata_o == head_q)
  else $error("ogv_fifo: head changed without a pop");

endmodule
