// ogv_div_lane_tb: simulation wrapper of ogv_div_lane for the divide lane bench.
// Function : flat ports for the testbench (format, rounding mode and flags as
//            plain vectors, a TAG_W-bit operation tag, the recurrence-busy
//            observable); the lane is configuration-free, CONFIG is accepted
//            for the shared unit runner and only range-checked.
// Latency  : none added (wiring only); the lane's variable latency applies.
// Handshake: the lane's own: in_valid_i/in_ready_o, out_valid_o/out_ready_i.
module ogv_div_lane_tb #(
    parameter int unsigned CONFIG = 0,
    parameter int unsigned TAG_W  = 4
) (
    input  logic             clk,
    input  logic             rst_ni,
    input  logic             flush_i,
    // request
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [      1:0] fmt_i,
    input  logic             sqrt_i,
    input  logic [      2:0] rm_i,
    input  logic [      1:0] act_i,
    input  logic [     63:0] x_i,
    input  logic [     63:0] y_i,
    input  logic [TAG_W-1:0] tag_i,
    // result
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [     63:0] res_o,
    output logic [      9:0] flags_o,
    output logic [TAG_W-1:0] tag_o,
    // residue check
    output logic [      1:0] res_err_o,
    output logic [TAG_W-1:0] res_err_tag_o,
    input  logic [      1:0] res_inj_i,
    output logic             busy_o,
    // observable
    output logic             iter_o
);

  if (CONFIG > 1) begin : g_chk_config
    $fatal(1, "ogv_div_lane_tb: CONFIG must be 0 or 1");
  end
  if (TAG_W < 1) begin : g_chk_tag_w
    $fatal(1, "ogv_div_lane_tb: TAG_W must be at least 1");
  end

  ogv_pkg::flags_t [1:0] flags;

  assign flags_o = flags;

  ogv_div_lane #(
      .TAG_W(TAG_W)
  ) u_lane (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .in_valid_i   (in_valid_i),
      .in_ready_o   (in_ready_o),
      .fmt_i        (ogv_pkg::fp_fmt_e'(fmt_i)),
      .sqrt_i       (sqrt_i),
      .rm_i         (ogv_pkg::rm_e'(rm_i)),
      .act_i        (act_i),
      .x_i          (x_i),
      .y_i          (y_i),
      .tag_i        (tag_i),
      .out_valid_o  (out_valid_o),
      .out_ready_i  (out_ready_i),
      .res_o        (res_o),
      .flags_o      (flags),
      .tag_o        (tag_o),
      .res_err_o    (res_err_o),
      .res_err_tag_o(res_err_tag_o),
      .res_inj_i    (res_inj_i),
      .busy_o       (busy_o),
      .iter_o       (iter_o)
  );

endmodule
