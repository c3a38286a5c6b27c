/*
 * ogv_driver.h: small driver for Ogive-VFU.
 *
 * The register block is reached through memory-mapped 32-bit accesses at
 * dev->regs. Commands go to the AXI4-Stream command port through a function
 * the host supplies (one 64-bit beat per call, last set on the final beat of
 * a command). Functions that wait poll a bounded number of times and return
 * OGV_ETIMEOUT when the bound is reached.
 */
#ifndef OGV_DRIVER_H
#define OGV_DRIVER_H

#include <stddef.h>
#include <stdint.h>

#define OGV_OK        0
#define OGV_EID       (-1) /* ID or version mismatch */
#define OGV_ETIMEOUT  (-2) /* a poll bound was reached */
#define OGV_EARG      (-3) /* invalid argument */
#define OGV_ESTREAM   (-4) /* the stream function reported an error */
#define OGV_EBUSY     (-5) /* the lane-compare diagnostic is armed or running */

/* Pushes one command-stream beat; returns 0 on success. */
typedef int (*ogv_stream_push_fn)(void *ctx, uint64_t beat, int last);

typedef struct {
  volatile uint32_t *regs;    /* register block base */
  ogv_stream_push_fn push;    /* command stream */
  void *push_ctx;
  uint32_t nmpu;              /* MPU regions (from CFG0) */
} ogv_dev_t;

/* Checks ID and version, reads the configuration, clears the fault syndrome,
 * the counters and the interrupt status, and enables the given interrupts
 * (OGV_IRQ_DONE, OGV_IRQ_FAULT). */
int ogv_init(ogv_dev_t *dev, volatile uint32_t *regs, ogv_stream_push_fn push,
             void *push_ctx, uint32_t irq_enable);

uint32_t ogv_read(const ogv_dev_t *dev, uint32_t offset);
void ogv_write(const ogv_dev_t *dev, uint32_t offset, uint32_t value);

/* Shadowed settings: written now, used by the core after ogv_apply_shadow. */
void ogv_set_watchdog(const ogv_dev_t *dev, uint32_t limit_cycles);
void ogv_set_axi_timeout(const ogv_dev_t *dev, uint32_t timeout_cycles);
void ogv_set_axi_attr(const ogv_dev_t *dev, uint32_t attr);
int ogv_set_mpu_region(const ogv_dev_t *dev, uint32_t region, uint32_t base,
                       uint32_t limit, uint32_t attr);

/* Requests the shadow apply and waits (at most max_polls reads of STATUS)
 * until the core, once idle, has taken the shadow set. */
int ogv_apply_shadow(const ogv_dev_t *dev, uint32_t max_polls);

/* STATUS register. */
uint32_t ogv_status(const ogv_dev_t *dev);

/* Fault state: syndrome, first error, level. */
typedef struct {
  uint32_t syndrome;
  uint32_t first;
  uint32_t level;
} ogv_faults_t;

void ogv_read_faults(const ogv_dev_t *dev, ogv_faults_t *faults);

/* Clears the syndrome bits in mask and the fault interrupt status; returns
 * the fault level after the clear. */
uint32_t ogv_clear_faults(const ogv_dev_t *dev, uint32_t mask);

/* Arms a residue error injection (SAF_INJECT TARGET residue): one residue bit
 * of checker block (OGV_BLK_*) of the sub-datapath sub (0 wide, 1 narrow) of
 * lane `lane` of FMA pipe `pipe` flips once, at the next valid beat it checks.
 * Returns OGV_EARG for a field out of range. */
int ogv_inject_residue(const ogv_dev_t *dev, uint32_t pipe, uint32_t lane, uint32_t block,
                       uint32_t sub);

/* Residue reports of block b (SAF_RCNT(b)); with clear set, clears the
 * counter after reading it. Returns 0 for b out of range. */
uint32_t ogv_residue_count(const ogv_dev_t *dev, uint32_t block, int clear);

/* Arms a lane-data injection (SAF_INJECT TARGET 3): result bit 32 * sub of
 * lane `lane` of FMA pipe `pipe` flips once, at the next pass of a
 * lane-compare diagnosed instruction in that pipe, so that the diagnostic
 * reports a mismatch. Returns OGV_EARG for a field out of range. */
int ogv_inject_lane_data(const ogv_dev_t *dev, uint32_t pipe, uint32_t lane, uint32_t sub);

/* Arms the lane-compare diagnostic (LC_CTRL.ARM) for the next FMA-pipe
 * command pushed after this call. Returns OGV_EBUSY, and arms nothing, when
 * a diagnostic is still armed or running. */
int ogv_lane_compare_arm(const ogv_dev_t *dev);

/* Waits (at most max_polls reads of LC_STATUS) until the diagnostic is no
 * longer busy and stores LC_STATUS in *status (OGV_LC_STATUS_*). Returns
 * OGV_OK when it finished and the pair copies matched; OGV_LC_MISMATCH when
 * they differed (the command completed MCHECK, cause LANE_CMP);
 * OGV_LC_NOT_DIAG when the command could not be diagnosed (FP64 with one
 * lane); OGV_LC_ABORTED when the command was flushed before it completed;
 * OGV_ETIMEOUT when still busy. */
#define OGV_LC_MISMATCH  1
#define OGV_LC_NOT_DIAG  2
#define OGV_LC_ABORTED   3
int ogv_lane_compare_result(const ogv_dev_t *dev, uint32_t max_polls, uint32_t *status);

/* Result of one diagnostic run: the registers as read after it. */
typedef struct {
  uint32_t status;   /* LC_STATUS (OGV_LC_STATUS_*) */
  uint32_t result;   /* LC_RESULT (OGV_LC_RES_*): passes, first mismatch */
  uint32_t passcnt;  /* LC_PASSCNT: clean diagnostics so far */
} ogv_lc_run_t;

/* Runs the lane-compare diagnostic on one FMA-pipe command: arms it, pushes
 * the command (cmd and n_scalars scalar beats, as ogv_push_command), waits
 * at most max_polls reads of LC_STATUS for the end, and stores LC_STATUS,
 * LC_RESULT and LC_PASSCNT in *run (when run is not NULL). Returns the codes
 * of ogv_lane_compare_result, OGV_EBUSY when a diagnostic was already armed
 * or running (nothing is pushed), or the error of ogv_push_command (the
 * diagnostic then stays armed for the next FMA-pipe command). */
int ogv_lane_compare_run(const ogv_dev_t *dev, uint64_t cmd, const uint64_t *scalars,
                         size_t n_scalars, uint32_t max_polls, ogv_lc_run_t *run);

/* Clears the lane-compare pass counter (LC_PASSCNT). */
void ogv_lane_compare_clear_count(const ogv_dev_t *dev);

/* Pushes one command: the command word and n_scalars scalar beats (0 to 2),
 * TLAST on the last beat. */
int ogv_push_command(const ogv_dev_t *dev, uint64_t cmd, const uint64_t *scalars,
                     size_t n_scalars);

#endif /* OGV_DRIVER_H */
