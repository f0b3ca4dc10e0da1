#ifndef ZK_DEMOD_REGS_H
#define ZK_DEMOD_REGS_H

#include <stdint.h>

/* byte offsets from the APB base of the block */
#define ZK_ID                   0x0000u
#define ZK_CTRL                 0x0004u
#define ZK_STATUS               0x0008u
#define ZK_IRQ_STATUS           0x000Cu
#define ZK_IRQ_ENABLE           0x0010u
#define ZK_SLOT_BANK            0x0014u
#define ZK_FORCE_CTRL           0x0020u
#define ZK_FORCE_LAYER(layer)   (0x0030u + 4u * (layer))
#define ZK_IMPULSE_THRESHOLD    0x0040u
#define ZK_SYNC_TOLERANCE       0x0044u
#define ZK_LOCK_HYSTERESIS      0x0048u
#define ZK_PATH_THRESHOLD       0x004Cu
#define ZK_TS_START_DELAY       0x0050u
#define ZK_CFO                  0x0060u
#define ZK_SFO                  0x0064u
#define ZK_MER(layer)           (0x0070u + 4u * (layer))
#define ZK_TMCC_INFO            0x0080u
#define ZK_TMCC_RAW_STATUS      0x0084u
#define ZK_AC_STATUS            0x0088u
#define ZK_TMCC_CURRENT(layer)  (0x0090u + 4u * (layer))
#define ZK_TMCC_NEXT(layer)     (0x00A0u + 4u * (layer))
#define ZK_TMCC_RAW(word)       (0x00C0u + 4u * (word))
#define ZK_COUNT(layer, kind)   (0x0100u + 16u * (layer) + 4u * (kind))
#define ZK_AC_BITS(word)        (0x0180u + 4u * (word))
#define ZK_TABLE_INDEX(table)   (0x0200u + 16u * (table))
#define ZK_TABLE_DATA(table)    (0x0204u + 16u * (table))

#define ZK_LAYER_A 0u
#define ZK_LAYER_B 1u
#define ZK_LAYER_C 2u

#define ZK_TMCC_RAW_WORDS 7u
#define ZK_AC_BITS_WORDS  10u

/* ID */
#define ZK_ID_BLOCK_SHIFT   16u
#define ZK_ID_BLOCK_VALUE   0x5A4Bu
#define ZK_ID_VERSION_SHIFT 8u
#define ZK_ID_VERSION_MASK  0xFFu
#define ZK_ID_LAYERS_SHIFT  4u
#define ZK_ID_LAYERS_MASK   0xFu
#define ZK_ID_SMALL         (1u << 0)

/* CTRL */
#define ZK_CTRL_DP_RESET (1u << 0)
#define ZK_CTRL_COMMIT   (1u << 1)

/* STATUS */
#define ZK_STATUS_GI_LOCK     (1u << 0)
#define ZK_STATUS_OFFSET_LOCK (1u << 1)
#define ZK_STATUS_SP_LOCK     (1u << 2)
#define ZK_STATUS_FRAME_LOCK  (1u << 3)
#define ZK_STATUS_MODE_SHIFT  4u
#define ZK_STATUS_MODE_MASK   0x3u
#define ZK_STATUS_GI_SHIFT    6u
#define ZK_STATUS_GI_MASK     0x3u
#define ZK_STATUS_DP_RUNNING  (1u << 8)

/* IRQ_STATUS and IRQ_ENABLE */
#define ZK_IRQ_FRAME_LOCK     (1u << 0)
#define ZK_IRQ_LOCK_LOST      (1u << 1)
#define ZK_IRQ_PARAM_SWITCH   (1u << 2)
#define ZK_IRQ_PARAM_MISMATCH (1u << 3)
#define ZK_IRQ_SYMBOL_OVERRUN (1u << 4)
#define ZK_IRQ_TMCC_FRAME     (1u << 5)
#define ZK_IRQ_AC_CAPTURE     (1u << 6)
#define ZK_IRQ_TS_DROP        (1u << 7)
#define ZK_IRQ_CFG_TMCC_CODE  (1u << 8)
#define ZK_IRQ_CFG_TDI_REGION (1u << 9)
#define ZK_IRQ_CFG_SLOT_BANK  (1u << 10)
#define ZK_IRQ_SLOT_SWITCH    (1u << 11)
#define ZK_IRQ_ALL            0x0FFFu

/* SLOT_BANK */
#define ZK_SLOT_ACTIVE          (1u << 0)
#define ZK_SLOT_READY(bank)     (1u << (4u + 4u * (bank)))
#define ZK_SLOT_SOURCE(bank)    (1u << (5u + 4u * (bank)))
#define ZK_SLOT_SOURCE_COUNTDOWN 0u
#define ZK_SLOT_SOURCE_COMMIT    1u

