/*
 * ogv_regs.h: Ogive-VFU register map (AXI4-Lite, 32-bit registers).
 *
 * Byte offsets from the register block base and field masks. The register
 * chapter of the specification (doc/registers.rst) defines every field.
 */
#ifndef OGV_REGS_H
#define OGV_REGS_H

#define OGV_REG_ID            0x000u /* RO */
#define OGV_REG_VERSION       0x004u /* RO */
#define OGV_REG_CFG0          0x008u /* RO */
#define OGV_REG_CFG1          0x00Cu /* RO */
#define OGV_REG_CTRL          0x010u /* W1S */
#define OGV_REG_STATUS        0x014u /* RO */
#define OGV_REG_IRQ_EN        0x018u /* RW */
#define OGV_REG_IRQ_STATUS    0x01Cu /* W1C */
#define OGV_REG_WDOG_LIMIT    0x020u /* RW, shadowed */
#define OGV_REG_AXI_TIMEOUT   0x024u /* RW, shadowed */
#define OGV_REG_AXI_ATTR      0x028u /* RW, shadowed */
#define OGV_REG_SCRUB_CTRL    0x030u /* RW, shadowed */
#define OGV_REG_SCRUB_INTERVAL 0x034u /* RW, shadowed */
#define OGV_REG_CG_CTRL       0x038u /* RW */
#define OGV_REG_PERF_CYCLES   0x040u /* RO */
#define OGV_REG_PERF_CMDS     0x044u /* RO */
#define OGV_REG_PERF_FMA      0x048u /* RO */
#define OGV_REG_PERF_RBEATS   0x04Cu /* RO */
#define OGV_REG_PERF_STALL    0x050u /* RO */
#define OGV_REG_SCRUB_STATUS  0x060u /* RO */
#define OGV_REG_SCRUB_CE      0x064u /* RO */
#define OGV_REG_SCRUB_UE      0x068u /* RO */
#define OGV_REG_SCRUB_UE_SLOT 0x06Cu /* RO */
#define OGV_REG_PERF_GATED(r) (0x080u + 4u * (unsigned)(r)) /* RO */
#define OGV_REG_MPU_BASE(i)   (0x100u + 16u * (unsigned)(i)) /* RW, shadowed */
#define OGV_REG_MPU_LIMIT(i)  (0x104u + 16u * (unsigned)(i)) /* RW, shadowed */
#define OGV_REG_MPU_ATTR(i)   (0x108u + 16u * (unsigned)(i)) /* RW, shadowed */
#define OGV_REG_SAF_SYND      0x200u /* W1C */
#define OGV_REG_SAF_FIRST     0x204u /* RO */
#define OGV_REG_SAF_LEVEL     0x208u /* RO */
#define OGV_REG_SAF_INJECT    0x20Cu /* RW, ARM is W1S */
#define OGV_REG_SAF_CNT(s)    (0x240u + 4u * (unsigned)(s)) /* RO, any write clears */
#define OGV_REG_SAF_RCNT(b)   (0x2C0u + 4u * (unsigned)(b)) /* RO, any write clears */
#define OGV_REG_LC_CTRL       0x280u /* W1S */
#define OGV_REG_LC_STATUS     0x284u /* RO */
#define OGV_REG_LC_PASSCNT    0x288u /* RO, any write clears */
#define OGV_REG_LC_RESULT     0x28Cu /* RO */

#define OGV_ID_VALUE          0x4F475646u /* "OGVF" */
#define OGV_VERSION_VALUE     0x00020000u /* release 2.0 (2.0.0) */
#define OGV_VERSION_MAJOR(v)  (((v) >> 16) & 0xFFFFu)
#define OGV_VERSION_MINOR(v)  (((v) >> 8) & 0xFFu)
#define OGV_VERSION_PATCH(v)  ((v) & 0xFFu)

