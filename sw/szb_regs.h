/* Szolnok-BF register map */

#ifndef SZB_REGS_H
#define SZB_REGS_H

#include <stdint.h>

/* Block identity */
#define SZB_BLOCK_ID                    0x535A0001u
#define SZB_IMAGE_MAGIC                 0x535A4246u

/* Address regions (byte addresses on the APB4 port) */
#define SZB_CTRL_BASE                   0x00000u
#define SZB_DMA_BASE                    0x00100u
#define SZB_RX_BASE                     0x00800u
#define SZB_IMAGE_WINDOW                0x10000u
#define SZB_LIST_WINDOW                 0x20000u
#define SZB_IMAGE_WORD_ADDR(i)          (SZB_IMAGE_WINDOW + 4u * (uint32_t)(i))
#define SZB_LIST_WORD_ADDR(j, w)        (SZB_LIST_WINDOW + 8u * (uint32_t)(j) + 4u * (uint32_t)(w))

/* Control, commit and status */
#define SZB_ID                          0x000u
#define SZB_BUILD                       0x004u
#define SZB_CTRL                        0x008u
#define SZB_STATUS                      0x00Cu
#define SZB_STICKY                      0x010u
#define SZB_IRQ_STATUS                  0x014u
#define SZB_IRQ_ENABLE                  0x018u
#define SZB_COMMIT                      0x020u
#define SZB_COMMIT_IMAGE_ADDR_LO        0x024u
#define SZB_COMMIT_IMAGE_ADDR_HI        0x028u
#define SZB_COMMIT_IMAGE_WORDS          0x02Cu
#define SZB_COMMIT_LIST_ADDR_LO         0x030u
#define SZB_COMMIT_LIST_ADDR_HI         0x034u
#define SZB_COMMIT_LIST_ENTRIES         0x038u
#define SZB_COMMIT_RESULT               0x03Cu
#define SZB_REFUSED_COUNT               0x040u
#define SZB_COMMIT_FULL_COUNT           0x044u
#define SZB_FIRING_COUNT                0x050u
#define SZB_SUM_SAT_COUNT               0x054u
#define SZB_CMP_SAT_COUNT               0x058u

/* BUILD fields */
#define SZB_BUILD_CHANNELS_SHIFT        0u
#define SZB_BUILD_CHANNELS_MASK         0x000000FFu
#define SZB_BUILD_LANES_SHIFT           8u
#define SZB_BUILD_LANES_MASK            0x0000FF00u
#define SZB_BUILD_BEAMS_SHIFT           16u
#define SZB_BUILD_BEAMS_MASK            0x000F0000u
#define SZB_BUILD_PROFILES_SHIFT        24u
#define SZB_BUILD_PROFILES_MASK         0xFF000000u

/* CTRL bits */
#define SZB_CTRL_RUN                    0x00000001u
#define SZB_CTRL_STOP                   0x00000002u

/* STATUS bits */
#define SZB_STATUS_RUNNING              0x00000001u
#define SZB_STATUS_ACTIVE_BANK          0x00000002u
#define SZB_STATUS_BANK_VALID           0x00000004u
#define SZB_STATUS_HOLDOFF              0x00000008u
#define SZB_STATUS_RX_LOCKED            0x00000010u
#define SZB_STATUS_DMA_IDLE             0x00000020u
#define SZB_STATUS_DMA_HALTED           0x00000040u
#define SZB_STATUS_COMMIT_BUSY          0x00000080u
#define SZB_STATUS_COMMIT_WAITING       0x00000100u
#define SZB_STATUS_SWAP_PENDING         0x00000200u
#define SZB_STATUS_DELAY_RANGE          0x00000400u
#define SZB_STATUS_TX_FAULT             0x00000800u
#define SZB_STATUS_GROUP_OPEN           0x00001000u
#define SZB_STATUS_PROBE_ID_SHIFT       16u
#define SZB_STATUS_PROBE_ID_MASK        0x00FF0000u

