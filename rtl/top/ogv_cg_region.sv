// ogv_cg_region: clock-gating controller of one gated region.
// Function : hold counter loaded with CG_HOLD in every cycle with the
//            region's busy term, a wake term or the force term high, counting
//            down otherwise; the region's clock runs while the counter is
//            non-zero or a wake term is high (ogv_clk_gate, test_en_i holds
//            it open). gated_o is the functional enable's inverse.
// Latency  : a wake term opens the clock in its own cycle; busy and force
//            keep it open from the next cycle; the clock stops CG_HOLD cycles
//            after the last cycle with busy, wake or force high.
// Handshake: none. busy_i and wake_i must come from flops of clk_i; the
//            enable settles before the falling edge of clk_i.
module ogv_cg_region #(
    parameter int unsigned HOLD = ogv_pkg::CG_HOLD
) (
    input  logic clk_i,      // ungated core clock
    input  logic rst_ni,     // synchronous reset (the clock runs during it)
    input  logic test_en_i,  // test mode: the gate is open
    input  logic force_i,    // gating disabled
    input  logic busy_i,     // registered busy term of the region
    input  logic wake_i,     // registered wake terms of the region
    output logic clk_o,      // gated clock of the region
    output logic en_o,       // functional enable of this cycle
    output logic gated_o     // the region's clock is gated in this cycle
);

  localparam int unsigned HW = $clog2(HOLD + 1);

  if (HOLD < 2) begin : g_chk
    $fatal(1, "ogv_cg_region: HOLD must be at least 2");
  end

  logic [HW-1:0] hold_q;
  logic          load;

  assign load = !rst_ni || force_i || busy_i || wake_i;

  always_ff @(posedge clk_i) begin
    if (load) begin
      hold_q <= HW'(HOLD);
    end else if (hold_q != '0) begin
      hold_q <= hold_q - 1'b1;
    end
  end

  assign en_o    = (hold_q != '0) || wake_i;
  assign gated_o = !en_o;

  ogv_clk_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (en_o),
      .test_en_i(test_en_i),
      .clk_o    (clk_o)
  );

endmodule
