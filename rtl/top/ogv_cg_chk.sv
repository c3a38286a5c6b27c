// ogv_cg_chk: bound checker of one clock-gating region.
// Function : asserts the rules of the region's enable (clock gating chapter):
//            open with a wake term, in reset and the cycle after force; closed
//            only after HOLD consecutive cycles without busy, wake or force;
//            opened only by a wake term now or busy, wake or force in the
//            cycle before; and no valid input while the enable is low.
// Latency  : none (observation only).
// Handshake: none.
module ogv_cg_chk #(
    parameter int unsigned HOLD = ogv_pkg::CG_HOLD,
    parameter int unsigned NIN  = 1
) (
    input logic           clk,
    input logic           rst_ni,
    input logic           en,        // functional enable of the region's gate
    input logic           busy,      // registered busy term
    input logic           wake,      // registered wake terms
    input logic           force_on,  // gating disabled
    input logic [NIN-1:0] in_valid   // the region's valid inputs
);

  localparam int unsigned RW = $clog2(HOLD + 2);

  // Consecutive earlier cycles without busy, wake or force (saturating).
  logic [RW-1:0] idle_run_q;
  logic          load;

  assign load = busy || wake || force_on;

  always_ff @(posedge clk) begin
    if (!rst_ni || load) begin
      idle_run_q <= '0;
    end else if (32'(idle_run_q) <= HOLD) begin
      idle_run_q <= idle_run_q + 1'b1;
    end
  end

  a_no_input_gated :
  assert property (@(posedge clk) disable iff (!rst_ni) !en |-> (in_valid == '0))
  else $error("ogv_cg_chk: valid input while the region's clock is gated");

  a_wake_open :
  assert property (@(posedge clk) disable iff (!rst_ni) wake |-> en)
  else $error("ogv_cg_chk: wake term high with the gate closed");

  a_force_open :
  assert property (@(posedge clk) disable iff (!rst_ni) force_on |=> en)
  else $error("ogv_cg_chk: gate closed with gating disabled");

  a_reset_open :
  assert property (@(posedge clk) !rst_ni |=> en)
  else $error("ogv_cg_chk: gate closed in the cycle after a reset cycle");

  a_close_after_hold :
  assert property (@(posedge clk) disable iff (!rst_ni) !en |-> (32'(idle_run_q) >= HOLD))
  else $error("ogv_cg_chk: gate closed before the hold time ran out");

  a_hold_open :
  assert property (@(posedge clk) disable iff (!rst_ni) (32'(idle_run_q) < HOLD) |-> en)
  else $error("ogv_cg_chk: gate closed within the hold time");

  a_open_cause :
  assert property (@(posedge clk) disable iff (!rst_ni) $rose(en) |-> (wake || $past(load)))
  else $error("ogv_cg_chk: gate opened without a wake, busy or force term");

  c_gated :
  cover property (@(posedge clk) disable iff (!rst_ni) $fell(en));
  c_woken :
  cover property (@(posedge clk) disable iff (!rst_ni) !en ##1 en);

endmodule
