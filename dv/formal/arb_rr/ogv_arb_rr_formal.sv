// ogv_arb_rr_formal: formal wrapper of ogv_arb_rr for SymbiYosys (prove mode).
// Function : free requests and advance; reset forced in the first cycle.
//            Proves the properties of ogv_arb_chk: grant one-hot, only to a
//            requester, valid exactly with a request, index matching, and
//            fairness (a requester that stays asserted sees at most N-1
//            advanced grants to others). The invariant that closes the
//            induction: waited grants plus the distance from the pointer to
//            the requester never exceed N-1.
// Latency  : none (verification only).
// Handshake: none.
module ogv_arb_rr_formal #(
    parameter int unsigned N = 3
) (
    input logic         clk,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         adv_i
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned WAIT_W = $clog2(N + 1);
  localparam int unsigned SUM_W = WAIT_W + IDX_W + 1;

  logic [    N-1:0] gnt;
  logic [IDX_W-1:0] gnt_idx;
  logic             gnt_valid;

  ogv_arb_rr #(
      .N(N)
  ) u_dut (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .adv_i      (adv_i),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  // Reset in the first cycle.
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  always_ff @(posedge clk) begin
    if (rst_ni && !init_q) begin
      a_onehot : assert ((gnt & (gnt - 1'b1)) == '0);
      a_to_requester : assert ((gnt & ~req_i) == '0);
      a_valid : assert (gnt_valid == (|req_i));
      a_grant_when_valid : assert (!gnt_valid || gnt != '0);
      a_index : assert (!gnt_valid || gnt[gnt_idx]);
      a_ptr_range : assert ((IDX_W + 1)'(u_dut.ptr_q) < (IDX_W + 1)'(N));
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_fair
    logic [WAIT_W-1:0] wait_q;
    logic [ SUM_W-1:0] ptr_dist;  // (i - pointer) mod N
    always_ff @(posedge clk) begin
      if (!rst_ni || !req_i[i] || (adv_i && gnt[i])) begin
        wait_q <= '0;
      end else if (adv_i && gnt_valid && (wait_q != WAIT_W'(N))) begin
        wait_q <= wait_q + 1'b1;
      end
    end
    assign ptr_dist = (SUM_W'(i) >= SUM_W'(u_dut.ptr_q)) ? SUM_W'(i) - SUM_W'(u_dut.ptr_q)
                                                    : SUM_W'(i) + SUM_W'(N) - SUM_W'(u_dut.ptr_q);
    always_ff @(posedge clk) begin
      if (rst_ni && !init_q) begin
        a_fair : assert (wait_q < WAIT_W'(N));
        a_fair_inv : assert (SUM_W'(wait_q) + ptr_dist <= SUM_W'(N - 1));
      end
    end
  end

endmodule