/* STICKY bits (write 1 to clear) */
#define SZB_STICKY_DELAY_RANGE          0x00000001u
#define SZB_STICKY_SUM_SAT              0x00000002u
#define SZB_STICKY_RX_ERROR             0x00000004u
#define SZB_STICKY_CMP_SAT              0x00000008u

/* IRQ_STATUS and IRQ_ENABLE bits (status is write 1 to clear) */
#define SZB_IRQ_COMMIT_DONE             0x00000001u
#define SZB_IRQ_COMMIT_FAIL             0x00000002u
#define SZB_IRQ_LINE_DONE               0x00000004u
#define SZB_IRQ_DMA_HALT                0x00000008u
#define SZB_IRQ_LINE_DROP               0x00000010u
#define SZB_IRQ_RX_ERROR                0x00000020u
#define SZB_IRQ_DELAY_RANGE             0x00000040u
#define SZB_IRQ_TX_FAULT                0x00000080u
#define SZB_IRQ_HOLDOFF                 0x00000100u
#define SZB_IRQ_CASCADE                 0x00000200u
#define SZB_IRQ_ALL                     0x000003FFu

/* COMMIT fields */
#define SZB_COMMIT_FETCH_IMAGE          0x00000001u
#define SZB_COMMIT_FETCH_LIST           0x00000002u
#define SZB_COMMIT_GROUP                0x00000004u
#define SZB_COMMIT_TAG_SHIFT            8u
#define SZB_COMMIT_TAG_MASK             0x0000FF00u

/* Fetch parameter fields */
#define SZB_COMMIT_ADDR_HI_MASK         0x000000FFu
#define SZB_COMMIT_IMAGE_WORDS_MASK     0x0000FFFFu
#define SZB_COMMIT_LIST_ENTRIES_MASK    0x00001FFFu

/* COMMIT_RESULT fields */
#define SZB_RESULT_TAG_SHIFT            0u
#define SZB_RESULT_TAG_MASK             0x000000FFu
#define SZB_RESULT_CODE_SHIFT           8u
#define SZB_RESULT_CODE_MASK            0x0000FF00u
#define SZB_RESULT_VALID                0x00010000u
#define SZB_RESULT_COUNT_SHIFT          24u
#define SZB_RESULT_COUNT_MASK           0xFF000000u

/* Transmit and safety */
#define SZB_TX_CTRL                     0x060u
#define SZB_TX_KICK                     0x064u
#define SZB_TX_CLEAR                    0x068u
#define SZB_TX_STATUS                   0x06Cu
#define SZB_TX_DUTY_USED                0x070u
#define SZB_TX_LIMITS                   0x074u
#define SZB_TX_DUTY_MAX                 0x078u
#define SZB_TX_WATCHDOG_TIMEOUT         0x07Cu

#define SZB_TX_CTRL_ENABLE              0x00000001u
#define SZB_TX_KICK_KEY                 0x4B49434Bu
#define SZB_TX_CLEAR_KEY                0x434C5246u

#define SZB_TX_STATUS_BURST             0x00000001u
#define SZB_TX_STATUS_DUTY              0x00000002u
#define SZB_TX_STATUS_HV                0x00000004u
#define SZB_TX_STATUS_CODE              0x00000008u
#define SZB_TX_STATUS_WATCHDOG          0x00000010u
#define SZB_TX_STATUS_CAUSE_MASK        0x0000001Fu
#define SZB_TX_STATUS_FAULT             0x00000100u
#define SZB_TX_STATUS_VIOLATION         0x00000200u

#define SZB_TX_DUTY_USED_MASK           0x00FFFFFFu
#define SZB_TX_LIMITS_BURST_MAX_SHIFT   0u
#define SZB_TX_LIMITS_BURST_MAX_MASK    0x0000FFFFu
#define SZB_TX_LIMITS_HV_MAX_SHIFT      16u
#define SZB_TX_LIMITS_HV_MAX_MASK       0x00030000u
#define SZB_TX_LIMITS_BLOCKS_SHIFT      20u
#define SZB_TX_LIMITS_BLOCKS_MASK       0x00F00000u
#define SZB_TX_LIMITS_BLOCK_LOG2_SHIFT  24u
#define SZB_TX_LIMITS_BLOCK_LOG2_MASK   0xFF000000u
#define SZB_TX_DUTY_MAX_MASK            0x00FFFFFFu
#define SZB_TX_WATCHDOG_TIMEOUT_MASK    0x00FFFFFFu

