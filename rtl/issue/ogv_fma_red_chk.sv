// ogv_fma_red_chk: bound assertions of the reduction step program
//            (ogv_fma_red_seq) and its handshake with the FMA sequencer.
// Function : a reduction step launches only while offered and with its
//            partial operands present; nothing launches for a reduction head
//            before its first step is offered; a launched step takes no
//            partial from the early bus of an FP64 reduction; a step without VRF read or write
//            reads nothing; the queue-cost count-down never passes zero; the
//            program runs only with a head in the queue.
// Latency  : checks only.
// Handshake: none.
module ogv_fma_red_chk (
    input logic                                               clk,
    input logic                                               rst_ni,
    input logic                                               flush_i,
    input logic                                               head_valid_i,
    input logic                                               launch_i,
    input logic                                               active,
    input logic                                               waiting,
    input logic                                               ready,
    input logic                                               pfree,
    input logic                      [ogv_issue_pkg::NRD-1:0] rd_en,
    input logic                                               has_dst,
    input logic                                               early_ok,
    input ogv_fma_red_pkg::red_src_e                          xsrc,
    input ogv_fma_red_pkg::red_src_e                          ysrc,
    input logic                                               ldec_i,
    input logic                                               debt
);

  import ogv_fma_red_pkg::*;

  // Checks start with the first reset (random initial values before it).
  logic rst_seen_q;
  logic chk_off;
  initial rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  assign chk_off = !rst_ni || !rst_seen_q;

  a_red_launch_ready :
  assert property (@(posedge clk) disable iff (chk_off) (launch_i && active) |-> ready)
  else $error("ogv_fma_red_seq: a reduction step launched without its partial operands");

  a_red_no_early_launch :
  assert property (@(posedge clk) disable iff (chk_off) waiting |-> !launch_i)
  else $error("ogv_fma_red_seq: a launch for a reduction head before its first step");

  a_red_head :
  assert property (@(posedge clk) disable iff (chk_off) (active && !flush_i) |-> head_valid_i)
  else $error("ogv_fma_red_seq: a reduction program without a head");

  a_red_early_src :
  assert property (@(posedge clk) disable iff (chk_off)
      (launch_i && active && (xsrc == RSRC_EARLY || ysrc == RSRC_EARLY)) |-> early_ok)
  else $error("ogv_fma_red_seq: an early-bus partial of an FP64 reduction");

  a_red_pfree :
  assert property (@(posedge clk) disable iff (chk_off)
      (active && pfree) |-> (rd_en == '0 && !has_dst))
  else $error("ogv_fma_red_seq: a step free of the bank phase reads or writes the VRF");

  a_red_debt :
  assert property (@(posedge clk) disable iff (chk_off) ldec_i |-> debt)
  else $error("ogv_fma_red_seq: queue cost counted down past zero");

endmodule
