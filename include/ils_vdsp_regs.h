/* ============================================================================
 * ils_vdsp_regs.h : Ilsan-VDSP AXI4-Lite register map
 * ============================================================================ */

#ifndef ILS_VDSP_REGS_H
#define ILS_VDSP_REGS_H

/* ============================================================================
 * Offsets
 * ============================================================================ */

#define ILS_REG_ID                   0x000u
#define ILS_REG_CONFIG               0x004u
#define ILS_REG_CONTROL              0x008u
#define ILS_REG_START_PC             0x00Cu
#define ILS_REG_STATUS               0x010u
#define ILS_REG_FAULT                0x014u
#define ILS_REG_PC                   0x018u
#define ILS_REG_BREAK                0x01Cu
#define ILS_REG_IRQ_STATUS           0x020u
#define ILS_REG_IRQ_ENABLE           0x024u
#define ILS_REG_SNAPSHOT             0x030u
#define ILS_REG_FLAGS(lane)          (0x040u + 4u * (unsigned)(lane))
#define ILS_REG_SEM(sem)             (0x080u + 16u * (unsigned)(sem))
#define ILS_REG_SEM_ADD(sem)         (0x084u + 16u * (unsigned)(sem))
#define ILS_REG_SEM_SUB(sem)         (0x088u + 16u * (unsigned)(sem))

/* 64-bit counters, low word at the offset and high word at offset + 4 */
#define ILS_REG_CYCLES               0x100u
#define ILS_REG_BUNDLES              0x108u
#define ILS_REG_STALL_EMPTY          0x110u
#define ILS_REG_STALL_OPERAND        0x118u
#define ILS_REG_STALL_ORDER          0x120u
#define ILS_REG_STALL_MEMORY         0x128u
#define ILS_REG_STALL_SEMAPHORE      0x130u
#define ILS_REG_COMPUTE_OPS          0x138u
#define ILS_REG_READ_BEATS           0x140u
#define ILS_REG_WRITE_BEATS          0x148u
#define ILS_REG_COUNTER_HIGH         0x004u

#define ILS_SEMAPHORES               4u

/* ============================================================================
 * Fields
 * ============================================================================ */

#define ILS_ID_VALUE                 0x494C5356u

#define ILS_CONFIG_LANES_SHIFT       0u
#define ILS_CONFIG_LANES_MASK        0x000000FFu
#define ILS_CONFIG_WORDS_LOG2_SHIFT  8u
#define ILS_CONFIG_WORDS_LOG2_MASK   0x0000FF00u
#define ILS_CONFIG_AXI_LOG2_SHIFT    16u
#define ILS_CONFIG_AXI_LOG2_MASK     0x00FF0000u

#define ILS_CONTROL_START            0x00000001u
#define ILS_CONTROL_HALT             0x00000002u
#define ILS_CONTROL_RESUME           0x00000004u
#define ILS_CONTROL_STEP             0x00000008u
#define ILS_CONTROL_ABORT            0x00000010u

#define ILS_START_PC_MASK            0x000007FFu

#define ILS_STATUS_STATE_MASK        0x00000007u
#define ILS_STATUS_SEM_ERROR         0x00000100u

#define ILS_STATE_IDLE               0u
#define ILS_STATE_RUNNING            1u
#define ILS_STATE_HALTED             2u
#define ILS_STATE_DONE               3u
#define ILS_STATE_FAULTED            4u

#define ILS_FAULT_CAUSE_MASK         0x00000007u
#define ILS_FAULT_PC_SHIFT           16u
#define ILS_FAULT_PC_MASK            0x0FFF0000u

#define ILS_CAUSE_NONE               0u
#define ILS_CAUSE_ILLEGAL            1u
#define ILS_CAUSE_LOOP_DEPTH         2u
#define ILS_CAUSE_LOOP_NEST          3u
#define ILS_CAUSE_FETCH_END          4u

#define ILS_FAULT_PC_FETCH_END       0x800u

#define ILS_PC_MASK                  0x000007FFu

#define ILS_BREAK_PC_MASK            0x000007FFu
#define ILS_BREAK_ENABLE             0x80000000u

#define ILS_IRQ_DONE                 0x00000001u
#define ILS_IRQ_FAULT                0x00000002u

#define ILS_FLAG_NX                  0x00000001u
#define ILS_FLAG_UF                  0x00000002u
#define ILS_FLAG_OF                  0x00000004u
#define ILS_FLAG_DZ                  0x00000008u
#define ILS_FLAG_NV                  0x00000010u
#define ILS_FLAGS_MASK               0x0000001Fu

#define ILS_SEM_VALUE_MASK           0x0000FFFFu

#endif /* ILS_VDSP_REGS_H */
