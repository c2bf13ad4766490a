/* Novara-SPS register map */

#ifndef NSP_REGS_H
#define NSP_REGS_H

#include <stdint.h>

/* Identification and control */
#define NSP_REG_ID                 0x0000u
#define NSP_REG_VERSION            0x0004u
#define NSP_REG_CONTROL            0x0008u
#define NSP_REG_STATUS             0x000Cu

/* Shadowed run-time configuration, applied at the frame boundary after COMMIT */
#define NSP_REG_MODE               0x0010u
#define NSP_REG_FRAME_GRAINS       0x0014u
#define NSP_REG_FAR_SHIFT          0x0018u
#define NSP_REG_RFI_CLIP           0x001Cu
#define NSP_REG_RFI_SHIFT          0x0020u
#define NSP_REG_RFI_SPREAD         0x0024u
#define NSP_REG_RFI_MASK           0x0028u
#define NSP_REG_CAND_THRESHOLD     0x002Cu
#define NSP_REG_TRIG_THRESHOLD     0x0030u
#define NSP_REG_MIN_COUNT          0x0034u
#define NSP_REG_LINK               0x0038u
#define NSP_REG_LINK_WIDTH         0x003Cu
#define NSP_REG_NOISE_VAR_SEED     0x0040u
#define NSP_REG_NOISE_MEAN_SEED    0x0044u
#define NSP_REG_TRIG_HOLDOFF       0x0048u
#define NSP_REG_DUMP_WINDOW        0x004Cu
#define NSP_REG_DATA_BASE_LOW      0x0050u
#define NSP_REG_DATA_BASE_HIGH     0x0054u
#define NSP_REG_BEAM_STRIDE_LOW    0x0058u
#define NSP_REG_BEAM_STRIDE_HIGH   0x005Cu

/* Beam enables, one bit per beam, shadowed */
#define NSP_REG_BEAM_ENABLE(word)  (0x0060u + 4u * (uint32_t)(word))
#define NSP_BEAM_ENABLE_WORDS      8u

/* Beam state access */
#define NSP_REG_BEAM_SELECT        0x0080u
#define NSP_REG_BEAM_STATE         0x0084u
#define NSP_REG_BEAM_COMMAND       0x0088u
#define NSP_REG_BEAM_PRIME_START   0x008Cu

/* Fault handling limits */
#define NSP_REG_STALL_GRAINS       0x0090u
#define NSP_REG_QUAR_GRAINS        0x0094u
#define NSP_REG_ERR_LIMIT          0x0098u
#define NSP_REG_LOG_SPAN_MAX       0x009Cu
#define NSP_REG_FLUSH_TIMEOUT      0x00A0u
#define NSP_REG_SCRUB_INTERVAL     0x00A4u
#define NSP_REG_SCRUB_WORDS        0x00A8u

/* Host ring */
#define NSP_REG_RING_BASE_LOW      0x00B0u
#define NSP_REG_RING_BASE_HIGH     0x00B4u
#define NSP_REG_RING_SIZE          0x00B8u
#define NSP_REG_RING_READ_INDEX    0x00BCu
#define NSP_REG_RING_WRITE_INDEX   0x00C0u
#define NSP_REG_RING_STATUS        0x00C4u
#define NSP_REG_RING_RETRIES       0x00C8u

/* Interrupts */
#define NSP_REG_IRQ_STATUS         0x00D0u
#define NSP_REG_IRQ_ENABLE         0x00D4u
#define NSP_REG_IRQ_RAW            0x00D8u

/* Error log queue */
#define NSP_REG_LOG_LEVEL          0x00E0u
#define NSP_REG_LOG_WORD0          0x00E4u
#define NSP_REG_LOG_WORD1          0x00E8u
#define NSP_REG_LOG_WORD2          0x00ECu
#define NSP_REG_LOG_WORD3          0x00F0u
#define NSP_REG_LOG_POP            0x00F4u
#define NSP_REG_LOG_OVERFLOW       0x00F8u
#define NSP_REG_LOG_CLOSE          0x00FCu

/* Table windows */
#define NSP_REG_PLAN_ADDRESS       0x0100u
#define NSP_REG_PLAN_DATA          0x0104u
#define NSP_REG_MASK_ADDRESS       0x0108u
#define NSP_REG_MASK_DATA          0x010Cu
#define NSP_REG_COUNTER_SELECT     0x0110u
#define NSP_REG_COUNTER_DATA       0x0114u

/* Identification values */
#define NSP_ID_VALUE               0x4E535053u
#define NSP_VERSION_VALUE          0x00010000u

/* CONTROL fields */
#define NSP_CONTROL_COMMIT         (1u << 0)

