/* Lavenham-FE register map */

#ifndef LVF_REGS_H
#define LVF_REGS_H

/* Offsets from the APB base */
#define LVF_REG_ID      0x000u
#define LVF_REG_VERSION 0x004u
#define LVF_REG_CTRL    0x008u
#define LVF_REG_STATUS  0x00Cu
#define LVF_REG_PARITY_ERRORS 0x010u
#define LVF_REG_PERF_CTRL     0x014u

/* Reset values */
#define LVF_ID_RESET      0x4C564645u
#define LVF_VERSION_RESET 0x00010000u
#define LVF_CTRL_RESET    0x000003FFu
#define LVF_STATUS_RESET  0x00000000u
#define LVF_PARITY_ERRORS_RESET 0x00000000u
#define LVF_PERF_CTRL_RESET     0x00000000u
#define LVF_PERF_COUNTER_RESET  0x00000000u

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
#define LVF_CTRL_LOCAL_BIT     9u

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
#define LVF_CTRL_LOCAL     (1u << LVF_CTRL_LOCAL_BIT)
#define LVF_CTRL_MASK      0x000003FFu

/* STATUS bits */
#define LVF_STATUS_INIT_DONE_BIT 0u
#define LVF_STATUS_INIT_DONE     (1u << LVF_STATUS_INIT_DONE_BIT)
#define LVF_STATUS_MASK          0x00000001u

/* PERF_CTRL bits */
#define LVF_PERF_CTRL_FREEZE_BIT 0u
#define LVF_PERF_CTRL_CLEAR_BIT  1u
#define LVF_PERF_CTRL_FREEZE     (1u << LVF_PERF_CTRL_FREEZE_BIT)
#define LVF_PERF_CTRL_CLEAR      (1u << LVF_PERF_CTRL_CLEAR_BIT)
#define LVF_PERF_CTRL_MASK       0x00000001u

/* Performance counters, 64 bits each. Read the low word first, and the high
   word read after it returns the half copied with it. Both words are
   writable: set FREEZE before restoring a counter. */
#define LVF_PERF_BASE     0x100u
#define LVF_PERF_COUNTERS 25u
#define LVF_PERF_LO(k)    (LVF_PERF_BASE + 8u * (k))
#define LVF_PERF_HI(k)    (LVF_PERF_BASE + 8u * (k) + 4u)

/* Counter numbers */
#define LVF_PERF_CYCLES               0u
#define LVF_PERF_OPS_DELIVERED        1u
#define LVF_PERF_BACKEND_STALL_CYCLES 2u
#define LVF_PERF_EMPTY_CYCLES         3u
#define LVF_PERF_BLOCKS_PREDICTED     4u
#define LVF_PERF_S2_OVERRIDES         5u
#define LVF_PERF_S3_OVERRIDES         6u
#define LVF_PERF_MISPREDICTS          7u
#define LVF_PERF_FLUSHES              8u
#define LVF_PERF_IFU_FALSE_HITS       9u
#define LVF_PERF_IFU_MISSED_JALS      10u
#define LVF_PERF_IFU_BAD_TARGETS      11u
#define LVF_PERF_IFU_MISSED_RETURNS   12u
#define LVF_PERF_IFU_CUT_ENDS         13u
#define LVF_PERF_IFU_SHORT_LINES      14u
#define LVF_PERF_ICACHE_LOOKUPS       15u
#define LVF_PERF_ICACHE_MISSES        16u
#define LVF_PERF_ITLB_LOOKUPS         17u
#define LVF_PERF_ITLB_MISSES          18u
#define LVF_PERF_WALKS                19u
#define LVF_PERF_UOP_LOOKUPS          20u
#define LVF_PERF_UOP_HITS             21u
#define LVF_PERF_PREFETCHES           22u
#define LVF_PERF_ICACHE_PARITY_ERRORS 23u
#define LVF_PERF_UOP_PARITY_ERRORS    24u

