// ogv_cg_region_formal: formal wrapper of ogv_cg_region for SymbiYosys (prove).
// Function : free busy, wake, force and test-enable terms; reset forced in the
//            first cycle, then free. Proves the rules of the enable of the
//            clock gating chapter (Enable), which ogv_cg_chk asserts: open with
//            a wake term, after a reset or force cycle and for HOLD cycles
//            after the last busy, wake or force cycle; closed only after HOLD
//            such idle cycles; opened only by a wake term or a load term of
//            the cycle before; the gated flag is the enable's inverse; the
//            hold counter loads HOLD and counts down to zero, within 0..HOLD.
// Latency  : none (verification only).
// Handshake: none.
module ogv_cg_region_formal #(
    parameter int unsigned HOLD = ogv_pkg::CG_HOLD
) (
    input logic clk,
    input logic rst_ni,
    input logic test_en_i,
    input logic force_i,
    input logic busy_i,
    input logic wake_i
);

  localparam int unsigned HW = $clog2(HOLD + 1);
  localparam int unsigned RW = $clog2(HOLD + 2);

  logic clk_g;
  logic en;
  logic gated;

  ogv_cg_region #(
      .HOLD(HOLD)
  ) u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .force_i  (force_i),
      .busy_i   (busy_i),
      .wake_i   (wake_i),
      .clk_o    (clk_g),
      .en_o     (en),
      .gated_o  (gated)
  );

  // Reset in the first cycle.
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  // Consecutive earlier cycles without busy, wake or force (saturating at
  // HOLD + 1), as ogv_cg_chk counts them; the previous cycle's terms.
  logic          load;
  logic [RW-1:0] idle_run_q;
  logic          load_q;
  logic          rst_q;
  logic          force_q;
  logic          en_q;

  assign load = busy_i || wake_i || force_i;

  always_ff @(posedge clk) begin
    if (!rst_ni || load) begin
      idle_run_q <= '0;
    end else if (32'(idle_run_q) <= HOLD) begin
      idle_run_q <= idle_run_q + 1'b1;
    end
    load_q  <= load || !rst_ni;
    rst_q   <= !rst_ni;
    force_q <= force_i;
    en_q    <= en;
  end

  always_comb begin
    if (!init_q) begin
      if (rst_q) a_reset_open : assert (en);
      if (rst_ni) begin
        a_gated_flag : assert (gated == !en);
        a_hold_range : assert (32'(u_dut.hold_q) <= HOLD);
        if (wake_i) a_wake_open : assert (en);
        if (force_q) a_force_open : assert (en);
        if (!en) a_close_after_hold : assert (32'(idle_run_q) >= HOLD);
        if (32'(idle_run_q) < HOLD) a_hold_open : assert (en);
        if (en && !en_q) a_open_cause : assert (wake_i || load_q);
      end
    end
  end

  // The counter's steps: load in a load or reset cycle, else count down to 0.
  logic [HW-1:0] hold_exp_q;
  logic          step_q;

  always_ff @(posedge clk) begin
    step_q <= !init_q;
    if (load || !rst_ni) hold_exp_q <= HW'(HOLD);
    else if (u_dut.hold_q != '0) hold_exp_q <= u_dut.hold_q - 1'b1;
    else hold_exp_q <= '0;
  end

  always_comb begin
    if (!init_q && step_q) a_hold_step : assert (u_dut.hold_q == hold_exp_q);
  end

endmodule