/* STATUS fields */
#define NSP_STATUS_INIT_DONE       (1u << 0)
#define NSP_STATUS_COMMIT_PENDING  (1u << 1)
#define NSP_STATUS_COMMIT_BLOCKED  (1u << 2)
#define NSP_STATUS_EPOCH_LSB       4u
#define NSP_STATUS_EPOCH_MASK      (0x3u << NSP_STATUS_EPOCH_LSB)
#define NSP_STATUS_PLAN_BUSY_LSB   8u
#define NSP_STATUS_PLAN_BUSY_MASK  (0x3u << NSP_STATUS_PLAN_BUSY_LSB)
#define NSP_STATUS_EPOCH_BUSY_LSB  12u
#define NSP_STATUS_EPOCH_BUSY_MASK (0xFu << NSP_STATUS_EPOCH_BUSY_LSB)

/* RFI_SHIFT fields */
#define NSP_RFI_SETTLE_LSB         16u
#define NSP_RFI_SETTLE_MASK        (0xFu << NSP_RFI_SETTLE_LSB)

/* NOISE_MEAN_SEED fields */
#define NSP_NOISE_SHIFT_LSB        16u
#define NSP_NOISE_SHIFT_MASK       (0xFFu << NSP_NOISE_SHIFT_LSB)
#define NSP_NOISE_SETTLE_LSB       24u
#define NSP_NOISE_SETTLE_MASK      (0xFu << NSP_NOISE_SETTLE_LSB)

/* MODE fields */
#define NSP_MODE_BEAMS_LSB         0u
#define NSP_MODE_CHANNELS_LSB      4u
#define NSP_MODE_DELAY_LSB         8u
#define NSP_MODE_SPAN_LSB          12u
#define NSP_MODE_PLAN_BANK         (1u << 16)
#define NSP_MODE_LOG2_MASK         0xFu
#define NSP_MODE_SPAN_MASK         0x3u

/* MODE span codes */
#define NSP_SPAN_8                 0u
#define NSP_SPAN_16                1u
#define NSP_SPAN_32                2u

/* Second fields of two-field registers */
#define NSP_HIGH_HALF_LSB          16u
#define NSP_RFI_SPREAD_SHIFT_LSB   8u
#define NSP_RFI_MASK_HOLD_LSB      8u

/* Memory addresses are beat aligned */
#define NSP_ADDR_LOW_MASK          0xFFFFFFC0u
#define NSP_ADDR_HIGH_MASK         0xFFu

/* PLAN_ADDRESS fields. Each PLAN_DATA access advances the word, carrying into the entry, and the
   last entry wraps to entry 0 of the same bank. */
#define NSP_PLAN_WORD_LSB          0u
#define NSP_PLAN_WORD_MASK         0x3u
#define NSP_PLAN_INDEX_LSB         2u
#define NSP_PLAN_BANK              (1u << 16)
#define NSP_PLAN_WORDS             4u

/* COUNTER_SELECT fields */
#define NSP_COUNTER_BEAM_LSB       0u
#define NSP_COUNTER_INDEX_LSB      16u
#define NSP_COUNTER_INDEX_MASK     0xFFu

/* RING_STATUS fields. Write NSP_RING_FAULT to set the ring up again only while it reads 1. */
#define NSP_RING_FAULT             (1u << 0)

/* BEAM_STATE values */
#define NSP_BEAM_OFF               0u
#define NSP_BEAM_PRIME             1u
#define NSP_BEAM_RUN               2u
#define NSP_BEAM_QUARANTINE        3u
#define NSP_BEAM_REJOIN            4u

/* BEAM_COMMAND operations */
#define NSP_BEAM_COMMAND_NONE       0u
#define NSP_BEAM_COMMAND_QUARANTINE 1u
#define NSP_BEAM_COMMAND_RELEASE    2u

/* Interrupt sources */
#define NSP_IRQ_LOG_NOT_EMPTY      (1u << 0)
#define NSP_IRQ_LOG_OVERFLOW       (1u << 1)
#define NSP_IRQ_RING_FAULT         (1u << 2)
#define NSP_IRQ_QUARANTINE         (1u << 3)
#define NSP_IRQ_CAND_OVERFLOW      (1u << 4)
#define NSP_IRQ_INIT_DONE          (1u << 5)
#define NSP_IRQ_COMMIT_DONE        (1u << 6)
#define NSP_NUM_IRQ                7u

/* LOG_CLOSE: write to close every open entry, reads 1 until all have reached the queue */
#define NSP_LOG_CLOSE_START        (1u << 0)

/* LOG_WORD fields */
#define NSP_LOG_KIND_LSB           0u
#define NSP_LOG_KIND_MASK          0x1Fu
#define NSP_LOG_UNIT_LSB           8u
#define NSP_LOG_UNIT_MASK          0xFu
#define NSP_LOG_BEAM_LSB           16u
#define NSP_LOG_BEAM_MASK          0xFFFFu
#define NSP_LOG_DETAIL_LSB         0u
#define NSP_LOG_DETAIL_MASK        0xFFFFu
#define NSP_LOG_COUNT_LSB          16u
#define NSP_LOG_COUNT_MASK         0xFFFFu
#define NSP_LOG_DEPTH              64u

