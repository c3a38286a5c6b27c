// ogv_arb_fixed: fixed-priority arbiter, lowest index wins.
// Function : one-hot grant of the lowest-index requester (req & -req).
// Latency  : combinational.
// Handshake: gnt_valid_o is high when any request is present; gnt_idx_o is
//            the index of the granted requester (0 when none).
module ogv_arb_fixed #(
    parameter  int unsigned N     = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    // requests
    input  logic [    N-1:0] req_i,
    // grant
    output logic [    N-1:0] gnt_o,
    output logic [IDX_W-1:0] gnt_idx_o,
    output logic             gnt_valid_o
);

  if (N < 1) begin : g_chk
    $fatal(1, "ogv_arb_fixed: N must be at least 1");
  end

  // Isolate the lowest set bit (two's complement; a carry chain of N bits).
  assign gnt_o       = req_i & (~req_i + 1'b1);
  assign gnt_valid_o = |req_i;

  // One-hot to index: OR of the indices whose grant bit is set.
  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt_o[i]) gnt_idx_o = gnt_idx_o | IDX_W'(i);
    end
  end

endmodule