/* Two-chip cascade */
#define SZB_CASC_CTRL                   0x080u
#define SZB_CASC_STATUS                 0x084u
#define SZB_CASC_CAUSE                  0x088u
#define SZB_CASC_MISS_COUNT             0x08Cu
#define SZB_CASC_DROP_COUNT             0x090u

/* CASC_CTRL roles */
#define SZB_CASC_CTRL_ROLE_SHIFT        0u
#define SZB_CASC_CTRL_ROLE_MASK         0x00000003u
#define SZB_CASC_ROLE_SINGLE            0u
#define SZB_CASC_ROLE_ROOT              1u
#define SZB_CASC_ROLE_LEAF              2u

/* CASC_STATUS fields (peer fields from the latest status word of the other chip) */
#define SZB_CASC_STATUS_SYNCED          0x00000001u
#define SZB_CASC_STATUS_LINK_UP         0x00000002u
#define SZB_CASC_STATUS_PEER_SYNCED     0x00000004u
#define SZB_CASC_STATUS_PEER_HEALTHY    0x00000008u
#define SZB_CASC_STATUS_PEER_START_READY 0x00000010u
#define SZB_CASC_STATUS_PEER_PENDING_VALID 0x00000020u
#define SZB_CASC_STATUS_PEER_ACTIVE_VALID 0x00000040u
#define SZB_CASC_STATUS_PEER_RUNNING    0x00000080u
#define SZB_CASC_STATUS_PEER_ACTIVE_TAG_SHIFT 8u
#define SZB_CASC_STATUS_PEER_ACTIVE_TAG_MASK 0x0000FF00u
#define SZB_CASC_STATUS_PEER_PENDING_TAG_SHIFT 16u
#define SZB_CASC_STATUS_PEER_PENDING_TAG_MASK 0x00FF0000u
#define SZB_CASC_STATUS_ACTIVE_TAG_SHIFT 24u
#define SZB_CASC_STATUS_ACTIVE_TAG_MASK 0xFF000000u

/* CASC_CAUSE bits (write 1 to clear) */
#define SZB_CASC_CAUSE_LINK_LOSS        0x00000001u
#define SZB_CASC_CAUSE_PEER_UNHEALTHY   0x00000002u
#define SZB_CASC_CAUSE_FRAME_WINDOW     0x00000004u
#define SZB_CASC_CAUSE_SYNC_ERROR       0x00000008u
#define SZB_CASC_CAUSE_ANNOUNCE_LATE    0x00000010u
#define SZB_CASC_CAUSE_ANNOUNCE_ENTRY   0x00000020u
#define SZB_CASC_CAUSE_ANNOUNCE_TAG     0x00000040u
#define SZB_CASC_CAUSE_LEAF_DROP        0x00000080u
#define SZB_CASC_CAUSE_ALL              0x000000FFu

/* DMA */
#define SZB_DMA_CTRL                    0x100u
#define SZB_DMA_STATUS                  0x104u
#define SZB_RING_BASE_LO                0x108u
#define SZB_RING_BASE_HI                0x10Cu
#define SZB_RING_SIZE_LOG2              0x110u
#define SZB_RING_PROD                   0x114u
#define SZB_RING_FETCH                  0x118u
#define SZB_RING_DONE                   0x11Cu
#define SZB_DROP_NOBUF                  0x120u
#define SZB_DROP_OVERFLOW               0x124u
#define SZB_DROP_BRESP                  0x128u
#define SZB_DROP_HALTED                 0x12Cu
#define SZB_DROP_SIZE                   0x130u
#define SZB_LINES_PUBLISHED             0x134u
#define SZB_DROP_COMPOUND               0x138u