/* Open-entry store key: pair x beams + beam, then one key per beam-0 pair */
#define NSP_LOG_BEAM_PAIRS         32u
#define NSP_LOG_PLAIN_PAIRS        2u

/* Detail of errors in the control unit's own RAMs */
#define NSP_RAM_DETAIL_TABLE_LSB   14u
#define NSP_RAM_TABLE_PLAN0        0u
#define NSP_RAM_TABLE_PLAN1        1u
#define NSP_RAM_TABLE_MASK         2u
#define NSP_RAM_TABLE_LOG          3u
#define NSP_RAM_DETAIL_MASK_RAM_LSB 12u

/* Scrub finds: word address in LOG_WORD1 and LOG_WORD2, RAM number in the detail */
#define NSP_SCRUB_RAM_CTRL_PLAN0    0u
#define NSP_SCRUB_RAM_CTRL_PLAN1    2u
#define NSP_SCRUB_RAM_CTRL_MASK     4u
#define NSP_SCRUB_RAM_CTRL_LOG      7u
#define NSP_SCRUB_RAM_CTRL_LOG_COPY 8u
#define NSP_SCRUB_RAM_RFI_SPAN0     32u

/* Far-history read errors of nsp_mem: detail fields, span D x 2^level / 8 grains */
#define NSP_MEM_DETAIL_CLIENT_LSB  12u
#define NSP_MEM_DETAIL_LEVEL_LSB   14u
#define NSP_MEM_CLIENT_FAR         0u

/* Error units */
#define NSP_UNIT_INGEST            0u
#define NSP_UNIT_RFI               1u
#define NSP_UNIT_LADDER            2u
#define NSP_UNIT_NEAR              3u
#define NSP_UNIT_FAR               4u
#define NSP_UNIT_MEM               5u
#define NSP_UNIT_BOXCAR            6u
#define NSP_UNIT_CLUSTER           7u
#define NSP_UNIT_CAND              8u
#define NSP_UNIT_CTRL              9u

/* Error kinds */
#define NSP_ERR_CRC                0u
#define NSP_ERR_HEADER             1u
#define NSP_ERR_LENGTH             2u
#define NSP_ERR_SEQ_JUMP           3u
#define NSP_ERR_DUPLICATE          4u
#define NSP_ERR_LATE               5u
#define NSP_ERR_GAP                6u
#define NSP_ERR_STALL              7u
#define NSP_ERR_CORRECTABLE        8u
#define NSP_ERR_UNCORRECTABLE      9u
#define NSP_ERR_READ_RESPONSE      10u
#define NSP_ERR_WRITE_RESPONSE     11u
#define NSP_ERR_REGION             12u
#define NSP_ERR_RING_WRITE         13u
#define NSP_ERR_CAND_OVERFLOW      14u
#define NSP_ERR_TRIGGER_OVERFLOW   15u
#define NSP_ERR_LOG_OVERFLOW       16u
#define NSP_ERR_PREFIX_RESTART     17u
#define NSP_ERR_SCRUB_CORRECTABLE  18u
#define NSP_ERR_SCRUB_UNCORRECTABLE 19u

/* Counter window indexes */
#define NSP_COUNT_RECEIVED          0u
#define NSP_COUNT_FLAGGED_GAP       1u
#define NSP_COUNT_FLAGGED_REJECT    2u
#define NSP_COUNT_FLAGGED_SHORT     3u
#define NSP_COUNT_FLAGGED_OFF       4u
#define NSP_COUNT_FLAGGED_QUAR      5u
#define NSP_COUNT_DUPLICATE         6u
#define NSP_COUNT_LATE              7u
#define NSP_COUNT_CRC_FAIL          8u
#define NSP_COUNT_HEADER_FAIL       9u
#define NSP_COUNT_DROPPED_OFF       10u
#define NSP_COUNT_EXCISED           16u
#define NSP_COUNT_MASKED            17u
#define NSP_COUNT_SATURATED         32u
#define NSP_COUNT_MIN_COUNT_MISS    48u
#define NSP_COUNT_CAND_OVERFLOW     64u
#define NSP_COUNT_TRIGGER_OVERFLOW  65u
#define NSP_COUNT_TRIGGER_HOLDOFF   66u
#define NSP_COUNT_CANDIDATES        67u
#define NSP_COUNT_TRIGGERS          68u

/* Reset values */
#define NSP_MODE_RESET             0x00000660u
#define NSP_FRAME_GRAINS_RESET     16u
#define NSP_STALL_GRAINS_RESET     8u
#define NSP_QUAR_GRAINS_RESET      64u
#define NSP_ERR_LIMIT_RESET        16u
#define NSP_LOG_SPAN_MAX_RESET     16u
#define NSP_FLUSH_TIMEOUT_RESET    0x00100000u
#define NSP_SCRUB_INTERVAL_RESET   0x00001000u
#define NSP_RING_RETRIES_RESET     4u

#endif
