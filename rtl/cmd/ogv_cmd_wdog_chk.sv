// ogv_cmd_wdog_chk: assertions of the command watchdog, bound into
// ogv_cmd_wdog.
// Function : checks the command chapter's watchdog rules against a count of
//            consecutive stall cycles kept here from the ports: a cycle that
//            is not a stall (or a limit of 0) clears the count; the count
//            steps by one per stall cycle, never wraps and stays below the
//            limit; exactly one report, in the cycle after the limit-th stall
//            cycle of a stall, none otherwise; expired_o is set with the first
//            report and held.
// Latency  : none (checker only).
// Handshake: none.
module ogv_cmd_wdog_chk (
    input logic        clk,
    input logic        rst_ni,
    input logic [31:0] limit_i,
    input logic        fe_pending_i,
    input logic        fe_accept_i,
    input logic        cq_busy_i,
    input logic        commit_i,
    input logic        fault_valid,
    input logic        expired_o,
    input logic [31:0] cnt_q
);

  // Checks start with the first reset: before it, state and inputs are unknown
  // (random initial values in simulation). Checker-only state.
  logic rst_seen_q;
  logic chk_off;
  initial rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  assign chk_off = !rst_ni || !rst_seen_q;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (chk_off);

  logic        stall;  // stall cycle of the oldest command (command chapter)
  logic [32:0] run_q;  // consecutive stall cycles, saturating at the limit
  logic        due_q;  // the previous cycle was the limit-th stall cycle

  assign stall = cq_busy_i ? !commit_i : (fe_pending_i && !fe_accept_i);

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      run_q <= '0;
      due_q <= 1'b0;
    end else begin
      due_q <= stall && (limit_i != '0) && (run_q + 1'b1 == {1'b0, limit_i});
      if (!stall || limit_i == '0) run_q <= '0;
      else if (run_q != {1'b0, limit_i}) run_q <= run_q + 1'b1;
    end
  end

  logic        clr_q;  // the previous cycle was not a stall (or the limit 0)
  logic        stp_q;  // the previous cycle was a stall
  logic [31:0] cnt_prev_q;
  logic        exp_prev_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      clr_q      <= 1'b0;
      stp_q      <= 1'b0;
      exp_prev_q <= 1'b0;
    end else begin
      clr_q      <= !stall || (limit_i == '0);
      stp_q      <= stall && (limit_i != '0);
      exp_prev_q <= expired_o;
    end
    cnt_prev_q <= cnt_q;
  end

  a_clear :
  assert property (clr_q |-> cnt_q == '0)
  else $error("ogv_cmd_wdog: count not cleared by a cycle of progress");

  a_step :
  assert property (stp_q |-> (33'(cnt_q) == 33'(cnt_prev_q) + 1'b1) || (cnt_q == cnt_prev_q))
  else $error("ogv_cmd_wdog: count neither stepped by one nor held in a stall");

  a_below_limit :
  assert property (limit_i != '0 |-> cnt_q < limit_i)
  else $error("ogv_cmd_wdog: count at or above the limit");

  a_report :
  assert property (fault_valid == due_q)
  else $error("ogv_cmd_wdog: report not exactly once, after the limit-th stall cycle");

  a_expired_set :
  assert property (fault_valid |-> expired_o)
  else $error("ogv_cmd_wdog: report without expired_o");

  a_expired_held :
  assert property (exp_prev_q |-> expired_o)
  else $error("ogv_cmd_wdog: expired_o dropped before reset");

endmodule

bind ogv_cmd_wdog ogv_cmd_wdog_chk u_wdog_chk (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .limit_i     (limit_i),
    .fe_pending_i(fe_pending_i),
    .fe_accept_i (fe_accept_i),
    .cq_busy_i   (cq_busy_i),
    .commit_i    (commit_i),
    .fault_valid (fault.valid),
    .expired_o   (expired_o),
    .cnt_q       (cnt_q)
);