#define SZB_DMA_CTRL_ENABLE             0x00000001u
#define SZB_DMA_CTRL_DRAIN              0x00000002u
#define SZB_DMA_CTRL_RESTART            0x00000004u
#define SZB_DMA_STATUS_IDLE             0x00000001u
#define SZB_DMA_STATUS_HALTED           0x00000002u
#define SZB_DMA_STATUS_FETCH_ERROR      0x00000004u
#define SZB_DMA_STATUS_WRITE_ERROR      0x00000008u
#define SZB_DMA_STATUS_RESTARTING       0x00000010u
#define SZB_DMA_STATUS_DONE_FETCHED     0x00000020u
#define SZB_RING_BASE_LO_MASK           0xFFFFFFE0u
#define SZB_RING_BASE_HI_MASK           0x000000FFu
#define SZB_RING_SIZE_LOG2_MASK         0x0000000Fu
#define SZB_RING_SIZE_LOG2_MIN          1u
#define SZB_RING_SIZE_LOG2_MAX          12u
#define SZB_RING_INDEX_MASK             0x0000FFFFu

/* Ring descriptor, eight 32-bit words */
#define SZB_DESC_BYTES                  32u
#define SZB_DESC_ADDR_LO                0u
#define SZB_DESC_ADDR_HI                1u
#define SZB_DESC_SIZE                   2u
#define SZB_DESC_GROUP                  3u
#define SZB_DESC_FIRING                 4u
#define SZB_DESC_FRAME                  5u
#define SZB_DESC_LINE                   6u
#define SZB_DESC_STATUS                 7u

#define SZB_DESC_ADDR_HI_MASK           0x000000FFu
#define SZB_DESC_GROUP_SIZE_MASK        0x0000001Fu
#define SZB_DESC_LINE_INDEX_SHIFT       0u
#define SZB_DESC_LINE_INDEX_MASK        0x0000FFFFu
#define SZB_DESC_BEAM_SHIFT             16u
#define SZB_DESC_BEAM_MASK              0x00030000u
#define SZB_DESC_BANK                   0x00040000u
#define SZB_DESC_RX_PROFILE_SHIFT       20u
#define SZB_DESC_RX_PROFILE_MASK        0x0FF00000u
#define SZB_DESC_FORMAT_SHIFT           28u
#define SZB_DESC_FORMAT_MASK            0x30000000u
#define SZB_DESC_DECIM_SHIFT            30u
#define SZB_DESC_DECIM_MASK             0xC0000000u
#define SZB_DESC_SAMPLES_SHIFT          0u
#define SZB_DESC_SAMPLES_MASK           0x0000FFFFu
#define SZB_DESC_FLAGS_SHIFT            16u
#define SZB_DESC_FLAGS_MASK             0x00FF0000u
#define SZB_DESC_DONE                   0x80000000u

/* Line flags in the descriptor status word */
#define SZB_LINE_RX_ERROR               0x00010000u
#define SZB_LINE_DELAY_RANGE            0x00020000u
#define SZB_LINE_SUM_SAT                0x00040000u
#define SZB_LINE_TX_FAULT               0x00080000u
#define SZB_LINE_TX_ABORTED             0x00100000u
#define SZB_LINE_CMP_SAT                0x00200000u
#define SZB_LINE_CASCADE_ERROR          0x00400000u
#define SZB_LINE_CASCADED               0x00800000u

/* Receiver */
#define SZB_RX_CTRL                     0x800u
#define SZB_RX_STATUS                   0x804u
#define SZB_RX_LOCK_INDEX               0x808u
#define SZB_LANE_ERROR_COUNT            0x80Cu
#define SZB_RX_SAT_CLEAR                0x810u
#define SZB_RX_DC(c)                    (0xA00u + 4u * (uint32_t)(c))
#define SZB_RX_SAT(c)                   (0xC00u + 4u * (uint32_t)(c))

