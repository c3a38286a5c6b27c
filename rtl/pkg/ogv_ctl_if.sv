// ogv_ctl_if: commit broadcast to every unit.
// Function : in-order commit events (store release, history free), the flush
//            of all uncommitted work on a trap or machine check, the trapped
//            state, committed configuration; store idle status back.
// Latency  : flush is a one-cycle pulse; units drop every uncommitted
//            instruction on it and start no beat of one in the same cycle.
// Handshake: none (broadcast); commit_valid is a pulse per committed
//            instruction, at most one per cycle. The LSU drives lsu_wr_idle.
interface ogv_ctl_if;
  // commit -> units
  logic           commit_valid;  // the instruction with commit_tag committed
  ogv_pkg::tag_t  commit_tag;
  logic           flush;  // kill all uncommitted work (pulse)
  logic           trapped;  // unit is trapped until a clear-trap commits
  logic           vcfg_valid;  // a configuration command committed (pulse)
  ogv_pkg::vcfg_t vcfg;  // committed vector configuration after it
  logic           cq_busy;  // the completion queue holds an instruction
  // LSU -> commit
  logic           lsu_wr_idle;  // no committed store waits for AXI or B

  modport commit(
      output commit_valid,
      output commit_tag,
      output flush,
      output trapped,
      output vcfg_valid,
      output vcfg,
      output cq_busy,
      input lsu_wr_idle
  );
  modport unit(
      input commit_valid,
      input commit_tag,
      input flush,
      input trapped,
      input vcfg_valid,
      input vcfg,
      input cq_busy
  );
  modport lsu(
      input commit_valid,
      input commit_tag,
      input flush,
      input trapped,
      input vcfg_valid,
      input vcfg,
      input cq_busy,
      output lsu_wr_idle
  );
endinterface
