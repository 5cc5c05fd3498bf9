/* Lavenham-FE register map */

#ifndef LVF_REGS_H
#define LVF_REGS_H

/* Offsets from the APB base */
#define LVF_REG_ID      0x000u
#define LVF_REG_VERSION 0x004u
#define LVF_REG_CTRL    0x008u
#define LVF_REG_STATUS  0x00Cu
#define LVF_REG_PARITY_ERRORS 0x010u

/* Reset values */
#define LVF_ID_RESET      0x4C564645u
#define LVF_VERSION_RESET 0x00010000u
#define LVF_CTRL_RESET    0x000001FFu
#define LVF_STATUS_RESET  0x00000000u
#define LVF_PARITY_ERRORS_RESET 0x00000000u

/* VERSION fields */
#define LVF_VERSION_MAJOR_SHIFT 16u
#define LVF_VERSION_MAJOR_MASK  0xFFFF0000u
#define LVF_VERSION_MINOR_SHIFT 0u
#define LVF_VERSION_MINOR_MASK  0x0000FFFFu

/* CTRL bit positions */
#define LVF_CTRL_UOP_CACHE_BIT 0u
#define LVF_CTRL_PREFETCH_BIT  1u
#define LVF_CTRL_NLP_BIT       2u
#define LVF_CTRL_UBTB_BIT      3u
#define LVF_CTRL_TAGE_BIT      4u
#define LVF_CTRL_SC_BIT        5u
#define LVF_CTRL_ITTAGE_BIT    6u
#define LVF_CTRL_RAS_BIT       7u
#define LVF_CTRL_FUSION_BIT    8u

/* CTRL masks */
#define LVF_CTRL_UOP_CACHE (1u << LVF_CTRL_UOP_CACHE_BIT)
#define LVF_CTRL_PREFETCH  (1u << LVF_CTRL_PREFETCH_BIT)
#define LVF_CTRL_NLP       (1u << LVF_CTRL_NLP_BIT)
#define LVF_CTRL_UBTB      (1u << LVF_CTRL_UBTB_BIT)
#define LVF_CTRL_TAGE      (1u << LVF_CTRL_TAGE_BIT)
#define LVF_CTRL_SC        (1u << LVF_CTRL_SC_BIT)
#define LVF_CTRL_ITTAGE    (1u << LVF_CTRL_ITTAGE_BIT)
#define LVF_CTRL_RAS       (1u << LVF_CTRL_RAS_BIT)
#define LVF_CTRL_FUSION    (1u << LVF_CTRL_FUSION_BIT)
#define LVF_CTRL_MASK      0x000001FFu

/* STATUS bits */
#define LVF_STATUS_INIT_DONE_BIT 0u
#define LVF_STATUS_INIT_DONE     (1u << LVF_STATUS_INIT_DONE_BIT)
#define LVF_STATUS_MASK          0x00000001u

#endif /* LVF_REGS_H */
