/* ============================================================================
 * ils_mmse_regs.h : Ilsan-MMSE registers, descriptor and info record
 * ============================================================================ */

#ifndef ILS_MMSE_REGS_H
#define ILS_MMSE_REGS_H

/* ============================================================================
 * Block sizes
 * ============================================================================ */

#define ILS_MMSE_ANTENNAS                64u
#define ILS_MMSE_LAYERS                  16u
#define ILS_MMSE_RES_MAX                 4096u
#define ILS_MMSE_BEAT_BYTES              64u
#define ILS_MMSE_BEAT_WORDS              16u
#define ILS_MMSE_CHAN_BEATS              65u
#define ILS_MMSE_INFO_BEATS              2u

/* ============================================================================
 * Register offsets
 * ============================================================================ */

#define ILS_MMSE_REG_ID                  0x000u
#define ILS_MMSE_REG_CONTROL             0x004u
#define ILS_MMSE_REG_STATUS              0x008u
#define ILS_MMSE_REG_ERROR               0x00Cu
#define ILS_MMSE_REG_IRQ_ENABLE          0x010u
#define ILS_MMSE_REG_CYCLES              0x020u
#define ILS_MMSE_REG_SETS                0x024u
#define ILS_MMSE_REG_RES_IN              0x028u
#define ILS_MMSE_REG_RES_OUT             0x02Cu
#define ILS_MMSE_REG_APPLY_BUSY          0x030u
#define ILS_MMSE_REG_STALL_WEIGHT        0x034u
#define ILS_MMSE_REG_STALL_INPUT         0x038u
#define ILS_MMSE_REG_STALL_OUTPUT        0x03Cu

/* ============================================================================
 * Register fields
 * ============================================================================ */

#define ILS_MMSE_ID_VALUE                0x01001040u
#define ILS_MMSE_ID_ANTENNAS_SHIFT       0u
#define ILS_MMSE_ID_ANTENNAS_MASK        0x000000FFu
#define ILS_MMSE_ID_LAYERS_SHIFT         8u
#define ILS_MMSE_ID_LAYERS_MASK          0x0000FF00u
#define ILS_MMSE_ID_VERSION_SHIFT        16u
#define ILS_MMSE_ID_VERSION_MASK         0xFFFF0000u

#define ILS_MMSE_CONTROL_ENABLE_SHIFT    0u
#define ILS_MMSE_CONTROL_ENABLE          0x00000001u
#define ILS_MMSE_CONTROL_CLEAR_SHIFT     1u
#define ILS_MMSE_CONTROL_CLEAR           0x00000002u

#define ILS_MMSE_STATUS_BUSY_SHIFT       0u
#define ILS_MMSE_STATUS_BUSY             0x00000001u
#define ILS_MMSE_STATUS_IRQ_SHIFT        1u
#define ILS_MMSE_STATUS_IRQ              0x00000002u

/* Error bits, also the bits of IRQ_ENABLE and, below bit 9, of the info
   record STATUS field. */
#define ILS_MMSE_ERROR_DESC_ILLEGAL      0x00000001u
#define ILS_MMSE_ERROR_CHAN_EARLY        0x00000002u
#define ILS_MMSE_ERROR_CHAN_LONG         0x00000004u
#define ILS_MMSE_ERROR_SAMPLE_EARLY      0x00000008u
#define ILS_MMSE_ERROR_SAMPLE_LONG       0x00000010u
#define ILS_MMSE_ERROR_SAMPLE_MISSING    0x00000020u
#define ILS_MMSE_ERROR_INV_FAILED        0x00000040u
#define ILS_MMSE_ERROR_LAYER_DROPPED     0x00000080u
#define ILS_MMSE_ERROR_SATURATED         0x00000100u
#define ILS_MMSE_ERROR_SAMPLE_OLD        0x00000200u
#define ILS_MMSE_ERROR_MASK              0x000003FFu

#define ILS_MMSE_IRQ_ENABLE_MASK         0x000003FFu

/* ============================================================================
 * Descriptor beat
 * ============================================================================ */

/* Each field lies in one 32-bit word of the beat, word w in bits
   [32w+31:32w]. Masks are in place within that word. */
