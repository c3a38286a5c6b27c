// ogv_cg_chk: bound checker of one clock-gating region controller
// (ogv_cg_region, bound by ogv_cg_bind into every instance).
// Function : asserts the rules of the region's enable (clock gating chapter,
//            Enable): open with a wake term, in the cycle after a reset or
//            force cycle and for HOLD cycles after the last busy, wake or
//            force cycle; closed only after HOLD such idle cycles; opened only
//            by a wake term now or a busy, wake, force or reset term in the
//            cycle before; the gated flag is the enable's inverse; the hold
//            counter loads HOLD in every such cycle and otherwise counts down
//            to zero, within 0..HOLD. The same properties are proved on the
//            block by SymbiYosys (formal cg_region).
// Latency  : none (observation only).
// Handshake: none.
module ogv_cg_chk #(
    parameter  int unsigned HOLD = ogv_pkg::CG_HOLD,
    localparam int unsigned HW   = $clog2(HOLD + 1)
) (
    input logic          clk,
    input logic          rst_ni,
    input logic          en,        // functional enable of the region's gate
    input logic          gated,     // gated flag of the region
    input logic          busy,      // registered busy term
    input logic          wake,      // registered wake terms
    input logic          force_on,  // gating disabled
    input logic [HW-1:0] hold       // hold counter
);

  localparam int unsigned RW = $clog2(HOLD + 2);

  // Consecutive earlier cycles without busy, wake or force (saturating), and
  // the hold counter's expected value (load, else count down to zero).
  logic [RW-1:0] idle_run_q;
  logic          load;
  logic [HW-1:0] hold_exp_q;

  assign load = busy || wake || force_on;

  always_ff @(posedge clk) begin
    if (!rst_ni || load) begin
      idle_run_q <= '0;
    end else if (32'(idle_run_q) <= HOLD) begin
      idle_run_q <= idle_run_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni || load) begin
      hold_exp_q <= HW'(HOLD);
    end else if (hold != '0) begin
      hold_exp_q <= hold - 1'b1;
    end else begin
      hold_exp_q <= '0;
    end
  end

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

  a_gated_flag :
  assert property (@(posedge clk) disable iff (!rst_ni) gated == !en)
  else $error("ogv_cg_chk: gated flag is not the enable's inverse");

  a_hold_range :
  assert property (@(posedge clk) disable iff (!rst_ni) 32'(hold) <= HOLD)
  else $error("ogv_cg_chk: hold counter above HOLD");

  a_hold_step :
  assert property (@(posedge clk) disable iff (!rst_ni) hold == hold_exp_q)
  else $error("ogv_cg_chk: hold counter neither loaded nor counted down");

  c_gated :
  cover property (@(posedge clk) disable iff (!rst_ni) $fell(en));
  c_woken :
  cover property (@(posedge clk) disable iff (!rst_ni) !en ##1 en);

endmodule
