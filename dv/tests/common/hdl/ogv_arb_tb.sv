// ogv_arb_tb: test harness of the arbiters.
// Function : one ogv_arb_rr and one ogv_arb_fixed on the same requests,
//            for N = 5 (req_i), plus round-robin arbiters with N = 4 and N = 1
//            on the low request bits, so one build covers three sizes. The
//            fixed arbiter also gets the clocked checker (concurrent twins
//            of its proof; the cell itself has no clock).
// Latency  : as the cells.
// Handshake: as the cells.
module ogv_arb_tb #(
    parameter  int unsigned N     = 5,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    // clock and reset
    input  logic             clk,
    input  logic             rst_ni,
    // requests
    input  logic [    N-1:0] req_i,
    input  logic             adv_i,
    // round-robin grant
    output logic [    N-1:0] gnt_o,
    output logic [IDX_W-1:0] gnt_idx_o,
    output logic             gnt_valid_o,
    // fixed-priority grant
    output logic [    N-1:0] fix_gnt_o,
    output logic [IDX_W-1:0] fix_gnt_idx_o,
    output logic             fix_gnt_valid_o,
    // round-robin grant, N = 4 on req_i[3:0]
    output logic [      3:0] rr4_gnt_o,
    output logic [      1:0] rr4_gnt_idx_o,
    output logic             rr4_gnt_valid_o,
    // round-robin grant, N = 1 on req_i[0]
    output logic             rr1_gnt_o,
    output logic             rr1_gnt_idx_o,
    output logic             rr1_gnt_valid_o
);

  ogv_arb_rr #(
      .N(N)
  ) u_rr (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .adv_i      (adv_i),
      .gnt_o      (gnt_o),
      .gnt_idx_o  (gnt_idx_o),
      .gnt_valid_o(gnt_valid_o)
  );

  ogv_arb_fixed #(
      .N(N)
  ) u_fixed (
      .req_i      (req_i),
      .gnt_o      (fix_gnt_o),
      .gnt_idx_o  (fix_gnt_idx_o),
      .gnt_valid_o(fix_gnt_valid_o)
  );

  ogv_arb_chk #(
      .N          (N),
      .ROUND_ROBIN(1'b0),
      .CLOCKED    (1'b1)
  ) u_fixed_chk (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .adv_i      (1'b0),
      .gnt_o      (fix_gnt_o),
      .gnt_idx_o  (fix_gnt_idx_o),
      .gnt_valid_o(fix_gnt_valid_o)
  );

  ogv_arb_rr #(
      .N(4)
  ) u_rr4 (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .req_i      (req_i[3:0]),
      .adv_i      (adv_i),
      .gnt_o      (rr4_gnt_o),
      .gnt_idx_o  (rr4_gnt_idx_o),
      .gnt_valid_o(rr4_gnt_valid_o)
  );

  ogv_arb_rr #(
      .N(1)
  ) u_rr1 (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .req_i      (req_i[0]),
      .adv_i      (adv_i),
      .gnt_o      (rr1_gnt_o),
      .gnt_idx_o  (rr1_gnt_idx_o),
      .gnt_valid_o(rr1_gnt_valid_o)
  );

endmodule