#define ILS_MMSE_DESC_SEQ_WORD           0u
#define ILS_MMSE_DESC_SEQ_SHIFT          0u
#define ILS_MMSE_DESC_SEQ_MASK           0x0000FFFFu
#define ILS_MMSE_DESC_TAG_WORD           0u
#define ILS_MMSE_DESC_TAG_SHIFT          16u
#define ILS_MMSE_DESC_TAG_MASK           0xFFFF0000u
#define ILS_MMSE_DESC_K_WORD             1u
#define ILS_MMSE_DESC_K_SHIFT            0u
#define ILS_MMSE_DESC_K_MASK             0x0000001Fu
#define ILS_MMSE_DESC_MODE_WORD          1u
#define ILS_MMSE_DESC_MODE_SHIFT         8u
#define ILS_MMSE_DESC_MODE_MASK          0x00000100u
#define ILS_MMSE_DESC_RES_WORD           1u
#define ILS_MMSE_DESC_RES_SHIFT          16u
#define ILS_MMSE_DESC_RES_MASK           0x1FFF0000u
#define ILS_MMSE_DESC_S2_WORD            2u
#define ILS_MMSE_DESC_S2_SHIFT           0u
#define ILS_MMSE_DESC_S2_MASK            0xFFFFFFFFu
#define ILS_MMSE_DESC_SHIFT_WORD         3u
#define ILS_MMSE_DESC_SHIFT_SHIFT        0u
#define ILS_MMSE_DESC_SHIFT_MASK         0x0000001Fu

/* reserved bits of words 0 to 3, every bit of words 4 to 15 */
#define ILS_MMSE_DESC_RESERVED_WORD0     0x00000000u
#define ILS_MMSE_DESC_RESERVED_WORD1     0xE000FEE0u
#define ILS_MMSE_DESC_RESERVED_WORD2     0x00000000u
#define ILS_MMSE_DESC_RESERVED_WORD3     0xFFFFFFE0u

#define ILS_MMSE_MODE_DETECT             0u
#define ILS_MMSE_MODE_PRECODE            1u

#define ILS_MMSE_K_MIN                   1u
#define ILS_MMSE_K_MAX                   16u
#define ILS_MMSE_RES_MIN                 1u
#define ILS_MMSE_SHIFT_MIN               (-16)
#define ILS_MMSE_SHIFT_MAX               15

/* ============================================================================
 * Info record
 * ============================================================================ */

/* header beat, same word layout as the descriptor */
#define ILS_MMSE_INFO_SEQ_WORD           0u
#define ILS_MMSE_INFO_SEQ_SHIFT          0u
#define ILS_MMSE_INFO_SEQ_MASK           0x0000FFFFu
#define ILS_MMSE_INFO_TAG_WORD           0u
#define ILS_MMSE_INFO_TAG_SHIFT          16u
#define ILS_MMSE_INFO_TAG_MASK           0xFFFF0000u
#define ILS_MMSE_INFO_K_WORD             1u
#define ILS_MMSE_INFO_K_SHIFT            0u
#define ILS_MMSE_INFO_K_MASK             0x0000001Fu
#define ILS_MMSE_INFO_MODE_WORD          1u
#define ILS_MMSE_INFO_MODE_SHIFT         8u
#define ILS_MMSE_INFO_MODE_MASK          0x00000100u
#define ILS_MMSE_INFO_RES_WORD           1u
#define ILS_MMSE_INFO_RES_SHIFT          16u
#define ILS_MMSE_INFO_RES_MASK           0x1FFF0000u
#define ILS_MMSE_INFO_STATUS_WORD        2u
#define ILS_MMSE_INFO_STATUS_SHIFT       0u
#define ILS_MMSE_INFO_STATUS_MASK        0x000001FFu
#define ILS_MMSE_INFO_SATURATED_WORD     3u
#define ILS_MMSE_INFO_SATURATED_SHIFT    0u
#define ILS_MMSE_INFO_SATURATED_MASK     0xFFFFFFFFu
#define ILS_MMSE_INFO_DROPPED_WORD       4u
#define ILS_MMSE_INFO_DROPPED_SHIFT      0u
#define ILS_MMSE_INFO_DROPPED_MASK       0x0000FFFFu
#define ILS_MMSE_INFO_LATENCY_WORD       5u
#define ILS_MMSE_INFO_LATENCY_SHIFT      0u
#define ILS_MMSE_INFO_LATENCY_MASK       0xFFFFFFFFu

/* value beat, binary32 of layer k in word k */
#define ILS_MMSE_INFO_VALUE_WORD(layer)  ((unsigned)(layer))

#endif /* ILS_MMSE_REGS_H */
