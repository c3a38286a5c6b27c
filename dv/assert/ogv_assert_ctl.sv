// ogv_assert_ctl: enables the assertions of a simulation at the first reset.
// Function : turns every assertion of the simulation off at time zero and on
//            at the first clk edge that sees rst_ni low. Before the first
//            reset the state is random (the simulations start from random
//            initial state) and a clock edge at time zero can sample it;
//            from the first reset on, every checker's disable iff takes over.
// Latency  : none.
// Handshake: none (simulation control only, never synthesized).
module ogv_assert_ctl (
    // clock and reset of the checked block (reset active low)
    input logic clk,
    input logic rst_ni
);

  bit armed;

  initial begin
    armed = 1'b0;
    $assertoff;
  end

  always @(posedge clk) begin
    if (!rst_ni && !armed) begin
      armed <= 1'b1;
      $asserton;
    end
  end

endmodule
