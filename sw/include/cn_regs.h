#ifndef CN_REGS_H
#define CN_REGS_H

/* GLOBAL REGISTERS */
#define CN_REG_ID                 0x000u
#define CN_REG_VERSION            0x004u
#define CN_REG_CTRL               0x008u
#define CN_REG_STATUS             0x00Cu
#define CN_REG_IRQ_STATUS         0x010u
#define CN_REG_IRQ_ENABLE         0x014u
#define CN_REG_INSTANCE           0x018u
#define CN_REG_TILE_LIMIT         0x020u
#define CN_REG_TILE_LIMIT_ACTIVE  0x024u
#define CN_REG_WATCHDOG           0x028u
#define CN_REG_WATCHDOG_ACTIVE    0x02Cu
#define CN_REG_FAULT_INFO         0x040u
#define CN_REG_FAULT_DESC_LO      0x044u
#define CN_REG_FAULT_DESC_HI      0x048u
#define CN_REG_FAULT_ADDR_LO      0x04Cu
#define CN_REG_FAULT_ADDR_HI      0x050u
#define CN_REG_ECC_CORRECTED      0x060u
#define CN_REG_ECC_UNCORRECTABLE  0x064u
#define CN_REG_ECC_LAST_ROW       0x068u
#define CN_REG_CYCLE_LO           0x080u
#define CN_REG_CYCLE_HI           0x084u
#define CN_REG_LAYERS_DONE        0x088u
#define CN_REG_TILES_DONE         0x08Cu
#define CN_REG_TILE_OVERRUNS      0x090u
#define CN_REG_BUSY_CYCLES        0x094u
#define CN_REG_ECC_INJECT_CTRL    0x0A0u
#define CN_REG_ECC_INJECT_ROW     0x0A4u
#define CN_REG_SCRUB_CTRL         0x0B0u
#define CN_REG_SCRUB_INTERVAL     0x0B4u
#define CN_REG_SCRUB_STATUS       0x0B8u
#define CN_REG_SCRUB_PASSES       0x0BCu
#define CN_REG_SCRUB_CORRECTED    0x0C0u
#define CN_REG_SCRUB_UNCORRECTABLE 0x0C4u
#define CN_REG_SCRUB_LAST_ROW     0x0C8u
#define CN_REG_PERF_CLEAR         0x0D0u

/* RING REGISTERS, r = 0 to 3 */
#define CN_NUM_RINGS              4u
#define CN_RING_STRIDE            0x20u
#define CN_RING_REG(r, offset)    (0x100u + CN_RING_STRIDE * (unsigned)(r) + (offset))
#define CN_REG_RING_BASE_LO(r)    CN_RING_REG(r, 0x00u)
#define CN_REG_RING_BASE_HI(r)    CN_RING_REG(r, 0x04u)
#define CN_REG_RING_SIZE(r)       CN_RING_REG(r, 0x08u)
#define CN_REG_RING_HEAD(r)       CN_RING_REG(r, 0x0Cu)
#define CN_REG_RING_TAIL(r)       CN_RING_REG(r, 0x10u)
#define CN_REG_RING_STATE(r)      CN_RING_REG(r, 0x14u)
#define CN_REG_RING_SAVE_LO(r)    CN_RING_REG(r, 0x18u)
#define CN_REG_RING_SAVE_HI(r)    CN_RING_REG(r, 0x1Cu)

/* CONTEXT RECORDS, r = 0 to 3 */
#define CN_CTX_STRIDE             0x10u
#define CN_CTX_REG(r, offset)     (0x180u + CN_CTX_STRIDE * (unsigned)(r) + (offset))
#define CN_REG_CTX_DESC_LO(r)     CN_CTX_REG(r, 0x0u)
#define CN_REG_CTX_DESC_HI(r)     CN_CTX_REG(r, 0x4u)
#define CN_REG_CTX_TILE(r)        CN_CTX_REG(r, 0x8u)
#define CN_REG_CTX_STATE(r)       CN_CTX_REG(r, 0xCu)

