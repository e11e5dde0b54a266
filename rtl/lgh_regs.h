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

/* FEATURE */
#define LGH_FEATURE_STORE_SET       (1ull << 0)
#define LGH_FEATURE_PREFETCH        (1ull << 1)
#define LGH_FEATURE_ECC             (1ull << 2)
#define LGH_FEATURE_MISALIGN        (1ull << 3)
#define LGH_FEATURE_ID_SHIFT        32
#define LGH_FEATURE_ID              0x4c474831ull

/* CONTROL */
#define LGH_CONTROL_PREFETCH_EN     (1ull << 0)
#define LGH_CONTROL_PREDICTOR_EN    (1ull << 1)
#define LGH_CONTROL_SCRUB_EN        (1ull << 2)
#define LGH_CONTROL_IRQ_EN          (1ull << 3)

/* ECC_STATUS, write 1 to clear */
#define LGH_ECC_STATUS_CORRECTED    (1ull << 0)
#define LGH_ECC_STATUS_UNCORRECTED  (1ull << 1)
#define LGH_ECC_STATUS_TAG          (1ull << 2)
#define LGH_ECC_STATUS_POISONED     (1ull << 3)

/* ECC_INJECT, each bit arms one injection */
#define LGH_ECC_INJECT_DATA_SINGLE  (1ull << 0)
#define LGH_ECC_INJECT_DATA_DOUBLE  (1ull << 1)
#define LGH_ECC_INJECT_TAG_SINGLE   (1ull << 2)
#define LGH_ECC_INJECT_TAG_DOUBLE   (1ull << 3)

/* ECC_COUNT */
#define LGH_ECC_COUNT_MASK          0xffffffffull

#endif
