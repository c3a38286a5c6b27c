// ogv_fifo_formal: formal wrapper of ogv_fifo for SymbiYosys (prove mode).
// Function : free inputs drive the FIFO (illegal pushes and pops included);
//            reset is forced in the first cycle. Proves the properties of
//            ogv_fifo_chk (count range, full/empty consistent, count step,
//            head stable) and data order: an entry chosen by the solver
//            (track_i) leaves the head with the data it was pushed with.
//            Pointer and storage invariants make the induction close.
// Latency  : none (verification only).
// Handshake: none.
module ogv_fifo_formal #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 3
) (
    input logic             clk,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             push_i,
    input logic [WIDTH-1:0] wdata_i,
    input logic             pop_i,
    input logic             track_i
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [CNT_W-1:0] FULL_CNT = CNT_W'(DEPTH);

  logic             full;
  logic             empty;
  logic [WIDTH-1:0] rdata;
  logic [CNT_W-1:0] count;

  ogv_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk    (clk),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (push_i),
      .wdata_i(wdata_i),
      .full_o (full),
      .pop_i  (pop_i),
      .rdata_o(rdata),
      .empty_o(empty),
      .count_o(count)
  );

  // Reset in the first cycle.
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  logic             acc_push;
  logic             acc_pop;
  logic             check_step_q;
  logic [CNT_W-1:0] exp_cnt_q;
  logic             head_hold_q;
  logic [WIDTH-1:0] head_q;

  assign acc_push = push_i && !full;
  assign acc_pop  = pop_i && !empty;

  always_ff @(posedge clk) begin
    check_step_q <= rst_ni;
    exp_cnt_q    <= flush_i ? '0 : count + CNT_W'(acc_push) - CNT_W'(acc_pop);
    head_hold_q  <= rst_ni && !empty && !pop_i && !flush_i;
    head_q       <= rdata;
  end

  // Tracked entry: entries ahead of it and its data.
  logic             trk_q;
  logic [CNT_W-1:0] ahead_q;
  logic [WIDTH-1:0] tdata_q;
  logic [  PTR_W:0] trk_idx_sum;
  logic [PTR_W-1:0] trk_idx;

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      trk_q <= 1'b0;
    end else if (!trk_q && acc_push && track_i) begin
      trk_q   <= 1'b1;
      tdata_q <= wdata_i;
      ahead_q <= count - CNT_W'(acc_pop);
    end else if (trk_q && acc_pop) begin
      if (ahead_q == '0) trk_q <= 1'b0;
      else ahead_q <= ahead_q - 1'b1;
    end
  end

  assign trk_idx_sum = (PTR_W + 1)'(u_dut.rptr_q) + (PTR_W + 1)'(ahead_q);
  assign trk_idx = (trk_idx_sum >= (PTR_W + 1)'(DEPTH)) ? PTR_W'(trk_idx_sum - (PTR_W + 1)'(DEPTH))
                                                        : PTR_W'(trk_idx_sum);

  logic [PTR_W:0] wptr_exp_sum;
  assign wptr_exp_sum = (PTR_W + 1)'(u_dut.rptr_q) + (PTR_W + 1)'(count);

  always_ff @(posedge clk) begin
    if (rst_ni && !init_q) begin
      // properties shared with ogv_fifo_chk
      a_count_range : assert (count <= FULL_CNT);
      a_empty_consistent : assert (empty == (count == '0));
      a_full_consistent : assert (full == (count == FULL_CNT));
      if (check_step_q) a_count_step : assert (count == exp_cnt_q);
      if (head_hold_q) a_head_stable : assert (rdata == head_q);
      // data order
      if (trk_q && acc_pop && ahead_q == '0) a_data : assert (rdata == tdata_q);
      // invariants
      a_rptr_range : assert ((PTR_W + 1)'(u_dut.rptr_q) < (PTR_W + 1)'(DEPTH));
      a_wptr_range : assert ((PTR_W + 1)'(u_dut.wptr_q) < (PTR_W + 1)'(DEPTH));
      a_ptr_count :
      assert (wptr_exp_sum == (PTR_W + 1)'(u_dut.wptr_q)
          || wptr_exp_sum == (PTR_W + 1)'(u_dut.wptr_q) + (PTR_W + 1)'(DEPTH));
      if (trk_q) a_trk_ahead : assert (ahead_q < count);
      if (trk_q) a_trk_mem : assert (u_dut.mem_q[trk_idx] == tdata_q);
    end
  end

endmodule
