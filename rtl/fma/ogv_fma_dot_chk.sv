// ogv_fma_dot_chk: checker of an FMA lane's FDOT4 beats.
// Function : an FDOT4 beat (dot_i.en with in_valid_i) has the operation the
//            lane's FDOT4 mode needs (FMT_FP32, no widening, no negation, the
//            addend present); the FDOT4 addend shift of each half stays inside
//            its path's adder field (the wide path's clamp, the narrow path's
//            far addend), as the FMA formatter's LIMIT circuit keeps the FMA
//            shift; and the addend pass of a half only happens on
//            an FDOT4 beat in S5.
// Latency  : checks every clk edge after the first reset, outside reset.
// Handshake: none (observer only).
module ogv_fma_dot_chk #(
    localparam int unsigned SHW  = 8,
    localparam int unsigned WF_W = ogv_fma_lane_pkg::WF_W,
    localparam int unsigned WF_N = ogv_fma_lane_pkg::WF_N
) (
    input logic                        clk,
    input logic                        rst_ni,
    input logic                        in_valid_i,
    input ogv_pkg::fma_op_t            op_i,
    input ogv_pkg::fma_dot_t           dot_i,
    input logic              [SHW-1:0] sh_w_i,      // FDOT4 addend shift, wide path (S1)
    input logic              [SHW-1:0] sh_n_i,      // narrow path
    input logic                        far_w_i,
    input logic                        far_n_i,
    input logic                        s5_valid_i,
    input logic                        dot_s5_i,
    input logic                        pass_w_i,    // S5 addend pass, wide path
    input logic                        pass_n_i
);

  import ogv_pkg::*;

  logic unused;
  assign unused = ^{op_i.rm, dot_i.fmt_a, dot_i.fmt_b};

  // Checks start with the first reset (random initial state before it).
  logic rst_seen_q;
  logic chk_off;
  initial rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  assign chk_off = !rst_ni || !rst_seen_q;

  a_dot_op :
  assert property (@(posedge clk) disable iff (chk_off)
      (in_valid_i && dot_i.en) |-> (op_i.fmt == FMT_FP32 && !op_i.widen && !op_i.neg_prod
                                   && !op_i.neg_add && !op_i.no_add))
  else $error("ogv_fma_lane: FDOT4 beat with an operation other than FP32 fused add");

  a_dot_shift :
  assert property (@(posedge clk) disable iff (chk_off)
      (in_valid_i && dot_i.en) |-> ((far_w_i || sh_w_i < SHW'(WF_W))
                                   && (far_n_i || sh_n_i < SHW'(WF_N))))
  else $error("ogv_fma_lane: FDOT4 addend shift outside the adder field");

  a_pass_dot :
  assert property (@(posedge clk) disable iff (chk_off)
      (s5_valid_i && (pass_w_i || pass_n_i)) |-> dot_s5_i)
  else $error("ogv_fma_lane: addend pass on a beat that is not FDOT4");

endmodule
