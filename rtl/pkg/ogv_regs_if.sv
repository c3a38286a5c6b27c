// ogv_regs_if: register block <-> core domain (clk side of the crossing).
// Function : applied (shadowed) configuration and MPU regions into the core;
//            status, counters and interrupt/fault events back.
// Latency  : configuration changes only when the core reports idle and a
//            shadow apply is pending (safe point); events are pulses.
// Handshake: none beyond the safe-point rule.
interface ogv_regs_if #(
    parameter ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE
);
  // register block -> core
  ogv_pkg::core_cfg_t                   cfg;
  ogv_pkg::mpu_region_t  [CFG.nmpu-1:0] mpu;
  // core -> register block
  ogv_pkg::core_status_t                status;
  logic                                 done_evt;  // command with IRQ flag committed
  // register block -> core, not shadowed: CG_CTRL.DIS (clock gating off)
  logic                                 cg_dis;

  modport regs(output cfg, output mpu, input status, input done_evt, output cg_dis);
  modport core(input cfg, input mpu, output status, output done_evt, input cg_dis);
  modport cmd(input cfg);  // front end: watchdog limit
  modport lsu(input cfg, input mpu);  // AXI attributes, timeout, MPU regions
endinterface