#define SZB_RX_CTRL_TRACK               0x00000001u
#define SZB_RX_CTRL_SHIFT_SHIFT         4u
#define SZB_RX_CTRL_SHIFT_MASK          0x000000F0u
#define SZB_RX_STATUS_LOCKED            0x00000001u
#define SZB_RX_STATUS_LANES_SHIFT       16u
#define SZB_RX_STATUS_LANES_MASK        0xFFFF0000u
#define SZB_RX_DC_MASK                  0x00003FFFu
#define SZB_RX_SAT_MASK                 0x0000FFFFu

/* Bank image layout, in 32-bit words */
#define SZB_IMG_MAGIC                   0u
#define SZB_IMG_PROBE                   1u
#define SZB_IMG_COUNTS                  2u
#define SZB_IMG_LIST_LENGTH             3u
#define SZB_IMG_IMAGE_CRC               4u
#define SZB_IMG_LIST_CRC                5u
#define SZB_IMG_MAP                     16u
#define SZB_IMG_MASK                    48u
#define SZB_IMG_WINDOW                  64u
#define SZB_IMG_POSITION                128u
#define SZB_IMG_TX_BASE                 256u
#define SZB_TX_PROFILE_WORDS            128u
#define SZB_RX_PROFILE_WORDS            64u
#define SZB_IMG_TX_PROFILE(t)           (SZB_IMG_TX_BASE + SZB_TX_PROFILE_WORDS * (uint32_t)(t))
/* Receive profiles follow the transmit profile capacity T of the build */
#define SZB_IMG_RX_BASE(cap)            (SZB_IMG_TX_BASE + SZB_TX_PROFILE_WORDS * (uint32_t)(cap))
#define SZB_IMG_RX_PROFILE(cap, r)      (SZB_IMG_RX_BASE(cap) + SZB_RX_PROFILE_WORDS * (uint32_t)(r))
#define SZB_IMG_USED_WORDS(tcap, rcap)  (SZB_IMG_RX_BASE(tcap) + SZB_RX_PROFILE_WORDS * (uint32_t)(rcap))

#define SZB_FULL_IMAGE_WORDS            16384u
#define SZB_FULL_PROFILES               64u
#define SZB_REDUCED_IMAGE_WORDS         4096u
#define SZB_REDUCED_PROFILES            16u
#define SZB_LIST_ENTRIES                4096u

/* Header fields */
#define SZB_IMG_PROBE_MASK              0x000000FFu
#define SZB_IMG_TX_COUNT_SHIFT          0u
#define SZB_IMG_TX_COUNT_MASK           0x000000FFu
#define SZB_IMG_RX_COUNT_SHIFT          8u
#define SZB_IMG_RX_COUNT_MASK           0x0000FF00u
#define SZB_IMG_LIST_LENGTH_MASK        0x00001FFFu

/* Receive profile words */
#define SZB_RX_WORD_SPEED               0u
#define SZB_RX_WORD_DEPTH               1u
#define SZB_RX_WORD_LATENCY             2u
#define SZB_RX_WORD_NCO                 3u
#define SZB_RX_WORD_BEAM(b)             (4u + 3u * (uint32_t)(b))
#define SZB_RX_WORD_APERTURE            16u
#define SZB_RX_WORD_FIR                 20u
#define SZB_RX_WORD_GAIN                28u

#define SZB_RX_SPEED_SHIFT              0u
#define SZB_RX_SPEED_MASK               0x0000FFFFu
#define SZB_RX_FNUMBER_SHIFT            16u
#define SZB_RX_FNUMBER_MASK             0x00FF0000u
#define SZB_RX_START_SHIFT              0u
#define SZB_RX_START_MASK               0x0000FFFFu
#define SZB_RX_COUNT_SHIFT              16u
#define SZB_RX_COUNT_MASK               0xFFFF0000u
#define SZB_RX_LATENCY_SHIFT            0u
#define SZB_RX_LATENCY_MASK             0x0000FFFFu
#define SZB_RX_FORMAT_SHIFT             16u
#define SZB_RX_FORMAT_MASK              0x00030000u
#define SZB_RX_DECIM_SHIFT              18u
#define SZB_RX_DECIM_MASK               0x000C0000u
#define SZB_RX_SHIFT_SHIFT              20u
#define SZB_RX_SHIFT_MASK               0x00700000u
#define SZB_RX_FORMAT_RF                0u
#define SZB_RX_FORMAT_IQ                1u

