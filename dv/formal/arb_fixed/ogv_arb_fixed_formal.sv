// ogv_arb_fixed_formal: formal wrapper of ogv_arb_fixed for SymbiYosys.
// Function : free requests; proves the properties of ogv_arb_chk for the
//            fixed-priority arbiter: grant one-hot, only to a requester, to
//            the lowest requester, valid exactly with a request, index
//            matching the grant. Combinational, so every cycle is checked.
// Latency  : none (verification only).
// Handshake: none.
module ogv_arb_fixed_formal #(
    parameter int unsigned N = 5
) (
    input logic         clk,
    input logic [N-1:0] req_i
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;

  logic [    N-1:0] gnt;
  logic [IDX_W-1:0] gnt_idx;
  logic             gnt_valid;

  ogv_arb_fixed #(
      .N(N)
  ) u_dut (
      .req_i      (req_i),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  always_ff @(posedge clk) begin
    a_onehot : assert ((gnt & (gnt - 1'b1)) == '0);
    a_to_requester : assert ((gnt & ~req_i) == '0);
    a_valid : assert (gnt_valid == (|req_i));
    a_lowest : assert (gnt == '0 || ((gnt - 1'b1) & req_i) == '0);
    a_index : assert (!gnt_valid || gnt[gnt_idx]);
  end

endmodule
