// ogv_safety_regs_if: register block <-> safety manager (both in clk domain).
// Function : software controls (syndrome clear, counter clear, injection,
//            lane-compare arm and pass counter clear) into the safety
//            manager; syndrome, first error, level, counters, lane-compare
//            status, pass counter and last result and the fault interrupt
//            request back.
// Latency  : controls are one-cycle pulses acted on in the next cycle; state
//            reflects reports of earlier cycles.
// Handshake: none (pulses and levels).
interface ogv_safety_regs_if;
  localparam int unsigned NS = ogv_pkg::NFSRC;
  localparam int unsigned CW = ogv_safety_pkg::CNT_W;

  // register block -> safety manager
  logic synd_clr;  // pulse: clear bits in synd_clr_mask
  logic [NS-1:0] synd_clr_mask;
  logic cnt_clr;  // pulse: clear counter cnt_clr_idx
  logic [2:0] cnt_clr_idx;
  logic rcnt_clr;  // pulse: clear residue block counter rcnt_clr_idx
  logic [3:0] rcnt_clr_idx;
  logic inj_wr;  // pulse: inject once with inj
  ogv_safety_pkg::inject_t inj;  // inj.valid unused
  logic lc_arm;  // pulse: arm the lane compare
  logic lc_cnt_clr;  // pulse: clear the lane-compare pass counter
  // safety manager -> register block
  logic [NS-1:0] synd;  // sticky bit per source
  ogv_safety_pkg::first_err_t first;
  ogv_pkg::fault_level_e level;
  logic [NS-1:0][CW-1:0] cnt;
  logic [ogv_pkg::NRBLK-1:0][CW-1:0] rcnt;  // residue reports per block code
  logic irq_req;  // pulse: a fault was reported
  logic [ogv_safety_pkg::LC_STATUS_W-1:0] lc_status;
  logic [ogv_safety_pkg::LC_PCNT_W-1:0] lc_passcnt;  // diagnostics without mismatch
  ogv_safety_pkg::lc_last_t lc_last;  // last diagnostic's result

  modport regs(
      output synd_clr,
      output synd_clr_mask,
      output cnt_clr,
      output cnt_clr_idx,
      output rcnt_clr,
      output rcnt_clr_idx,
      output inj_wr,
      output inj,
      output lc_arm,
      output lc_cnt_clr,
      input synd,
      input first,
      input level,
      input cnt,
      input rcnt,
      input irq_req,
      input lc_status,
      input lc_passcnt,
      input lc_last
  );
  modport safety(
      input synd_clr,
      input synd_clr_mask,
      input cnt_clr,
      input cnt_clr_idx,
      input rcnt_clr,
      input rcnt_clr_idx,
      input inj_wr,
      input inj,
      input lc_arm,
      input lc_cnt_clr,
      output synd,
      output first,
      output level,
      output cnt,
      output rcnt,
      output irq_req,
      output lc_status,
      output lc_passcnt,
      output lc_last
  );
endinterface