/* CFG0 / CFG1 */
#define OGV_CFG0_NLANES(v)    ((v) & 0xFFu)
#define OGV_CFG0_NFMA(v)      (((v) >> 8) & 0xFFu)
#define OGV_CFG0_VLEN64(v)    (((v) >> 16) & 0xFFu) /* VLEN / 64 */
#define OGV_CFG0_NMPU(v)      (((v) >> 24) & 0xFFu)
#define OGV_CFG1_CMDQ(v)      ((v) & 0xFFu)
#define OGV_CFG1_CQ(v)        (((v) >> 8) & 0xFFu)
#define OGV_CFG1_NRD(v)       (((v) >> 16) & 0xFFu)
#define OGV_CFG1_NWR(v)       (((v) >> 24) & 0xFFu)

/* CTRL */
#define OGV_CTRL_SHADOW_APPLY (1u << 0)

/* STATUS */
#define OGV_STATUS_IDLE        (1u << 0)
#define OGV_STATUS_TRAPPED     (1u << 1)
#define OGV_STATUS_SHADOW_PEND (1u << 2)
#define OGV_STATUS_WATCHDOG    (1u << 3)
#define OGV_STATUS_AXI_TIMEOUT (1u << 4)
#define OGV_STATUS_ECC_CE      (1u << 5)
#define OGV_STATUS_ECC_UE      (1u << 6)
#define OGV_STATUS_QUIESCED    (1u << 7)

/* CG_CTRL */
#define OGV_CG_CTRL_DIS        (1u << 0) /* 1: every region's clock runs */

/* Clock-gating regions (PERF_GATED index) */
#define OGV_CG_FMA0            0u
#define OGV_CG_FMA1            1u /* reads 0 where the pipe is absent */
#define OGV_CG_DIV             2u
#define OGV_CG_MISC            3u
#define OGV_CG_LD_DATA         4u
#define OGV_CG_ST_DATA         5u
#define OGV_CG_HB              6u
#define OGV_CG_NREGION         7u

/* IRQ_EN / IRQ_STATUS */
#define OGV_IRQ_DONE          (1u << 0)
#define OGV_IRQ_FAULT         (1u << 1)

/* AXI_ATTR */
#define OGV_AXI_ATTR_ARCACHE(c) (((unsigned)(c) & 0xFu) << 0)
#define OGV_AXI_ATTR_AWCACHE(c) (((unsigned)(c) & 0xFu) << 4)
#define OGV_AXI_ATTR_ARPROT(p)  (((unsigned)(p) & 0x7u) << 8)
#define OGV_AXI_ATTR_AWPROT(p)  (((unsigned)(p) & 0x7u) << 12)
#define OGV_AXI_ATTR_RESET      0x00000033u

/* MPU_ATTR */
#define OGV_MPU_ATTR_EN       (1u << 0)
#define OGV_MPU_ATTR_RD       (1u << 1)
#define OGV_MPU_ATTR_WR       (1u << 2)

/* Fault sources: SAF_SYND bit and SAF_CNT index */
#define OGV_FSRC_RESIDUE      0u
#define OGV_FSRC_ECC_CE       1u
#define OGV_FSRC_ECC_UE       2u
#define OGV_FSRC_WATCHDOG     3u
#define OGV_FSRC_AXI_TMO      4u
#define OGV_FSRC_LANE_CMP     5u
#define OGV_NFSRC             6u
#define OGV_SAF_SYND_ALL      0x3Fu

/* SAF_FIRST */
#define OGV_SAF_FIRST_SRC(v)   ((v) & 0x7u)
#define OGV_SAF_FIRST_PIPE(v)  (((v) >> 4) & 0x3u)
#define OGV_SAF_FIRST_LANE(v)  (((v) >> 8) & 0x7u)
#define OGV_SAF_FIRST_BLOCK(v) (((v) >> 12) & 0xFu)
#define OGV_SAF_FIRST_SUB(v)   (((v) >> 16) & 0x1u)
#define OGV_SAF_FIRST_VALID    (1u << 31)

/* SAF_LEVEL */
#define OGV_LEVEL_NONE        0u
#define OGV_LEVEL_CORRECTED   1u
#define OGV_LEVEL_DATA        2u
#define OGV_LEVEL_LOSS        3u

