// ogv_fma_lane_tb: simulation wrapper of ogv_fma_lane for the lane testbench.
// Function : packs the lane's inputs into one stimulus word and its outputs
//            into one response word, so that the testbench writes and reads
//            one signal per cycle instead of ten. No residue injection; the
//            response carries the beat's residue error and the checkers'
//            error pulses of the cycle.
// Latency  : none added (wiring only); the lane's own latencies apply.
// Handshake: none; stimulus fields are the lane's ports, in_valid in bit 0.
module ogv_fma_lane_tb #(
    parameter int unsigned STIM_W = 1 + 9 + 3 * 64 + 3,
    parameter int unsigned RESP_W = 2 + 10 + 2 * 64 + 1 + ogv_pkg::FMA_NCHK_LANE
) (
    input  logic              clk,
    input  logic              rst_ni,
    // stimulus: {dot, c, b, a, op, in_valid}
    input  logic [STIM_W-1:0] stim_i,
    // response: {chk_err, res_err, early_res, res, flags, early_valid, out_valid}
    output logic [RESP_W-1:0] resp_o
);

  localparam int unsigned WordW = 64;
  localparam int unsigned OpW = $bits(ogv_pkg::fma_op_t);
  localparam int unsigned DotW = $bits(ogv_pkg::fma_dot_t);
  localparam int unsigned FlagsW = 2 * $bits(ogv_pkg::flags_t);

  if (STIM_W != 1 + OpW + 3 * WordW + DotW) begin : g_chk_stim
    $fatal(1, "ogv_fma_lane_tb: STIM_W does not match fma_op_t and fma_dot_t");
  end
  if (RESP_W != 2 + FlagsW + 2 * WordW + 1 + ogv_pkg::FMA_NCHK_LANE) begin : g_chk_resp
    $fatal(1, "ogv_fma_lane_tb: RESP_W does not match flags_t");
  end

  logic                                           in_valid;
  ogv_pkg::fma_op_t                               op;
  ogv_pkg::fma_dot_t                              dot;
  logic              [                      63:0] a;
  logic              [                      63:0] b;
  logic              [                      63:0] c;
  logic                                           early_valid;
  logic              [                      63:0] early_res;
  logic                                           out_valid;
  logic              [                      63:0] res;
  ogv_pkg::flags_t   [                       1:0] flags;
  logic                                           res_err;
  logic              [ogv_pkg::FMA_NCHK_LANE-1:0] chk_err;

  assign {dot, c, b, a, op, in_valid} = stim_i;
  assign resp_o = {chk_err, res_err, early_res, res, flags, early_valid, out_valid};

  ogv_fma_lane u_lane (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .in_valid_i   (in_valid),
      .op_i         (op),
      .dot_i        (dot),
      .a_i          (a),
      .b_i          (b),
      .c_i          (c),
      .early_valid_o(early_valid),
      .early_res_o  (early_res),
      .out_valid_o  (out_valid),
      .res_o        (res),
      .flags_o      (flags),
      .inj_i        ('0),
      .res_err_o    (res_err),
      .chk_err_o    (chk_err)
  );

endmodule
