// ogv_wb_wait_chk: bounded wait of the arbitrated VRF writers (bound by
//            ogv_wb_wait_bind at the unit level only).
// Function : every arbitrated writer (load data) that requests a bank is
//            granted after at most WB_WAIT_LIMIT + WB_HOLD_DRAIN + NARB - 1
//            refused cycles. The bound holds only when the fixed-latency
//            writers obey the bank hold (issue logic), so the checker is not
//            bound in benches that drive the FMA write ports directly.
// Latency  : none (checker only).
// Handshake: observes the writer req/gnt handshakes.
module ogv_wb_wait_chk #(
    parameter  int unsigned NWR     = 3,
    parameter  int unsigned WR_ARB0 = 2,
    localparam int unsigned NARB    = NWR - WR_ARB0,
    localparam int unsigned BOUND   = ogv_pkg::WB_WAIT_LIMIT + ogv_pkg::WB_HOLD_DRAIN + NARB - 1,
    localparam int unsigned CW      = $clog2(BOUND + 2)
) (
    // clock and reset
    input logic            clk,
    input logic            rst_ni,
    // arbitrated writers (flat views inside ogv_wb, from index WR_ARB0)
    input logic [NARB-1:0] arb_req,
    input logic [NARB-1:0] arb_gnt,
    // clear after reset (no writer is granted then)
    input logic            init_busy
);

  if (WR_ARB0 >= NWR) begin : g_chk
    $fatal(1, "ogv_wb_wait_chk: no arbitrated writer");
  end

  // Checks start with the first reset. Checker-only state.
  logic rst_seen_q;
  logic chk_off;
  initial rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  assign chk_off = !rst_ni || !rst_seen_q || init_busy;

  for (genvar i = 0; i < NARB; i++) begin : g_wr
    logic [CW-1:0] wait_q;

    always @(posedge clk) begin
      if (chk_off || !arb_req[i] || arb_gnt[i]) wait_q <= '0;
      else if (wait_q != '1) wait_q <= wait_q + 1'b1;
    end

    a_bounded_wait :
    assert property (@(posedge clk) disable iff (chk_off)
        (arb_req[i] && !arb_gnt[i]) |-> (32'(wait_q) < BOUND))
    else $error("ogv_wb: arbitrated writer %0d refused more than %0d cycles", WR_ARB0 + i, BOUND);
  end

endmodule
