// ogv_arb_rr: round-robin arbiter.
// Function : one-hot grant among the requesters. A priority pointer names the
//            requester with the highest priority; the grant goes to the first
//            requester at or above the pointer, else the first from index 0
//            (two fixed-priority arbiters on the masked and unmasked requests).
// Latency  : grant combinational from req_i; the pointer updates on the clock.
// Handshake: adv_i, when a grant is valid, moves the pointer to one past the
//            granted index, so a requester that stays asserted is granted
//            within N advanced grants.
module ogv_arb_rr #(
    parameter  int unsigned N     = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    // clock and reset
    input  logic             clk,
    input  logic             rst_ni,
    // requests
    input  logic [    N-1:0] req_i,
    input  logic             adv_i,
    // grant
    output logic [    N-1:0] gnt_o,
    output logic [IDX_W-1:0] gnt_idx_o,
    output logic             gnt_valid_o
);

  localparam logic [IDX_W-1:0] LAST_IDX = IDX_W'(N - 1);

  if (N < 1) begin : g_chk
    $fatal(1, "ogv_arb_rr: N must be at least 1");
  end

  logic [IDX_W-1:0] ptr_q;
  logic [    N-1:0] upper_mask;  // requesters at or above the pointer
  logic [    N-1:0] upper_gnt;
  logic [IDX_W-1:0] upper_idx;
  logic             upper_valid;
  logic [    N-1:0] all_gnt;
  logic [IDX_W-1:0] all_idx;
  logic             all_valid;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) upper_mask[i] = (IDX_W'(i) >= ptr_q);
  end

  ogv_arb_fixed #(
      .N(N)
  ) u_upper (
      .req_i      (req_i & upper_mask),
      .gnt_o      (upper_gnt),
      .gnt_idx_o  (upper_idx),
      .gnt_valid_o(upper_valid)
  );

  ogv_arb_fixed #(
      .N(N)
  ) u_all (
      .req_i      (req_i),
      .gnt_o      (all_gnt),
      .gnt_idx_o  (all_idx),
      .gnt_valid_o(all_valid)
  );

  assign gnt_o       = upper_valid ? upper_gnt : all_gnt;
  assign gnt_idx_o   = upper_valid ? upper_idx : all_idx;
  assign gnt_valid_o = all_valid;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else if (adv_i && gnt_valid_o) begin
      ptr_q <= (gnt_idx_o == LAST_IDX) ? '0 : gnt_idx_o + 1'b1;
    end
  end

endmodule
