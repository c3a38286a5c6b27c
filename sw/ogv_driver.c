/*
 * ogv_driver.c: small driver for Ogive-VFU (see ogv_driver.h).
 */
#include "ogv_driver.h"

#include "ogv_regs.h"

#define OGV_MAX_SCALARS 2u

uint32_t ogv_read(const ogv_dev_t *dev, uint32_t offset) {
  return dev->regs[offset / 4u];
}

void ogv_write(const ogv_dev_t *dev, uint32_t offset, uint32_t value) {
  dev->regs[offset / 4u] = value;
}

int ogv_init(ogv_dev_t *dev, volatile uint32_t *regs, ogv_stream_push_fn push,
             void *push_ctx, uint32_t irq_enable) {
  uint32_t s;
  if (dev == NULL || regs == NULL) {
    return OGV_EARG;
  }
  dev->regs = regs;
  dev->push = push;
  dev->push_ctx = push_ctx;
  if (ogv_read(dev, OGV_REG_ID) != OGV_ID_VALUE ||
      (ogv_read(dev, OGV_REG_VERSION) >> 16) != (OGV_VERSION_VALUE >> 16)) {
    return OGV_EID;
  }
  dev->nmpu = OGV_CFG0_NMPU(ogv_read(dev, OGV_REG_CFG0));
  ogv_write(dev, OGV_REG_SAF_SYND, OGV_SAF_SYND_ALL);
  for (s = 0; s < OGV_NFSRC; s++) {
    ogv_write(dev, OGV_REG_SAF_CNT(s), 0u);
  }
  ogv_write(dev, OGV_REG_IRQ_STATUS, OGV_IRQ_DONE | OGV_IRQ_FAULT);
  ogv_write(dev, OGV_REG_IRQ_EN, irq_enable & (OGV_IRQ_DONE | OGV_IRQ_FAULT));
  return OGV_OK;
}

void ogv_set_watchdog(const ogv_dev_t *dev, uint32_t limit_cycles) {
  ogv_write(dev, OGV_REG_WDOG_LIMIT, limit_cycles);
}

void ogv_set_axi_timeout(const ogv_dev_t *dev, uint32_t timeout_cycles) {
  ogv_write(dev, OGV_REG_AXI_TIMEOUT, timeout_cycles);
}

void ogv_set_axi_attr(const ogv_dev_t *dev, uint32_t attr) {
  ogv_write(dev, OGV_REG_AXI_ATTR, attr);
}

int ogv_set_mpu_region(const ogv_dev_t *dev, uint32_t region, uint32_t base,
                       uint32_t limit, uint32_t attr) {
  if (region >= dev->nmpu || limit < base) {
    return OGV_EARG;
  }
  /* The region is shadowed: the three words take effect together at apply. */
  ogv_write(dev, OGV_REG_MPU_BASE(region), base);
  ogv_write(dev, OGV_REG_MPU_LIMIT(region), limit);
  ogv_write(dev, OGV_REG_MPU_ATTR(region), attr);
  return OGV_OK;
}

int ogv_apply_shadow(const ogv_dev_t *dev, uint32_t max_polls) {
  uint32_t n;
  ogv_write(dev, OGV_REG_CTRL, OGV_CTRL_SHADOW_APPLY);
  for (n = 0; n < max_polls; n++) {
    if ((ogv_status(dev) & OGV_STATUS_SHADOW_PEND) == 0u) {
      return OGV_OK;
    }
  }
  return OGV_ETIMEOUT;
}

uint32_t ogv_status(const ogv_dev_t *dev) {
  return ogv_read(dev, OGV_REG_STATUS);
}

void ogv_read_faults(const ogv_dev_t *dev, ogv_faults_t *faults) {
  faults->syndrome = ogv_read(dev, OGV_REG_SAF_SYND);
  faults->first = ogv_read(dev, OGV_REG_SAF_FIRST);
  faults->level = ogv_read(dev, OGV_REG_SAF_LEVEL);
}

uint32_t ogv_clear_faults(const ogv_dev_t *dev, uint32_t mask) {
  /* Syndrome first: a fault reported after it sets the interrupt again. */
  ogv_write(dev, OGV_REG_SAF_SYND, mask & OGV_SAF_SYND_ALL);
  ogv_write(dev, OGV_REG_IRQ_STATUS, OGV_IRQ_FAULT);
  return ogv_read(dev, OGV_REG_SAF_LEVEL);
}

