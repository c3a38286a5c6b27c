// ogv_fma_lane_syn: synthesis wrapper of one FMA lane alone.
// Function : the lane behind an input register stage, as the FMA pipe's
//            operand stage feeds it (valid reset, operation, FDOT4 control and
//            operands loaded with the valid), so that the lane is timed from
//            register to register as in the pipe (syn/run_synth.sh edge
//            ogv_fma_lane_syn). Not part of the design file list.
// Latency  : one register stage ahead of the lane's own latencies.
// Handshake: none (one beat per cycle).
module ogv_fma_lane_syn (
    input  logic                                           clk,
    input  logic                                           rst_ni,
    input  logic                                           in_valid_i,
    input  ogv_pkg::fma_op_t                               op_i,
    input  ogv_pkg::fma_dot_t                              dot_i,
    input  logic              [                      63:0] a_i,
    input  logic              [                      63:0] b_i,
    input  logic              [                      63:0] c_i,
    output logic                                           early_valid_o,
    output logic              [                      63:0] early_res_o,
    output logic                                           out_valid_o,
    output logic              [                      63:0] res_o,
    output ogv_pkg::flags_t   [                       1:0] flags_o,
    input  ogv_pkg::res_inj_t                              inj_i,
    output logic                                           res_err_o,
    output logic              [ogv_pkg::FMA_NCHK_LANE-1:0] chk_err_o
);

  logic                     valid_q;
  ogv_pkg::fma_op_t         op_q;
  ogv_pkg::fma_dot_t        dot_q;
  logic              [63:0] a_q;
  logic              [63:0] b_q;
  logic              [63:0] c_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) valid_q <= 1'b0;
    else valid_q <= in_valid_i;
  end

  always_ff @(posedge clk) begin
    if (in_valid_i) begin
      op_q  <= op_i;
      dot_q <= dot_i;
      a_q   <= a_i;
      b_q   <= b_i;
      c_q   <= c_i;
    end
  end

  ogv_fma_lane u_lane (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .in_valid_i   (valid_q),
      .op_i         (op_q),
      .dot_i        (dot_q),
      .a_i          (a_q),
      .b_i          (b_q),
      .c_i          (c_q),
      .early_valid_o(early_valid_o),
      .early_res_o  (early_res_o),
      .out_valid_o  (out_valid_o),
      .res_o        (res_o),
      .flags_o      (flags_o),
      .inj_i        (inj_i),
      .res_err_o    (res_err_o),
      .chk_err_o    (chk_err_o)
  );

endmodule