/* PERFORMANCE COUNTERS, 64 bits, i = 0 to 23 */
#define CN_NUM_PERF               24u
#define CN_REG_PERF_LO(i)         (0x300u + 8u * (unsigned)(i))
#define CN_REG_PERF_HI(i)         (0x304u + 8u * (unsigned)(i))
#define CN_PERF_CYCLES            0u
#define CN_PERF_BUSY(n)           (1u + (unsigned)(n))
#define CN_PERF_MAC_ACTIVE        9u
#define CN_PERF_STALL_INPUT       10u
#define CN_PERF_STALL_DRAIN       11u
#define CN_PERF_STALL_LOAD        12u
#define CN_PERF_STALL_STORE       13u
#define CN_PERF_READ_BYTES        14u
#define CN_PERF_WRITE_BYTES       15u
#define CN_PERF_READS_MAX         16u
#define CN_PERF_LAYERS            17u
#define CN_PERF_TILES             18u
#define CN_PERF_PREEMPTIONS       19u
#define CN_PERF_PREEMPT_MAX       20u
#define CN_PERF_ECC_CORRECTED     21u
#define CN_PERF_ECC_UNCORRECTABLE 22u
#define CN_PERF_FIRST_WRITE_MAX   23u

/* SEMAPHORES, i = 0 to 15 */
#define CN_NUM_SEMS               16u
#define CN_REG_SEM_COUNT(i)       (0x200u + 4u * (unsigned)(i))
#define CN_REG_SEM_SIGNAL         0x240u
#define CN_REG_SEM_CLEAR          0x244u

/* RESET VALUES */
#define CN_ID_VALUE               0x434E5055u
#define CN_VERSION_VALUE          0x00010000u
#define CN_WATCHDOG_RESET         0x00010000u
#define CN_SCRUB_INTERVAL_RESET   0x00000100u

/* VERSION */
#define CN_VERSION_MINOR_SHIFT    0u
#define CN_VERSION_MINOR_MASK     0x0000FFFFu
#define CN_VERSION_MAJOR_SHIFT    16u
#define CN_VERSION_MAJOR_MASK     0xFFFF0000u

/* CTRL */
#define CN_CTRL_ENABLE_SHIFT      0u
#define CN_CTRL_ENABLE_MASK       0x00000001u
#define CN_CTRL_HALT_SHIFT        1u
#define CN_CTRL_HALT_MASK         0x00000002u

/* STATUS */
#define CN_STATUS_IDLE_SHIFT      0u
#define CN_STATUS_IDLE_MASK       0x00000001u
#define CN_STATUS_GLB_READY_SHIFT 1u
#define CN_STATUS_GLB_READY_MASK  0x00000002u
#define CN_STATUS_HALTED_SHIFT    2u
#define CN_STATUS_HALTED_MASK     0x00000004u

/* IRQ_STATUS and IRQ_ENABLE */
#define CN_IRQ_RING_DONE_SHIFT    0u
#define CN_IRQ_RING_DONE_MASK     0x0000000Fu
#define CN_IRQ_RING_DONE(r)       (1u << (CN_IRQ_RING_DONE_SHIFT + (unsigned)(r)))
#define CN_IRQ_RING_FAULT_SHIFT   4u
#define CN_IRQ_RING_FAULT_MASK    0x000000F0u
#define CN_IRQ_RING_FAULT(r)      (1u << (CN_IRQ_RING_FAULT_SHIFT + (unsigned)(r)))
#define CN_IRQ_TILE_OVERRUN_SHIFT 8u
#define CN_IRQ_TILE_OVERRUN_MASK  0x00000100u
#define CN_IRQ_ECC_SHIFT          9u
#define CN_IRQ_ECC_MASK           0x00000200u
#define CN_IRQ_SEM_FAULT_SHIFT    10u
#define CN_IRQ_SEM_FAULT_MASK     0x00000400u
#define CN_IRQ_SCRUB_SHIFT        11u
#define CN_IRQ_SCRUB_MASK         0x00000800u
#define CN_IRQ_ALL_MASK           0x00000FFFu

/* INSTANCE */
#define CN_INSTANCE_ID_SHIFT      0u
#define CN_INSTANCE_ID_MASK       0x00000003u

/* FAULT_INFO */
#define CN_FAULT_INFO_CODE_SHIFT  0u
#define CN_FAULT_INFO_CODE_MASK   0x000000FFu
#define CN_FAULT_INFO_RING_SHIFT  8u
#define CN_FAULT_INFO_RING_MASK   0x00000300u
#define CN_FAULT_INFO_VALID_SHIFT 31u
#define CN_FAULT_INFO_VALID_MASK  0x80000000u
#define CN_FAULT_ADDR_HI_MASK     0x000000FFu

/* fault codes */
#define CN_FAULT_FETCH            1u
#define CN_FAULT_DESC_INVALID     2u
#define CN_FAULT_ROUTE_CONFLICT   3u
#define CN_FAULT_LOAD_ERROR       4u
#define CN_FAULT_STORE_ERROR      5u
#define CN_FAULT_ECC              6u
#define CN_FAULT_WATCHDOG         7u
#define CN_FAULT_INPUT_TIMEOUT    8u
#define CN_FAULT_SEMAPHORE        9u
#define CN_FAULT_DISCARD_ERROR    10u
#define CN_FAULT_TILE_ABORTED     11u

