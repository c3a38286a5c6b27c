// ogv_credit_formal: formal wrapper of ogv_credit for SymbiYosys (prove mode).
// Function : free take and give (illegal ones included); reset forced in the
//            first cycle. Proves the properties of ogv_credit_chk: count
//            within 0..MAX, avail_o consistent, count changes by the accepted
//            give minus the accepted take, and INIT after reset.
// Latency  : none (verification only).
// Handshake: none.
module ogv_credit_formal #(
    parameter int unsigned MAX  = 5,
    parameter int unsigned INIT = MAX
) (
    input logic clk,
    input logic rst_ni,
    input logic take_i,
    input logic give_i
);

  localparam int unsigned CNT_W = $clog2(MAX + 1);
  localparam logic [CNT_W-1:0] MAX_CNT = CNT_W'(MAX);

  logic             avail;
  logic [CNT_W-1:0] count;

  ogv_credit #(
      .MAX (MAX),
      .INIT(INIT)
  ) u_dut (
      .clk    (clk),
      .rst_ni (rst_ni),
      .take_i (take_i),
      .give_i (give_i),
      .avail_o(avail),
      .count_o(count)
  );

  // Reset in the first cycle.
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  logic             take_ok;
  logic             give_ok;
  logic             check_step_q;
  logic             after_rst_q;
  logic [CNT_W-1:0] exp_cnt_q;

  assign take_ok = take_i && (count != '0);
  assign give_ok = give_i && ((count != MAX_CNT) || take_ok);

  always_ff @(posedge clk) begin
    check_step_q <= rst_ni;
    after_rst_q  <= !rst_ni;
    exp_cnt_q    <= count + CNT_W'(give_ok) - CNT_W'(take_ok);
  end

  always_ff @(posedge clk) begin
    if (rst_ni && !init_q) begin
      a_range : assert (count <= MAX_CNT);
      a_avail : assert (avail == (count != '0));
      if (check_step_q) a_step : assert (count == exp_cnt_q);
      if (after_rst_q) a_init : assert (count == CNT_W'(INIT));
    end
  end

endmodule
