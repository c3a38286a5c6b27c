// ogv_vrf_ue_report_chk: bound assertion checker of ogv_vrf_ue_report (bound
// by ogv_vrf_bind).
// Function : from its own record per completion-queue index ("the tag has
//            made its report since its last allocation"): a port's new report
//            is of a live read whose tag has not reported, at most one port
//            reports a tag in a cycle, and a tag reports exactly in the cycle
//            in which a live read of it first returns an uncorrectable word;
//            the pending count never reaches its saturation value, and valid
//            is high exactly when the registered new reports or the pending
//            count are non-zero.
// Latency  : none (checker only).
// Handshake: observes the module's inputs, new-report flags and count.
module ogv_vrf_ue_report_chk #(
    parameter  ogv_pkg::cfg_t CFG    = ogv_pkg::CFG_EDGE,
    parameter  int unsigned   NPORT  = 8,
    parameter  int unsigned   PEND_W = 5,
    localparam int unsigned   NL     = CFG.nlanes,
    localparam int unsigned   NCQ    = CFG.cq_depth,
    localparam int unsigned   IW     = (NCQ > 1) ? $clog2(NCQ) : 1
) (
    // clock and reset
    input logic                      clk,
    input logic                      rst_ni,
    // the checked module's inputs, new-report flags and count
    input logic                      alloc_i,
    input logic [    IW-1:0]         alloc_idx_i,
    input logic [ NPORT-1:0]         live_i,
    input logic [ NPORT-1:0][IW-1:0] idx_i,
    input logic [ NPORT-1:0][NL-1:0] ue_i,
    input logic [ NPORT-1:0]         rd_new,
    input logic [ NPORT+1:0]         new_q,
    input logic                      valid_q,
    input logic [  PEND_W:0]         pend_sum,
    input logic [PEND_W-1:0]         pend_q
);

  // Checks are off while rst_ni is low and in the cycle after its release.
  logic rst_past_q;
  logic chk_off;
  always_ff @(posedge clk) begin
    rst_past_q <= rst_ni;
  end
  assign chk_off = !rst_ni || !rst_past_q;

  // done_q: the tag has made its report since its last allocation.
  logic [NCQ-1:0] done_q;
  logic [NCQ-1:0] first_ue;  // a live read of the tag returns ue this cycle
  logic [NCQ-1:0] made;  // a port reports the tag this cycle
  logic [NCQ-1:0] twice;  // two ports report the tag this cycle

  always_comb begin
    first_ue = '0;
    made     = '0;
    twice    = '0;
    for (int unsigned j = 0; j < NPORT; j++) begin
      if (live_i[j] && (|ue_i[j])) first_ue[idx_i[j]] = 1'b1;
      if (rd_new[j]) begin
        if (made[idx_i[j]]) twice[idx_i[j]] = 1'b1;
        made[idx_i[j]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      for (int unsigned x = 0; x < NCQ; x++) begin
        if (alloc_i && alloc_idx_i == IW'(x)) done_q[x] <= 1'b0;
        else if (made[x]) done_q[x] <= 1'b1;
      end
    end
  end

  for (genvar j = 0; j < NPORT; j++) begin : g_port
    a_new_live :
    assert property (@(posedge clk) disable iff (chk_off) rd_new[j] |-> live_i[j] && (|ue_i[j]))
    else $error("ogv_vrf_ue_report: port %0d reports without a live uncorrectable read", j);
  end

  for (genvar x = 0; x < NCQ; x++) begin : g_tag
    a_once :
    assert property (@(posedge clk) disable iff (chk_off) !twice[x] && !(made[x] && done_q[x]))
    else $error("ogv_vrf_ue_report: tag index %0d reported twice since its allocation", x);

    a_first :
    assert property (@(posedge clk) disable iff (chk_off) made[x] == (first_ue[x] && !done_q[x]))
    else
      $error(
          "ogv_vrf_ue_report: tag index %0d report %0b, first uncorrectable read %0b",
          x,
          made[x],
          first_ue[x] && !done_q[x]
      );
  end

  a_no_saturation :
  assert property (@(posedge clk) disable iff (chk_off) pend_sum < (PEND_W + 1)'({PEND_W{1'b1}}))
  else $error("ogv_vrf_ue_report: pending count reaches its saturation (%0d)", pend_sum);

  a_valid :
  assert property (@(posedge clk) disable iff (chk_off)
      valid_q == ((new_q != '0) || (pend_q != '0)))
  else $error("ogv_vrf_ue_report: valid differs from the registered reports and count");

endmodule