/* ECC_LAST_ROW */
#define CN_ECC_LAST_ROW_SHIFT     0u
#define CN_ECC_LAST_ROW_MASK      0x00007FFFu

/* ECC_INJECT_CTRL and ECC_INJECT_ROW */
#define CN_ECC_INJECT_ARM_SHIFT   0u
#define CN_ECC_INJECT_ARM_MASK    0x00000001u
#define CN_ECC_INJECT_DOUBLE_SHIFT 1u
#define CN_ECC_INJECT_DOUBLE_MASK 0x00000002u
#define CN_ECC_INJECT_LANE_SHIFT  2u
#define CN_ECC_INJECT_LANE_MASK   0x0000000Cu
#define CN_ECC_INJECT_BIT_A_SHIFT 8u
#define CN_ECC_INJECT_BIT_A_MASK  0x00003F00u
#define CN_ECC_INJECT_BIT_B_SHIFT 16u
#define CN_ECC_INJECT_BIT_B_MASK  0x003F0000u
#define CN_ECC_CHECK_BIT(j)       (32u + (unsigned)(j))
#define CN_ECC_INJECT_ROW_MASK    0x00007FFFu

/* SCRUB */
#define CN_SCRUB_ENABLE_SHIFT     0u
#define CN_SCRUB_ENABLE_MASK      0x00000001u
#define CN_SCRUB_INTERVAL_MASK    0x00FFFFFFu
#define CN_SCRUB_INTERVAL_MIN     16u
#define CN_SCRUB_ROW_SHIFT        0u
#define CN_SCRUB_ROW_MASK         0x000007FFu
#define CN_SCRUB_ACTIVE_SHIFT     16u
#define CN_SCRUB_ACTIVE_MASK      0x00010000u
#define CN_SCRUB_VISIT_SHIFT      17u
#define CN_SCRUB_VISIT_MASK       0x00020000u
#define CN_SCRUB_LAST_ROW_MASK    0x00007FFFu

/* PERF_CLEAR */
#define CN_PERF_CLEAR_MASK        0x00000001u

/* RING_BASE_LO, RING_BASE_HI, RING_SAVE_LO, RING_SAVE_HI */
#define CN_RING_ADDR_LO_MASK      0xFFFFFFE0u
#define CN_RING_ADDR_HI_MASK      0x000000FFu

/* RING_SIZE */
#define CN_RING_SIZE_SHIFT        0u
#define CN_RING_SIZE_MASK         0x0000000Fu
#define CN_RING_SIZE_MAX          12u

/* RING_HEAD and RING_TAIL */
#define CN_RING_INDEX_SHIFT       0u
#define CN_RING_INDEX_MASK        0x00000FFFu

/* RING_STATE */
#define CN_RING_STATE_SHIFT       0u
#define CN_RING_STATE_MASK        0x00000007u
#define CN_RING_STATE_CLEAR_SHIFT 31u
#define CN_RING_STATE_CLEAR_MASK  0x80000000u
#define CN_RING_IDLE              0u
#define CN_RING_RUNNING           1u
#define CN_RING_WAITING           2u
#define CN_RING_PREEMPTED         3u
#define CN_RING_FAULTED           4u
#define CN_RING_YIELDING          5u

/* CTX_STATE */
#define CN_CTX_INDEX_SHIFT        0u
#define CN_CTX_INDEX_MASK         0x00000FFFu
#define CN_CTX_VALID_SHIFT        16u
#define CN_CTX_VALID_MASK         0x00010000u
#define CN_CTX_SAVED_SHIFT        17u
#define CN_CTX_SAVED_MASK         0x00020000u

/* SEM_COUNT */
#define CN_SEM_COUNT_SHIFT        0u
#define CN_SEM_COUNT_MASK         0x000000FFu
#define CN_SEM_FAULTED_SHIFT      8u
#define CN_SEM_FAULTED_MASK       0x00000100u

/* SEM_SIGNAL */
#define CN_SEM_SIGNAL_DEST_SHIFT  0u
#define CN_SEM_SIGNAL_DEST_MASK   0x00000003u
#define CN_SEM_SIGNAL_INDEX_SHIFT 4u
#define CN_SEM_SIGNAL_INDEX_MASK  0x000000F0u

/* SEM_CLEAR */
#define CN_SEM_CLEAR_MASK         0x0000FFFFu

#endif /* CN_REGS_H */
