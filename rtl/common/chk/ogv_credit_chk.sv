// ogv_credit_chk: checker of ogv_credit.
// Function : no take without a credit, no give past MAX, count within
//            0..MAX, avail_o consistent, count changes by give minus take,
//            INIT in the first cycle after reset.
// Latency  : checks every clk edge outside reset.
// Handshake: none (observer only).
module ogv_credit_chk #(
    parameter  int unsigned MAX   = 8,
    parameter  int unsigned INIT  = MAX,
    localparam int unsigned CNT_W = $clog2(MAX + 1)
) (
    input logic             clk,
    input logic             rst_ni,
    input logic             take_i,
    input logic             give_i,
    input logic             avail_o,
    input logic [CNT_W-1:0] count_o
);

  localparam logic [CNT_W-1:0] MAX_CNT = CNT_W'(MAX);
  localparam logic [CNT_W-1:0] INIT_CNT = CNT_W'(INIT);

  a_no_take_empty :
  assert property (@(posedge clk) disable iff (!rst_ni) !(take_i && count_o == '0))
  else $error("ogv_credit: take without a credit");

  a_no_give_full :
  assert property (@(posedge clk) disable iff (!rst_ni) !(give_i && !take_i && count_o == MAX_CNT))
  else $error("ogv_credit: give past MAX");

  // The range check is meaningful only when count_o can encode values above MAX.
  if ((1 << CNT_W) - 1 > MAX) begin : g_range
    a_range :
    assert property (@(posedge clk) disable iff (!rst_ni) count_o <= MAX_CNT)
    else $error("ogv_credit: count above MAX");
  end

  a_avail :
  assert property (@(posedge clk) disable iff (!rst_ni) avail_o == (count_o != '0))
  else $error("ogv_credit: avail_o disagrees with count_o");

  // Expected count one cycle later, from the accepted events of this cycle.
  logic             take_ok;
  logic             give_ok;
  logic             check_step_q;
  logic [CNT_W-1:0] exp_cnt_q;

  assign take_ok = take_i && (count_o != '0);
  assign give_ok = give_i && ((count_o != MAX_CNT) || take_ok);

  always_ff @(posedge clk) begin
    check_step_q <= rst_ni;
    exp_cnt_q    <= count_o + CNT_W'(give_ok) - CNT_W'(take_ok);
  end

  a_step :
  assert property (@(posedge clk) disable iff (!rst_ni) check_step_q |-> count_o == exp_cnt_q)
  else $error("ogv_credit: count does not follow take and give");

  // Value after reset (twin of the proof's a_init): the first cycle out of
  // reset holds INIT. Checks start with the first reset, as the state before
  // it is unknown (random initial values in simulation). Checker-only state.
  logic rst_seen_q;
  logic after_rst_q;
  initial rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  always_ff @(posedge clk) begin
    after_rst_q <= !rst_ni;
  end

  a_init :
  assert property (@(posedge clk) disable iff (!rst_ni || !rst_seen_q)
      after_rst_q |-> count_o == INIT_CNT)
  else $error("ogv_credit: count after reset is not INIT");

endmodule
