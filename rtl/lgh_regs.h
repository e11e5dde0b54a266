/* ----------------------------------------------------------------------------
 * lgh_regs.h
 * Register map of the load-store unit
 * ---------------------------------------------------------------------------- */

#ifndef LGH_REGS_H
#define LGH_REGS_H

/* Offsets */
#define LGH_REG_FEATURE             0x00u
#define LGH_REG_CONTROL             0x08u
#define LGH_REG_ECC_STATUS          0x10u
#define LGH_REG_ECC_ADDR            0x18u
#define LGH_REG_ECC_INJECT          0x20u
#define LGH_REG_ECC_COUNT           0x28u
#define LGH_REG_ECC_UCOUNT          0x30u
#define LGH_REG_ECC_INFO            0x38u
#define LGH_REG_ECC_FLIP            0x40u
#define LGH_REG_SSP_INTERVAL        0x48u
#define LGH_REG_SSP_WAITS           0x50u
#define LGH_REG_SSP_VIOL            0x58u
#define LGH_REG_PF_CONFIG           0x60u
#define LGH_REG_PF_ISSUED           0x68u
#define LGH_REG_PF_DROPPED          0x70u
#define LGH_REG_PF_USEFUL           0x78u
#define LGH_REG_MODEL               0x80u
#define LGH_REG_WP_SLOW             0x88u

/* FEATURE */
#define LGH_FEATURE_STORE_SET       (1ull << 0)
#define LGH_FEATURE_PREFETCH        (1ull << 1)
#define LGH_FEATURE_ECC             (1ull << 2)
#define LGH_FEATURE_MISALIGN        (1ull << 3)
#define LGH_FEATURE_RVWMO           (1ull << 4)
#define LGH_FEATURE_ZABHA           (1ull << 5)
#define LGH_FEATURE_ZACAS           (1ull << 6)
#define LGH_FEATURE_STORE_PIPE2     (1ull << 7)
#define LGH_FEATURE_WAY_PRED        (1ull << 8)
#define LGH_FEATURE_ID_SHIFT        32
#define LGH_FEATURE_ID              0x4c474831ull

/* MODEL */
#define LGH_MODEL_RVWMO             (1ull << 0)

/* CONTROL */
#define LGH_CONTROL_PREFETCH_EN     (1ull << 0)
#define LGH_CONTROL_PREDICTOR_EN    (1ull << 1)
#define LGH_CONTROL_SCRUB_EN        (1ull << 2)
#define LGH_CONTROL_IRQ_EN          (1ull << 3)
#define LGH_CONTROL_WP_OFF          (1ull << 4)

/* ECC_STATUS, write 1 to clear */
#define LGH_ECC_STATUS_CORRECTED    (1ull << 0)
#define LGH_ECC_STATUS_UNCORRECTED  (1ull << 1)
#define LGH_ECC_STATUS_TAG          (1ull << 2)
#define LGH_ECC_STATUS_POISONED     (1ull << 3)

/* ECC_INJECT */
#define LGH_ECC_INJECT_ARM          (1ull << 0)
#define LGH_ECC_INJECT_ARRAY_SHIFT  1
#define LGH_ECC_INJECT_ARRAY_MASK   (0x3ull << 1)
#define LGH_ECC_INJECT_CHECK_SHIFT  8
#define LGH_ECC_INJECT_CHECK_MASK   (0xffull << 8)

/* ECC target arrays */
#define LGH_ECC_ARRAY_DATA          0u
#define LGH_ECC_ARRAY_TAG_UP        1u
#define LGH_ECC_ARRAY_TAG_LP0       2u
#define LGH_ECC_ARRAY_TAG_LP1       3u

/* ECC_INFO */
#define LGH_ECC_INFO_ARRAY_MASK     0x3ull
#define LGH_ECC_INFO_WAY_SHIFT      4
#define LGH_ECC_INFO_WAY_MASK       (0x7ull << 4)
#define LGH_ECC_INFO_SYNDROME_SHIFT 8
#define LGH_ECC_INFO_SYNDROME_MASK  (0xffull << 8)

/* PF_CONFIG */
#define LGH_PF_DISTANCE_MASK        0xfull
#define LGH_PF_DEGREE_SHIFT         8
#define LGH_PF_DEGREE_MASK          (0x7ull << 8)

/* Counters: ECC_COUNT, ECC_UCOUNT, SSP_WAITS, SSP_VIOL, PF_ISSUED,
 * PF_DROPPED, PF_USEFUL and WP_SLOW, write 1 to clear */
#define LGH_COUNT_MASK              0xffffffffull

#endif
