// ogv_fifo_chk: protocol and state checker of ogv_fifo and ogv_fifo_ram.
// Function : concurrent assertions: no push while full, no pop while empty,
//            count within 0..DEPTH, full/empty consistent with the count,
//            count changes by push minus pop (zero after flush), head data
//            stable while not popped. Bound by common_bind.sv.
// Latency  : checks every clk edge outside reset.
// Handshake: none (observer only).
module ogv_fifo_chk #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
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

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_ni) !(push_i && full_o && !flush_i))
  else $error("ogv_fifo: push while full");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_ni) !(pop_i && empty_o && !flush_i))
  else $error("ogv_fifo: pop while empty");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_ni) count_o <= FULL_CNT)
  else $error("ogv_fifo: count above DEPTH");

  a_empty_consistent :
  assert property (@(posedge clk) disable iff (!rst_ni) empty_o == (count_o == '0))
  else $error("ogv_fifo: empty_o disagrees with count_o");

  a_full_consistent :
  assert property (@(posedge clk) disable iff (!rst_ni) full_o == (count_o == FULL_CNT))
  else $error("ogv_fifo: full_o disagrees with count_o");

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_ni) flush_i |=> count_o == '0)
  else $error("ogv_fifo: not empty after flush");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_ni)
      !flush_i |=> count_o == $past(count_o) + CNT_W'($past(push_i && !full_o))
                               - CNT_W'($past(pop_i && !empty_o)))
  else $error("ogv_fifo: count does not follow push and pop");

  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
      (!empty_o && !pop_i && !flush_i) |=> $stable(rdata_o))
  else $error("ogv_fifo: head changed without a pop");

endmodule