/* SAF_INJECT */
#define OGV_INJ_ARM           (1u << 0)
#define OGV_INJ_TARGET(t)     (((unsigned)(t) & 0x3u) << 1)
#define OGV_INJ_PIPE(p)       (((unsigned)(p) & 0x3u) << 4)
#define OGV_INJ_LANE(l)       (((unsigned)(l) & 0x7u) << 8)
#define OGV_INJ_BLOCK(b)      (((unsigned)(b) & 0xFu) << 12)
#define OGV_INJ_SUB           (1u << 16)
#define OGV_INJ_T_RESIDUE     0u
#define OGV_INJ_T_ECC_SINGLE  1u
#define OGV_INJ_T_ECC_DOUBLE  2u
#define OGV_INJ_T_LANE_DATA   3u /* one lane result bit in a lane-compare pass */

/* Residue blocks (SAF_FIRST.BLOCK, SAF_INJECT.BLOCK) */
#define OGV_BLK_FORMAT        0u
#define OGV_BLK_ALIGN         1u
#define OGV_BLK_MUL           2u
#define OGV_BLK_ADD           3u
#define OGV_BLK_NORM          4u
#define OGV_BLK_ROUND         5u
#define OGV_BLK_DIV           6u
#define OGV_BLK_CVT           7u /* converter rounder */
#define OGV_BLK_ALIGN2        8u /* aligner second stage */
#define OGV_BLK_LZA           9u /* leading-zero anticipator */
#define OGV_BLK_CVT_NORM      10u /* converter integer-to-FP normalizer */
#define OGV_BLK_CVT_INT       11u /* converter FP-to-integer path */
#define OGV_NRBLK             12u /* SAF_RCNT(b), b < OGV_NRBLK */

/* LC_CTRL / LC_STATUS */
#define OGV_LC_CTRL_ARM       (1u << 0)
#define OGV_LC_STATUS_BUSY    (1u << 0)
#define OGV_LC_STATUS_DONE    (1u << 1)
#define OGV_LC_STATUS_MISMATCH (1u << 2)
#define OGV_LC_STATUS_NOT_DIAG (1u << 3)

/* LC_PASSCNT: diagnosed commands that completed with no mismatch */
#define OGV_LC_PASSCNT_MAX    0xFFFFu /* saturates */

/* LC_RESULT: the last diagnostic (VALID once it completed) */
#define OGV_LC_RES_PASSES(r)  ((unsigned)(r) & 0xFFu)         /* passes compared */
#define OGV_LC_RES_BEAT(r)    (((unsigned)(r) >> 8) & 0xFu)   /* first mismatch: beat */
#define OGV_LC_RES_PAIR(r)    (((unsigned)(r) >> 12) & 0x7u)  /* ... even lane of the pair */
#define OGV_LC_RES_PASS(r)    (((unsigned)(r) >> 16) & 0x3u)  /* ... pass in the beat */
#define OGV_LC_RES_RES        (1u << 18) /* ... results differed */
#define OGV_LC_RES_FLAGS      (1u << 19) /* ... flags differed */
#define OGV_LC_RES_PPB(r)     (((unsigned)(r) >> 20) & 0x7u)  /* passes per beat: 2 or 4 */
#define OGV_LC_RES_VALID      (1u << 31)

/* SCRUB_CTRL, SCRUB_INTERVAL, SCRUB_STATUS, SCRUB_UE_SLOT (VRF scrubber) */
#define OGV_SCRUB_CTRL_EN          (1u << 0)
#define OGV_SCRUB_INTERVAL_MIN     16u     /* smaller values act as 16 */
#define OGV_SCRUB_INTERVAL_MASK    0xFFFFu
#define OGV_SCRUB_INTERVAL_CYCLES(v) ((v) & 0xFFFFu)
#define OGV_SCRUB_STATUS_POS(v)    ((v) & 0xFFFFu)
#define OGV_SCRUB_STATUS_PASSES(v) (((v) >> 16) & 0xFFFFu)
#define OGV_SCRUB_UE_SLOT_SLOT(v)  ((v) & 0xFFFFu)
#define OGV_SCRUB_UE_SLOT_VALID    (1u << 31)

#endif /* OGV_REGS_H */