/* FORCE_CTRL */
#define ZK_FORCE_MODE_EN        (1u << 0)
#define ZK_FORCE_GI_EN          (1u << 1)
#define ZK_FORCE_FRAME_EN       (1u << 2)
#define ZK_FORCE_PARAMS_EN      (1u << 3)
#define ZK_FORCE_MODE_SHIFT     4u
#define ZK_FORCE_MODE_MASK      0x3u
#define ZK_FORCE_GI_SHIFT       6u
#define ZK_FORCE_GI_MASK        0x3u
#define ZK_FORCE_SYMBOL_SHIFT   8u
#define ZK_FORCE_SYMBOL_MASK    0xFFu
#define ZK_FORCE_PARTIAL_FLAG   (1u << 16)
#define ZK_FORCE_PARTIAL_RX     (1u << 17)

/* FORCE_LAYER, TMCC_CURRENT and TMCC_NEXT */
#define ZK_LAYER_MOD_SHIFT        0u
#define ZK_LAYER_MOD_MASK         0x7u
#define ZK_LAYER_RATE_SHIFT       4u
#define ZK_LAYER_RATE_MASK        0x7u
#define ZK_LAYER_INTERLEAVE_SHIFT 8u
#define ZK_LAYER_INTERLEAVE_MASK  0x3u
#define ZK_LAYER_SEGMENTS_SHIFT   12u
#define ZK_LAYER_SEGMENTS_MASK    0xFu

#define ZK_MOD_DQPSK 0u
#define ZK_MOD_QPSK  1u
#define ZK_MOD_16QAM 2u
#define ZK_MOD_64QAM 3u
#define ZK_MOD_NONE  7u

#define ZK_RATE_1_2  0u
#define ZK_RATE_2_3  1u
#define ZK_RATE_3_4  2u
#define ZK_RATE_5_6  3u
#define ZK_RATE_7_8  4u
#define ZK_RATE_NONE 7u

#define ZK_MODE_1 0u
#define ZK_MODE_2 1u
#define ZK_MODE_3 2u

#define ZK_GI_1_4  0u
#define ZK_GI_1_8  1u
#define ZK_GI_1_16 2u
#define ZK_GI_1_32 3u

/* LOCK_HYSTERESIS */
#define ZK_HYST_GI_SHIFT     0u
#define ZK_HYST_OFFSET_SHIFT 4u
#define ZK_HYST_SP_SHIFT     8u
#define ZK_HYST_FRAME_SHIFT  12u
#define ZK_HYST_MASK         0xFu

/* TMCC_INFO */
#define ZK_TMCC_COUNTDOWN_MASK  0xFu
#define ZK_TMCC_ALARM           (1u << 4)
#define ZK_TMCC_PARTIAL         (1u << 5)
#define ZK_TMCC_NEXT_PARTIAL    (1u << 6)
#define ZK_TMCC_SYSTEM_SHIFT    8u
#define ZK_TMCC_SYSTEM_MASK     0x3u
#define ZK_TMCC_EPOCH_SHIFT     12u
#define ZK_TMCC_EPOCH_MASK      0xFu

/* TMCC_RAW_STATUS and AC_STATUS */
#define ZK_CAPTURE_VALID        (1u << 0)
#define ZK_CAPTURE_MISSED       (1u << 1)
#define ZK_AC_SYMBOL_SHIFT      8u
#define ZK_AC_SYMBOL_MASK       0xFFu
#define ZK_AC_COUNT_SHIFT       16u
#define ZK_AC_COUNT_MASK        0x1FFu

/* per-layer counters */
#define ZK_COUNT_RS_CORRECTED     0u
#define ZK_COUNT_RS_UNCORRECTABLE 1u
#define ZK_COUNT_TS_DROPPED       2u
#define ZK_COUNT_TS_LATE          3u

/* table identifiers */
#define ZK_TABLE_CARRIER_RAND 0u
#define ZK_TABLE_PILOT_POS    1u
#define ZK_TABLE_PILOT_REF    2u
#define ZK_TABLE_TDI_DELAY    3u
#define ZK_TABLE_QAM64_DELAY  4u
#define ZK_TABLE_DQPSK_MAP    5u
#define ZK_TABLE_TMCC_CODES   6u
#define ZK_TABLE_ED_SEED      7u
#define ZK_TABLE_SLOT_MAP     8u

/* table indices of the tables whose formats are fixed here */
#define ZK_TDI_DELAY_INDEX(mode, carrier) (512u * (mode) + (carrier))
#define ZK_TDI_DELAY_MASK                 0x7Fu
#define ZK_ED_SEED_MASK                   0x7FFFu
#define ZK_SLOT_MAP_INDEX(bank, slot)     (8192u * (bank) + (slot))
#define ZK_SLOT_MAP_LAYER_MASK            0x3u
#define ZK_SLOT_MAP_NULL                  3u

/* reset values */
#define ZK_CTRL_RESET              0x00000001u
#define ZK_IMPULSE_THRESHOLD_RESET 0x00000080u
#define ZK_SYNC_TOLERANCE_RESET    0x00000002u
#define ZK_LOCK_HYSTERESIS_RESET   0x00004444u
#define ZK_PATH_THRESHOLD_RESET    0x00000CD5u
#define ZK_TS_START_DELAY_RESET    0x00000010u

#endif
