// ogv_top_fma_rd_chk: boundary checker of the FMA pipes' VRF read ports
// (bound into ogv_top by ogv_top_bnd_bind).
// Function : asserts that no FMA read port drives orphan: an FMA read is
//            granted in its request cycle, so no request of it is held
//            across a flush, and the VRF reports its errors by its tag.
// Latency  : none (checker only).
// Handshake: observes the request side (client_req) of the FMA read ports.
module ogv_top_fma_rd_chk #(
    parameter int unsigned NP = 6  // FMA read ports (3 per pipe)
) (
    // clock and reset
    input logic          clk,
    input logic          rst_ni,
    // FMA read ports, port 3p+k
    input logic [NP-1:0] req,
    input logic [NP-1:0] orphan
);

  // Checks start with the first reset (random initial state before it).
  logic rst_seen_q;
  logic chk_off;
  initial rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  assign chk_off = !rst_ni || !rst_seen_q;

  if (NP < 1) begin : g_chk
    $fatal(1, "ogv_top_fma_rd_chk: no FMA read port");
  end

  a_no_orphan :
  assert property (@(posedge clk) disable iff (chk_off) orphan == '0)
  else $error("ogv_top: FMA read ports drive orphan %b (requests %b)", orphan, req);

endmodule