int ogv_inject_residue(const ogv_dev_t *dev, uint32_t pipe, uint32_t lane, uint32_t block,
                       uint32_t sub) {
  if (pipe > 3u || lane > 7u || block >= OGV_NRBLK || sub > 1u) {
    return OGV_EARG;
  }
  ogv_write(dev, OGV_REG_SAF_INJECT,
            OGV_INJ_ARM | OGV_INJ_TARGET(OGV_INJ_T_RESIDUE) | OGV_INJ_PIPE(pipe) |
                OGV_INJ_LANE(lane) | OGV_INJ_BLOCK(block) | (sub ? OGV_INJ_SUB : 0u));
  return 0;
}

uint32_t ogv_residue_count(const ogv_dev_t *dev, uint32_t block, int clear) {
  uint32_t n;
  if (block >= OGV_NRBLK) {
    return 0u;
  }
  n = ogv_read(dev, OGV_REG_SAF_RCNT(block));
  if (clear) {
    ogv_write(dev, OGV_REG_SAF_RCNT(block), 0u);
  }
  return n;
}

int ogv_inject_lane_data(const ogv_dev_t *dev, uint32_t pipe, uint32_t lane, uint32_t sub) {
  if (pipe > 3u || lane > 7u || sub > 1u) {
    return OGV_EARG;
  }
  ogv_write(dev, OGV_REG_SAF_INJECT,
            OGV_INJ_ARM | OGV_INJ_TARGET(OGV_INJ_T_LANE_DATA) | OGV_INJ_PIPE(pipe) |
                OGV_INJ_LANE(lane) | (sub ? OGV_INJ_SUB : 0u));
  return OGV_OK;
}

int ogv_lane_compare_arm(const ogv_dev_t *dev) {
  if ((ogv_read(dev, OGV_REG_LC_STATUS) & OGV_LC_STATUS_BUSY) != 0u) {
    return OGV_EBUSY;
  }
  ogv_write(dev, OGV_REG_LC_CTRL, OGV_LC_CTRL_ARM);
  return OGV_OK;
}

int ogv_lane_compare_result(const ogv_dev_t *dev, uint32_t max_polls, uint32_t *status) {
  uint32_t n;
  uint32_t st = OGV_LC_STATUS_BUSY;
  for (n = 0; n < max_polls; n++) {
    st = ogv_read(dev, OGV_REG_LC_STATUS);
    if ((st & OGV_LC_STATUS_BUSY) == 0u) {
      break;
    }
  }
  if (status != NULL) {
    *status = st;
  }
  if ((st & OGV_LC_STATUS_BUSY) != 0u) {
    return OGV_ETIMEOUT;
  }
  if ((st & OGV_LC_STATUS_DONE) == 0u) {
    return OGV_LC_ABORTED;
  }
  if ((st & OGV_LC_STATUS_NOT_DIAG) != 0u) {
    return OGV_LC_NOT_DIAG;
  }
  return ((st & OGV_LC_STATUS_MISMATCH) != 0u) ? OGV_LC_MISMATCH : OGV_OK;
}

int ogv_lane_compare_run(const ogv_dev_t *dev, uint64_t cmd, const uint64_t *scalars,
                         size_t n_scalars, uint32_t max_polls, ogv_lc_run_t *run) {
  int rc;
  uint32_t st = 0u;
  rc = ogv_lane_compare_arm(dev);
  if (rc != OGV_OK) {
    return rc;
  }
  rc = ogv_push_command(dev, cmd, scalars, n_scalars);
  if (rc != OGV_OK) {
    return rc;
  }
  rc = ogv_lane_compare_result(dev, max_polls, &st);
  if (run != NULL) {
    run->status = st;
    run->result = ogv_read(dev, OGV_REG_LC_RESULT);
    run->passcnt = ogv_read(dev, OGV_REG_LC_PASSCNT);
  }
  return rc;
}

void ogv_lane_compare_clear_count(const ogv_dev_t *dev) {
  ogv_write(dev, OGV_REG_LC_PASSCNT, 0u);
}

int ogv_push_command(const ogv_dev_t *dev, uint64_t cmd, const uint64_t *scalars,
                     size_t n_scalars) {
  size_t i;
  if (dev->push == NULL || n_scalars > OGV_MAX_SCALARS ||
      (n_scalars > 0u && scalars == NULL)) {
    return OGV_EARG;
  }
  if (dev->push(dev->push_ctx, cmd, n_scalars == 0u) != 0) {
    return OGV_ESTREAM;
  }
  for (i = 0; i < n_scalars; i++) {
    if (dev->push(dev->push_ctx, scalars[i], i + 1u == n_scalars) != 0) {
      return OGV_ESTREAM;
    }
  }
  return OGV_OK;
}