/* Transmit profile words */
#define SZB_TX_WORD_DELAY               0u
#define SZB_TX_WORD_ENABLE              64u
#define SZB_TX_WORD_WAVE                68u
#define SZB_TX_WORD_CONTROL             100u
#define SZB_TX_WORD_KIND                101u
#define SZB_TX_WORD_ANGLE               102u
#define SZB_TX_WORD_SOURCE              103u
#define SZB_TX_WORD_OFFSET              104u

#define SZB_TX_DELAY_MASK               0x3FFFu
#define SZB_TX_SEG_DURATION_MASK        0x3FFFu
#define SZB_TX_SEG_LEVEL_SHIFT          14u
#define SZB_TX_SEG_LEVEL_MASK           0xC000u
#define SZB_TX_LEVEL_ZERO               0u
#define SZB_TX_LEVEL_POS                1u
#define SZB_TX_LEVEL_NEG                2u
#define SZB_TX_HV_MASK                  0x00000003u
#define SZB_TX_KIND_MASK                0x00000003u
#define SZB_TX_KIND_FOCUSED             0u
#define SZB_TX_KIND_PLANE               1u
#define SZB_TX_KIND_DIVERGING           2u
#define SZB_TX_ANGLE_MASK               0x0000FFFFu
#define SZB_TX_SOURCE_X_SHIFT           0u
#define SZB_TX_SOURCE_X_MASK            0x0000FFFFu
#define SZB_TX_SOURCE_Z_SHIFT           16u
#define SZB_TX_SOURCE_Z_MASK            0xFFFF0000u

/* Firing list entry, word 0 */
#define SZB_ENTRY_TX_PROFILE_SHIFT      0u
#define SZB_ENTRY_TX_PROFILE_MASK       0x000000FFu
#define SZB_ENTRY_RX_PROFILE_SHIFT      8u
#define SZB_ENTRY_RX_PROFILE_MASK       0x0000FF00u
#define SZB_ENTRY_LINE_SHIFT            16u
#define SZB_ENTRY_LINE_MASK             0xFFFF0000u

/* Firing list entry, word 1 */
#define SZB_ENTRY_PRI_SHIFT             0u
#define SZB_ENTRY_PRI_MASK              0x000FFFFFu
#define SZB_ENTRY_BEAMS_SHIFT           20u
#define SZB_ENTRY_BEAMS_MASK            0x00700000u
#define SZB_ENTRY_POSITION_SHIFT        23u
#define SZB_ENTRY_POSITION_MASK         0x01800000u
#define SZB_ENTRY_SINGLE                0u
#define SZB_ENTRY_FIRST                 1u
#define SZB_ENTRY_MIDDLE                2u
#define SZB_ENTRY_LAST                  3u

/* Validation codes in COMMIT_RESULT */
#define SZB_VAL_PASS                    0u
#define SZB_VAL_FETCH_ERROR             1u
#define SZB_VAL_BAD_MAGIC               2u
#define SZB_VAL_BAD_IMAGE_CRC           3u
#define SZB_VAL_BAD_LIST_CRC            4u
#define SZB_VAL_BAD_FORMAT              5u
#define SZB_VAL_BAD_MAP                 6u
#define SZB_VAL_MASKED_ELEMENT          7u
#define SZB_VAL_BAD_SPEED               8u
#define SZB_VAL_BAD_FNUMBER             9u
#define SZB_VAL_RING_RANGE              10u
#define SZB_VAL_BAD_PRI                 11u
#define SZB_VAL_BAD_PROBE               12u
#define SZB_VAL_UNSUPPORTED             13u
#define SZB_VAL_TX_LIMIT                14u
#define SZB_VAL_DUTY                    15u
#define SZB_VAL_BAD_GROUP               16u
#define SZB_VAL_BAD_WAVE                17u

#endif /* SZB_REGS_H */