/* Counter offsets */
#define LVF_REG_PERF_CYCLES_LO               0x100u
#define LVF_REG_PERF_OPS_DELIVERED_LO        0x108u
#define LVF_REG_PERF_BACKEND_STALL_CYCLES_LO 0x110u
#define LVF_REG_PERF_EMPTY_CYCLES_LO         0x118u
#define LVF_REG_PERF_BLOCKS_PREDICTED_LO     0x120u
#define LVF_REG_PERF_S2_OVERRIDES_LO         0x128u
#define LVF_REG_PERF_S3_OVERRIDES_LO         0x130u
#define LVF_REG_PERF_MISPREDICTS_LO          0x138u
#define LVF_REG_PERF_FLUSHES_LO              0x140u
#define LVF_REG_PERF_IFU_FALSE_HITS_LO       0x148u
#define LVF_REG_PERF_IFU_MISSED_JALS_LO      0x150u
#define LVF_REG_PERF_IFU_BAD_TARGETS_LO      0x158u
#define LVF_REG_PERF_IFU_MISSED_RETURNS_LO   0x160u
#define LVF_REG_PERF_IFU_CUT_ENDS_LO         0x168u
#define LVF_REG_PERF_IFU_SHORT_LINES_LO      0x170u
#define LVF_REG_PERF_ICACHE_LOOKUPS_LO       0x178u
#define LVF_REG_PERF_ICACHE_MISSES_LO        0x180u
#define LVF_REG_PERF_ITLB_LOOKUPS_LO         0x188u
#define LVF_REG_PERF_ITLB_MISSES_LO          0x190u
#define LVF_REG_PERF_WALKS_LO                0x198u
#define LVF_REG_PERF_UOP_LOOKUPS_LO          0x1A0u
#define LVF_REG_PERF_UOP_HITS_LO             0x1A8u
#define LVF_REG_PERF_PREFETCHES_LO           0x1B0u
#define LVF_REG_PERF_ICACHE_PARITY_ERRORS_LO 0x1B8u
#define LVF_REG_PERF_UOP_PARITY_ERRORS_LO    0x1C0u

#define LVF_REG_PERF_CYCLES_HI               0x104u
#define LVF_REG_PERF_OPS_DELIVERED_HI        0x10Cu
#define LVF_REG_PERF_BACKEND_STALL_CYCLES_HI 0x114u
#define LVF_REG_PERF_EMPTY_CYCLES_HI         0x11Cu
#define LVF_REG_PERF_BLOCKS_PREDICTED_HI     0x124u
#define LVF_REG_PERF_S2_OVERRIDES_HI         0x12Cu
#define LVF_REG_PERF_S3_OVERRIDES_HI         0x134u
#define LVF_REG_PERF_MISPREDICTS_HI          0x13Cu
#define LVF_REG_PERF_FLUSHES_HI              0x144u
#define LVF_REG_PERF_IFU_FALSE_HITS_HI       0x14Cu
#define LVF_REG_PERF_IFU_MISSED_JALS_HI      0x154u
#define LVF_REG_PERF_IFU_BAD_TARGETS_HI      0x15Cu
#define LVF_REG_PERF_IFU_MISSED_RETURNS_HI   0x164u
#define LVF_REG_PERF_IFU_CUT_ENDS_HI         0x16Cu
#define LVF_REG_PERF_IFU_SHORT_LINES_HI      0x174u
#define LVF_REG_PERF_ICACHE_LOOKUPS_HI       0x17Cu
#define LVF_REG_PERF_ICACHE_MISSES_HI        0x184u
#define LVF_REG_PERF_ITLB_LOOKUPS_HI         0x18Cu
#define LVF_REG_PERF_ITLB_MISSES_HI          0x194u
#define LVF_REG_PERF_WALKS_HI                0x19Cu
#define LVF_REG_PERF_UOP_LOOKUPS_HI          0x1A4u
#define LVF_REG_PERF_UOP_HITS_HI             0x1ACu
#define LVF_REG_PERF_PREFETCHES_HI           0x1B4u
#define LVF_REG_PERF_ICACHE_PARITY_ERRORS_HI 0x1BCu
#define LVF_REG_PERF_UOP_PARITY_ERRORS_HI    0x1C4u

#endif /* LVF_REGS_H */
