// ogv_fifo_chk: protocol and state checker of ogv_fifo and ogv_fifo_ram.
// Function : concurrent assertions: no push while full, no pop while empty,
//            count within 0..DEPTH, full/empty consistent with the count,
//            count changes by push minus pop (zero after flush), head data
//            stable while not popped, and data order: a shadow copy of the
//            accepted pushes says what each accepted pop must read. Bound by
//            common_bind.sv.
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
    input logic [WIDTH-1:0] wdata_i,
    input logic             full_o,
    input logic             pop_i,
    input logic [WIDTH-1:0] rdata_o,
    input logic             empty_o,
    input logic [CNT_W-1:0] count_o
);

  localparam logic [CNT_W-1:0] FULL_CNT = CNT_W'(DEPTH);
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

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

  // Data order (twin of the proof's a_data): the checker keeps its own copy
  // of the accepted pushes in a ring of DEPTH entries; every accepted pop
  // must read the oldest entry of the copy. Acceptance follows the cell's
  // rules (flush empties and overrides push and pop).
  logic             push_ok;
  logic             pop_ok;
  logic [WIDTH-1:0] shadow_q  [DEPTH];
  logic [PTR_W-1:0] sh_wptr_q;
  logic [PTR_W-1:0] sh_rptr_q;
  logic [CNT_W-1:0] sh_cnt_q;

  assign push_ok = push_i && !full_o && !flush_i;
  assign pop_ok  = pop_i && !empty_o && !flush_i;

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      sh_wptr_q <= '0;
      sh_rptr_q <= '0;
      sh_cnt_q  <= '0;
    end else begin
      if (push_ok) sh_wptr_q <= (sh_wptr_q == LAST_PTR) ? '0 : sh_wptr_q + 1'b1;
      if (pop_ok) sh_rptr_q <= (sh_rptr_q == LAST_PTR) ? '0 : sh_rptr_q + 1'b1;
      sh_cnt_q <= sh_cnt_q + CNT_W'(push_ok) - CNT_W'(pop_ok && (sh_cnt_q != '0));
    end
    if (rst_ni && push_ok) shadow_q[sh_wptr_q] <= wdata_i;
  end

  a_data :
  assert property (@(posedge clk) disable iff (chk_off)
      pop_ok |-> (sh_cnt_q != '0) && (rdata_o == shadow_q[sh_rptr_q]))
  else $error("ogv_fifo: popped data differs from the oldest pushed entry");

endmodule
