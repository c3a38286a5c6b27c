// ogv_clk_gate: integrated clock gate wrapper.
// Function : clk_o = clk_i while (en_i | test_en_i) was high at the last
//            falling edge of clk_i. For simulation and generic synthesis, a
//            latch transparent while clk_i is low followed by an AND; this
//            latch is the one intended latch of the design. With OGV_ASAP7
//            defined, the ASAP7 ICGx1_ASAP7_75t_R cell is used instead.
// Latency  : en_i takes effect from the next rising edge of clk_i.
// Handshake: none; en_i must come from logic clocked by the rising edge.
module ogv_clk_gate (
    input  logic clk_i,      // clock in
    input  logic en_i,       // functional enable
    input  logic test_en_i,  // scan/test enable (forces the clock on)
    output logic clk_o       // gated clock
);

`ifdef OGV_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );
`else
  logic en_latched;

  always_latch begin
    if (!clk_i) en_latched = en_i || test_en_i;
  end

  assign clk_o = clk_i && en_latched;
`endif

endmodule
