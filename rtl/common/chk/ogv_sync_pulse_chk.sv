// ogv_sync_pulse_chk: checker of ogv_sync_pulse.
// Function : pulse spacing: a new pulse_i only when the previous one has been
//            delivered, i.e. the source toggle level has reached the
//            destination edge-detector register (otherwise two toggles merge
//            and a pulse is lost); pulse_o is a single-cycle pulse.
// Latency  : source checks every src_clk edge, destination checks every
//            dst_clk edge, outside either reset.
// Handshake: none (observer only; samples the other domain's state, which is
//            legal in a checker and never in the design).
module ogv_sync_pulse_chk (
    input logic src_clk,
    input logic src_rst_ni,
    input logic pulse_i,
    input logic src_toggle_q,
    input logic dst_clk,
    input logic dst_rst_ni,
    input logic dst_toggle_q,
    input logic pulse_o
);

  logic chk_off;

  assign chk_off = !src_rst_ni || !dst_rst_ni;

  a_pulse_spacing :
  assert property (@(posedge src_clk) disable iff (chk_off)
      pulse_i |-> src_toggle_q == dst_toggle_q)
  else $error("ogv_sync_pulse: pulse_i before the previous pulse was delivered (pulses merge)");

  a_pulse_single :
  assert property (@(posedge dst_clk) disable iff (chk_off) pulse_o |=> !pulse_o)
  else $error("ogv_sync_pulse: pulse_o high for more than one cycle");

endmodule
