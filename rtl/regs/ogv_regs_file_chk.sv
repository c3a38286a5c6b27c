// ogv_regs_file_chk: assertions of the core-domain register file, bound into
// ogv_regs_file.
// Function : checks the register-block chapter's rules: one access at a time
//            (no request while a reply is pending), a request is a one-cycle
//            pulse, the reply is held with its data until the crossing takes
//            it, and the applied configuration (core.cfg, core.mpu) changes
//            only in the cycle after one with an apply pending and the core
//            idle.
// Latency  : none (checker only).
// Handshake: none.
module ogv_regs_file_chk #(
    parameter  ogv_pkg::cfg_t CFG  = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NMPU = CFG.nmpu,
    localparam int unsigned   DW   = ogv_pkg::AXIL_DATA_W
) (
    input logic                            clk,
    input logic                            rst_ni,
    input logic                            req_valid_i,
    input logic                            rsp_valid_o,
    input logic                            rsp_ready_i,
    input logic                 [  DW-1:0] rsp_rdata_o,
    input logic                            rsp_pend_q,
    input logic                            apply_pend_q,
    input logic                            core_idle,
    input ogv_pkg::core_cfg_t              applied_cfg_q,
    input ogv_pkg::mpu_region_t [NMPU-1:0] applied_mpu_q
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

  logic                            req_q;  // request in the previous cycle
  logic                            hold_q;  // reply offered and not taken
  logic                            idle_q;  // no reply and no request
  logic                            apply_q;  // apply pending and core idle
  logic                            seen_q;  // one cycle since reset seen
  logic                 [  DW-1:0] data_q;
  ogv_pkg::core_cfg_t              cfg_q;
  ogv_pkg::mpu_region_t [NMPU-1:0] mpu_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      req_q   <= 1'b0;
      hold_q  <= 1'b0;
      idle_q  <= 1'b0;
      apply_q <= 1'b0;
      seen_q  <= 1'b0;
    end else begin
      req_q   <= req_valid_i;
      hold_q  <= rsp_valid_o && !rsp_ready_i;
      idle_q  <= !rsp_valid_o && !req_valid_i;
      apply_q <= apply_pend_q && core_idle;
      seen_q  <= 1'b1;
    end
    data_q <= rsp_rdata_o;
    cfg_q  <= applied_cfg_q;
    mpu_q  <= applied_mpu_q;
  end

  a_one_access :
  assert property (req_valid_i |-> !rsp_pend_q)
  else $error("ogv_regs_file: request while a reply is pending");

  a_req_pulse :
  assert property (req_q |-> !req_valid_i)
  else $error("ogv_regs_file: request longer than one cycle");

  a_rsp_follows_req :
  assert property (req_q |-> rsp_valid_o)
  else $error("ogv_regs_file: no reply the cycle after a request");

  a_rsp_held :
  assert property (hold_q |-> rsp_valid_o && (rsp_rdata_o == data_q))
  else $error("ogv_regs_file: reply withdrawn or changed before the crossing took it");

  a_rsp_only_after_req :
  assert property (idle_q |-> !rsp_valid_o)
  else $error("ogv_regs_file: reply without a request");

  a_apply_safe :
  assert property (seen_q && ((applied_cfg_q != cfg_q) || (applied_mpu_q != mpu_q)) |-> apply_q)
  else $error("ogv_regs_file: applied configuration changed outside an idle apply");

endmodule

bind ogv_regs_file ogv_regs_file_chk #(
    .CFG(CFG)
) u_regs_file_chk (
    .clk          (clk),
    .rst_ni       (rst_ni),
    .req_valid_i  (req_valid_i),
    .rsp_valid_o  (rsp_valid_o),
    .rsp_ready_i  (rsp_ready_i),
    .rsp_rdata_o  (rsp_rdata_o),
    .rsp_pend_q   (rsp_pend_q),
    .apply_pend_q (apply_pend_q),
    .core_idle    (core.status.idle),
    .applied_cfg_q(applied_cfg_q),
    .applied_mpu_q(applied_mpu_q)
);
