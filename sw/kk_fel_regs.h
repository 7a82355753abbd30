#ifndef KK_FEL_REGS_H
#define KK_FEL_REGS_H

#include <stdint.h>

/* global registers */
#define KK_FEL_ID                    0x0000u
#define KK_FEL_VERSION               0x0001u
#define KK_FEL_BUILD                 0x0002u
#define KK_FEL_CONTROL               0x0004u
#define KK_FEL_UP_MODE               0x0005u
#define KK_FEL_STATUS_INTERVAL       0x0006u
#define KK_FEL_DL_CONTROL            0x0007u
#define KK_FEL_SCHED_STATUS          0x0008u
#define KK_FEL_DL_STATUS             0x0009u
#define KK_FEL_SEU_STATUS            0x000Au
#define KK_FEL_UP_CODE               0x000Bu
#define KK_FEL_UP_SWITCH             0x000Cu
#define KK_FEL_SUPPRESS_KEEP         0x000Du
#define KK_FEL_COUNTER_BASE          0x0010u
#define KK_FEL_SEU_BASE              0x0020u
#define KK_FEL_CHECK_CONTROL         0x0030u
#define KK_FEL_CHECK_PATTERN_HI      0x0031u
#define KK_FEL_CHECK_PATTERN_LO      0x0032u
#define KK_FEL_CHECK_MASK            0x0033u
#define KK_FEL_CHECK_STATUS          0x0034u
#define KK_FEL_CHECK_COUNTER_BASE    0x0038u
#define KK_FEL_CLKMON_CONTROL        0x0040u
#define KK_FEL_CLKMON_EDGE_REF       0x0041u
#define KK_FEL_CLKMON_EDGE_LIMIT     0x0042u
#define KK_FEL_CLKMON_OFFSET_REF     0x0043u
#define KK_FEL_CLKMON_OFFSET_LIMIT   0x0044u
#define KK_FEL_CLKMON_STATUS         0x0045u
#define KK_FEL_CLKMON_EDGE_PHASE     0x0046u
#define KK_FEL_CLKMON_EDGE_RANGE     0x0047u
#define KK_FEL_CLKMON_OFFSET         0x0048u
#define KK_FEL_CLKMON_OFFSET_RANGE   0x0049u
#define KK_FEL_CLKMON_HELD_WINDOW    0x004Au
#define KK_FEL_CLKMON_COMMAND        0x004Bu
#define KK_FEL_CLKMON_BIN_BASE       0x0050u
#define KK_FEL_CLKMON_COUNTER_BASE   0x0060u
#define KK_FEL_BCAST_CONTROL         0x0070u
#define KK_FEL_BCAST_BUNCH           0x0071u
#define KK_FEL_BCAST_LAUNCH          0x0072u
#define KK_FEL_BCAST_MASK_LOW        0x0073u
#define KK_FEL_BCAST_MASK_HIGH       0x0074u
#define KK_FEL_BCAST_START           0x0075u
#define KK_FEL_BCAST_STATUS          0x0076u
#define KK_FEL_BCAST_SENT            0x0077u
#define KK_FEL_BCAST_REFUSED         0x0078u
#define KK_FEL_BCAST_DATA_BASE       0x0080u
#define KK_FEL_CHANNEL_BASE          0x0100u
#define KK_FEL_CHANNEL_STRIDE        0x0010u

/* reset values */
#define KK_FEL_ID_VALUE              0x4B46u
#define KK_FEL_VERSION_VALUE         0x0105u
#define KK_FEL_CONTROL_RESET         0x0000u
#define KK_FEL_UP_MODE_RESET         0x0000u
#define KK_FEL_STATUS_INTERVAL_RESET 1024u
#define KK_FEL_DL_CONTROL_RESET      0x0000u
#define KK_FEL_SCHED_STATUS_RESET    0x0000u
#define KK_FEL_DL_STATUS_RESET       0x0000u
#define KK_FEL_SEU_STATUS_RESET      0x0000u
#define KK_FEL_UP_CODE_RESET         0x0000u
#define KK_FEL_UP_SWITCH_RESET       0x0000u
#define KK_FEL_SUPPRESS_KEEP_RESET   0x0000u
#define KK_FEL_CHECK_CONTROL_RESET   0x0000u
#define KK_FEL_CHECK_PATTERN_RESET   0x0000u
#define KK_FEL_CHECK_MASK_RESET      0x0000u
#define KK_FEL_CHECK_STATUS_RESET    0x0000u
#define KK_FEL_CLKMON_CONTROL_RESET  0x0000u
#define KK_FEL_CLKMON_EDGE_REF_RESET 0x0000u
#define KK_FEL_CLKMON_EDGE_LIMIT_RESET 4u
#define KK_FEL_CLKMON_OFFSET_REF_RESET 0x0000u
#define KK_FEL_CLKMON_OFFSET_LIMIT_RESET 36u
#define KK_FEL_CLKMON_STATUS_RESET   0x0000u
#define KK_FEL_BCAST_CONTROL_RESET   0x0001u
#define KK_FEL_BCAST_BUNCH_RESET     0x0000u
#define KK_FEL_BCAST_LAUNCH_RESET    0x0000u
#define KK_FEL_BCAST_MASK_RESET      0x0000u
#define KK_FEL_BCAST_STATUS_RESET    0x0000u
#define KK_FEL_BCAST_DATA_RESET      0x0000u
#define KK_FEL_COUNTER_RESET         0x0000u
#define KK_FEL_COUNTER_MAX           0xFFFFu

/* BUILD */
#define KK_FEL_BUILD_CHANNELS_SHIFT    0u
#define KK_FEL_BUILD_CHANNELS_MASK     0x003Fu
#define KK_FEL_BUILD_REGION_LOG2_SHIFT 8u
#define KK_FEL_BUILD_REGION_LOG2_MASK  0x0F00u

/* CONTROL, write one */
#define KK_FEL_CONTROL_CORE_RESET_SHIFT  0u
#define KK_FEL_CONTROL_CORE_RESET        0x0001u
#define KK_FEL_CONTROL_PRIO_RESET_SHIFT  1u
#define KK_FEL_CONTROL_PRIO_RESET        0x0002u
#define KK_FEL_CONTROL_ALARM_CLEAR_SHIFT 2u
#define KK_FEL_CONTROL_ALARM_CLEAR       0x0004u

/* UP_MODE */
#define KK_FEL_UP_MODE_SHIFT    0u
#define KK_FEL_UP_MODE_MASK     0x0003u
#define KK_FEL_UP_MODE_RECORDS  0u
#define KK_FEL_UP_MODE_PRBS     1u
#define KK_FEL_UP_MODE_LOOPBACK 2u

/* STATUS_INTERVAL, in frames */
#define KK_FEL_STATUS_INTERVAL_MASK 0xFFFFu
#define KK_FEL_STATUS_INTERVAL_MIN  64u

/* DL_CONTROL */
#define KK_FEL_DL_CONTROL_PRBS_CHECK_SHIFT 0u
#define KK_FEL_DL_CONTROL_PRBS_CHECK       0x0001u

/* SCHED_STATUS */
#define KK_FEL_SCHED_ACTIVE_CHANNEL_SHIFT 0u
#define KK_FEL_SCHED_ACTIVE_CHANNEL_MASK  0x001Fu
#define KK_FEL_SCHED_ACTIVE_VALID_SHIFT   5u
#define KK_FEL_SCHED_ACTIVE_VALID         0x0020u
#define KK_FEL_SCHED_SAVED_CHANNEL_SHIFT  8u
#define KK_FEL_SCHED_SAVED_CHANNEL_MASK   0x1F00u
#define KK_FEL_SCHED_SAVED_VALID_SHIFT    13u
#define KK_FEL_SCHED_SAVED_VALID          0x2000u
#define KK_FEL_SCHED_PRIO_RESET_SHIFT     14u
#define KK_FEL_SCHED_PRIO_RESET_PENDING   0x4000u

/* DL_STATUS */
#define KK_FEL_DL_STATUS_LOCKED_SHIFT 0u
#define KK_FEL_DL_STATUS_LOCKED       0x0001u
#define KK_FEL_DL_STATUS_OFFSET_SHIFT 1u
#define KK_FEL_DL_STATUS_OFFSET_MASK  0x00FEu

/* SEU_STATUS */
#define KK_FEL_SEU_STATUS_ALARM_SHIFT 0u
#define KK_FEL_SEU_STATUS_ALARM       0x0001u

/* UP_CODE, bit 0 read-write, bits 8 to 10 read-only */
#define KK_FEL_UP_CODE_STANDARD           0u
#define KK_FEL_UP_CODE_FEC8               1u
#define KK_FEL_UP_CODE_REQUESTED_SHIFT    0u
#define KK_FEL_UP_CODE_REQUESTED          0x0001u
#define KK_FEL_UP_CODE_IN_FORCE_SHIFT     8u
#define KK_FEL_UP_CODE_IN_FORCE           0x0100u
#define KK_FEL_UP_CODE_PENDING_SHIFT      9u
#define KK_FEL_UP_CODE_PENDING            0x0200u
#define KK_FEL_UP_CODE_PENDING_CODE_SHIFT 10u
#define KK_FEL_UP_CODE_PENDING_CODE       0x0400u
#define KK_FEL_UP_CODE_LEAD_FRAMES        16u

/* UP_SWITCH, switch frame of the pending change */
#define KK_FEL_UP_SWITCH_MASK 0xFFFFu

/* SUPPRESS_KEEP, leading payload bytes kept by zero suppression */
#define KK_FEL_SUPPRESS_KEEP_SHIFT 0u
#define KK_FEL_SUPPRESS_KEEP_MASK  0x0003u
#define KK_FEL_SUPPRESS_KEEP_MAX   3u

/* global counters, offsets from KK_FEL_COUNTER_BASE */
#define KK_FEL_CNT_DL_CORRECTED     0u
#define KK_FEL_CNT_DL_UNCORRECTABLE 1u
#define KK_FEL_CNT_SC_CRC           2u
#define KK_FEL_CNT_SC_ABORT         3u
#define KK_FEL_CNT_SC_DUPLICATE     4u
#define KK_FEL_CNT_SC_LOST          5u
#define KK_FEL_CNT_SRAM_SBE         6u
#define KK_FEL_CNT_SRAM_DED         7u
#define KK_FEL_CNT_DL_PRBS          8u
#define KK_FEL_CNT_WATCHDOG         9u
#define KK_FEL_CNT_ALIGN_RESYNC0    10u
#define KK_FEL_CNT_ALIGN_RESYNC1    11u
#define KK_FEL_CNT_ALIGN_RESYNC2    12u
#define KK_FEL_NUM_COUNTERS         13u

/* disagreement counters, offsets from KK_FEL_SEU_BASE */
#define KK_FEL_UNIT_INGEST  0u
#define KK_FEL_UNIT_BUFFER  1u
#define KK_FEL_UNIT_SCHED   2u
#define KK_FEL_UNIT_STAGE   3u
#define KK_FEL_UNIT_FRAMER  4u
#define KK_FEL_UNIT_ENCODER 5u
#define KK_FEL_UNIT_ALIGNER 6u
#define KK_FEL_UNIT_DECODER 7u
#define KK_FEL_UNIT_FC      8u
#define KK_FEL_UNIT_SC      9u
#define KK_FEL_UNIT_REGFILE 10u
#define KK_FEL_UNIT_MONITOR 11u
#define KK_FEL_UNIT_CHECK   12u
#define KK_FEL_UNIT_CLKMON  13u
#define KK_FEL_UNIT_BCAST   14u
#define KK_FEL_NUM_UNITS    15u

/* CHECK_CONTROL, shadow except the write-one bit 8 */
#define KK_FEL_CHECK_CONTROL_ENABLE_SHIFT       0u
#define KK_FEL_CHECK_CONTROL_ENABLE             0x0001u
#define KK_FEL_CHECK_CONTROL_SOURCE_SHIFT       1u
#define KK_FEL_CHECK_CONTROL_SOURCE_LOOPBACK    0x0002u
#define KK_FEL_CHECK_CONTROL_INJECT_EVERY_SHIFT 2u
#define KK_FEL_CHECK_CONTROL_INJECT_EVERY       0x0004u
#define KK_FEL_CHECK_CONTROL_PRBS_CHECK_SHIFT   3u
#define KK_FEL_CHECK_CONTROL_PRBS_CHECK         0x0008u
#define KK_FEL_CHECK_CONTROL_INJECT_ONCE_SHIFT  8u
#define KK_FEL_CHECK_CONTROL_INJECT_ONCE        0x0100u

/* CHECK_PATTERN_HI and CHECK_PATTERN_LO, bits 31:16 and 15:0 of the pattern */
#define KK_FEL_CHECK_PATTERN_HI_SHIFT 16u
#define KK_FEL_CHECK_PATTERN_MASK     0xFFFFu

/* CHECK_MASK, bit w selects word w of the frame */
#define KK_FEL_CHECK_MASK_WORDS 0x01FFu

/* CHECK_STATUS */
#define KK_FEL_CHECK_STATUS_LOCKED_SHIFT 0u
#define KK_FEL_CHECK_STATUS_LOCKED       0x0001u
#define KK_FEL_CHECK_STATUS_FEC8_SHIFT   1u
#define KK_FEL_CHECK_STATUS_FEC8         0x0002u
#define KK_FEL_CHECK_STATUS_ACTIVE_SHIFT 2u
#define KK_FEL_CHECK_STATUS_ACTIVE       0x0004u
#define KK_FEL_CHECK_STATUS_PHASE_SHIFT  4u
#define KK_FEL_CHECK_STATUS_PHASE_MASK   0x00F0u

/* check counters, offsets from KK_FEL_CHECK_COUNTER_BASE */
#define KK_FEL_CHECK_CNT_FRAMES        0u
#define KK_FEL_CHECK_CNT_HEADER        1u
#define KK_FEL_CHECK_CNT_CORRECTED     2u
#define KK_FEL_CHECK_CNT_SYMBOLS       3u
#define KK_FEL_CHECK_CNT_UNCORRECTABLE 4u
#define KK_FEL_CHECK_CNT_COMPARE       5u
#define KK_FEL_CHECK_CNT_PRBS          6u
#define KK_FEL_CHECK_CNT_LOCK_LOSS     7u
#define KK_FEL_CHECK_NUM_COUNTERS      8u

/* CLKMON_CONTROL, shadow */
#define KK_FEL_CLKMON_CONTROL_EDGE_ENABLE_SHIFT   0u
#define KK_FEL_CLKMON_CONTROL_EDGE_ENABLE         0x0001u
#define KK_FEL_CLKMON_CONTROL_OFFSET_ENABLE_SHIFT 1u
#define KK_FEL_CLKMON_CONTROL_OFFSET_ENABLE       0x0002u
#define KK_FEL_CLKMON_CONTROL_EXP_SHIFT           4u
#define KK_FEL_CLKMON_CONTROL_EXP_MASK            0x00F0u

/* CLKMON_COMMAND, write one */
#define KK_FEL_CLKMON_COMMAND_RELEASE_SHIFT     0u
#define KK_FEL_CLKMON_COMMAND_RELEASE           0x0001u
#define KK_FEL_CLKMON_COMMAND_ALARM_CLEAR_SHIFT 1u
#define KK_FEL_CLKMON_COMMAND_ALARM_CLEAR       0x0002u

/* references and limits, with the largest value stored */
#define KK_FEL_CLKMON_EDGE_REF_MASK     0x000Fu
#define KK_FEL_CLKMON_EDGE_REF_MAX      8u
#define KK_FEL_CLKMON_EDGE_LIMIT_MASK   0x0007u
#define KK_FEL_CLKMON_EDGE_LIMIT_MAX    4u
#define KK_FEL_CLKMON_OFFSET_REF_MASK   0x007Fu
#define KK_FEL_CLKMON_OFFSET_REF_MAX    71u
#define KK_FEL_CLKMON_OFFSET_LIMIT_MASK 0x003Fu
#define KK_FEL_CLKMON_OFFSET_LIMIT_MAX  36u

/* CLKMON_STATUS */
#define KK_FEL_CLKMON_STATUS_EDGE_ALARM         0x0001u
#define KK_FEL_CLKMON_STATUS_OFFSET_ALARM       0x0002u
#define KK_FEL_CLKMON_STATUS_FAULT_ALARM        0x0004u
#define KK_FEL_CLKMON_STATUS_HELD               0x0008u
#define KK_FEL_CLKMON_STATUS_SETTLED_VALID      0x0010u
#define KK_FEL_CLKMON_STATUS_EDGE_RANGE_VALID   0x0020u
#define KK_FEL_CLKMON_STATUS_OFFSET_RANGE_VALID 0x0040u
#define KK_FEL_CLKMON_STATUS_OFFSET_VALID       0x0080u
#define KK_FEL_CLKMON_STATUS_HELD_EXP_SHIFT     12u
#define KK_FEL_CLKMON_STATUS_HELD_EXP_MASK      0xF000u

/* CLKMON_EDGE_PHASE and CLKMON_EDGE_RANGE, differences in four-bit two's complement */
#define KK_FEL_CLKMON_EDGE_DIFF_SHIFT    0u
#define KK_FEL_CLKMON_EDGE_DIFF_MASK     0x000Fu
#define KK_FEL_CLKMON_EDGE_CYCLE_SHIFT   4u
#define KK_FEL_CLKMON_EDGE_CYCLE_MASK    0x00F0u
#define KK_FEL_CLKMON_EDGE_SETTLED_SHIFT 8u
#define KK_FEL_CLKMON_EDGE_SETTLED_MASK  0x0F00u
#define KK_FEL_CLKMON_EDGE_MIN_SHIFT     0u
#define KK_FEL_CLKMON_EDGE_MAX_SHIFT     8u

/* CLKMON_OFFSET and CLKMON_OFFSET_RANGE, differences in seven-bit two's complement */
#define KK_FEL_CLKMON_OFFSET_DIFF_SHIFT 0u
#define KK_FEL_CLKMON_OFFSET_DIFF_MASK  0x007Fu
#define KK_FEL_CLKMON_OFFSET_LAST_SHIFT 8u
#define KK_FEL_CLKMON_OFFSET_LAST_MASK  0x7F00u
#define KK_FEL_CLKMON_OFFSET_MIN_SHIFT  0u
#define KK_FEL_CLKMON_OFFSET_MAX_SHIFT  8u

/* histogram bins, offsets from KK_FEL_CLKMON_BIN_BASE */
#define KK_FEL_CLKMON_BINS 9u

/* clock-phase counters, offsets from KK_FEL_CLKMON_COUNTER_BASE */
#define KK_FEL_CLKMON_CNT_MISSING        0u
#define KK_FEL_CLKMON_CNT_DOUBLED        1u
#define KK_FEL_CLKMON_CNT_EARLY          2u
#define KK_FEL_CLKMON_CNT_EDGE_CHANGES   3u
#define KK_FEL_CLKMON_CNT_OFFSET_CHANGES 4u
#define KK_FEL_CLKMON_CNT_WINDOWS_LOST   5u
#define KK_FEL_CLKMON_NUM_COUNTERS       6u

/* BCAST_CONTROL, refused while the broadcast is busy */
#define KK_FEL_BCAST_CONTROL_LENGTH_SHIFT 0u
#define KK_FEL_BCAST_CONTROL_LENGTH_MASK  0x003Fu
#define KK_FEL_BCAST_CONTROL_REPEAT_SHIFT 8u
#define KK_FEL_BCAST_CONTROL_REPEAT_MASK  0x0F00u
#define KK_FEL_BCAST_CONTROL_MODE_SHIFT   12u
#define KK_FEL_BCAST_CONTROL_AT_BUNCH     0x1000u
#define KK_FEL_BCAST_LENGTH_MAX           32u
#define KK_FEL_BCAST_REPEAT_MAX           15u

/* BCAST_BUNCH and BCAST_LAUNCH */
#define KK_FEL_BCAST_BUNCH_MASK  0x0FFFu
#define KK_FEL_BCAST_LAUNCH_MASK 0x000Fu
#define KK_FEL_BCAST_LAUNCH_MAX  8u

/* BCAST_START, write one */
#define KK_FEL_BCAST_START_GO_SHIFT    0u
#define KK_FEL_BCAST_START_GO          0x0001u
#define KK_FEL_BCAST_START_ABORT_SHIFT 1u
#define KK_FEL_BCAST_START_ABORT       0x0002u

/* BCAST_STATUS */
#define KK_FEL_BCAST_STATUS_BUSY_SHIFT    0u
#define KK_FEL_BCAST_STATUS_BUSY          0x0001u
#define KK_FEL_BCAST_STATUS_WAITING_SHIFT 1u
#define KK_FEL_BCAST_STATUS_WAITING       0x0002u
#define KK_FEL_BCAST_STATUS_ABORTED_SHIFT 2u
#define KK_FEL_BCAST_STATUS_ABORTED       0x0004u

/* BCAST_DATA k, buffer byte 2k in bits 15:8 and byte 2k + 1 in bits 7:0 */
#define KK_FEL_BCAST_DATA_WORDS     16u
#define KK_FEL_BCAST_DATA_HIGH_SHIFT 8u

/* channel registers, offsets from the channel's base */
#define KK_FEL_CH_CONTROL        0x0u
#define KK_FEL_CH_STATUS         0x1u
#define KK_FEL_CH_BURST_ACTIVE   0x2u
#define KK_FEL_CH_COUNT_ACTIVE   0x3u
#define KK_FEL_CH_COUNT_SHADOW   0x4u
#define KK_FEL_CH_BURST_SHADOW   0x5u
#define KK_FEL_CH_OVERFLOWS      0x6u
#define KK_FEL_CH_BAD_PACKETS    0x7u
#define KK_FEL_CH_DROPPED        0x8u
#define KK_FEL_CH_READ_POINTER   0x9u
#define KK_FEL_CH_COMMIT_POINTER 0xAu
#define KK_FEL_CH_SUPPRESSED     0xBu

#define KK_FEL_CH_CONTROL_RESET 0x0001u
#define KK_FEL_CH_BURST_RESET   128u
#define KK_FEL_CH_COUNT_RESET   1u
#define KK_FEL_CH_BURST_MAX     128u

/* CH_CONTROL */
#define KK_FEL_CH_CONTROL_ENABLE_SHIFT   0u
#define KK_FEL_CH_CONTROL_ENABLE         0x0001u
#define KK_FEL_CH_CONTROL_RESET_SHIFT    1u
#define KK_FEL_CH_CONTROL_CHANNEL_RESET  0x0002u
#define KK_FEL_CH_CONTROL_SUPPRESS_SHIFT 2u
#define KK_FEL_CH_CONTROL_SUPPRESS       0x0004u

/* CH_STATUS */
#define KK_FEL_CH_STATUS_PENDING_SHIFT       0u
#define KK_FEL_CH_STATUS_PENDING             0x0001u
#define KK_FEL_CH_STATUS_OVERFLOW_SHIFT      1u
#define KK_FEL_CH_STATUS_OVERFLOW            0x0002u
#define KK_FEL_CH_STATUS_IN_TRANSFER_SHIFT   2u
#define KK_FEL_CH_STATUS_IN_TRANSFER         0x0004u
#define KK_FEL_CH_STATUS_RESET_PENDING_SHIFT 3u
#define KK_FEL_CH_STATUS_RESET_PENDING       0x0008u

/* BURST and COUNT fields */
#define KK_FEL_CH_BURST_MASK 0x00FFu
#define KK_FEL_CH_COUNT_MASK 0x00FFu

/* slow-control request words */
#define KK_FEL_SC_IDLE          0x0000u
#define KK_FEL_SC_START_TAG     0xAu
#define KK_FEL_SC_TAG_SHIFT     12u
#define KK_FEL_SC_CMD_SHIFT     8u
#define KK_FEL_SC_CMD_MASK      0x0F00u
#define KK_FEL_SC_SEQ_MASK      0x00FFu
#define KK_FEL_SC_CMD_WRITE     0x1u
#define KK_FEL_SC_CMD_READ      0x2u
#define KK_FEL_SC_REQUEST_WORDS 4u

/* priority messages */
#define KK_FEL_MSG_REPLY          0x01u
#define KK_FEL_MSG_STATUS         0x02u
#define KK_FEL_MSG_DAMAGED        0x00u
#define KK_FEL_MSG_ANNOUNCE       0x03u
#define KK_FEL_MSG_REPLY_BYTES    8u
#define KK_FEL_MSG_STATUS_BYTES   7u
#define KK_FEL_MSG_ANNOUNCE_BYTES 6u
#define KK_FEL_MSG_DAMAGED_BYTES  8u
#define KK_FEL_PRIO_QUEUE_DEPTH   6u
#define KK_FEL_REPLY_OK           0x00u
#define KK_FEL_REPLY_BAD_ADDRESS  0x01u
#define KK_FEL_REPLY_BUSY         0x02u
#define KK_FEL_REPLY_RANGE        0x03u

/* status message flags, byte 4 */
#define KK_FEL_STATUS_FLAG_LOCKED       0x01u
#define KK_FEL_STATUS_FLAG_ALARM        0x02u
#define KK_FEL_STATUS_FLAG_FEC8         0x04u
#define KK_FEL_STATUS_FLAG_PENDING      0x08u
#define KK_FEL_STATUS_FLAG_PENDING_FEC8 0x10u
#define KK_FEL_STATUS_FLAG_CLOCK_ALARM  0x20u

/* uplink frame and record stream */
#define KK_FEL_UP_HEADER              0xF628u
#define KK_FEL_UP_PAYLOAD_BYTES       26u
#define KK_FEL_UP_FRAME_BYTES         36u
#define KK_FEL_UP_RS_N                17u
#define KK_FEL_UP_RS_K                13u
#define KK_FEL_UP_SCRAMBLER_TAP_LONG  58u
#define KK_FEL_UP_SCRAMBLER_TAP_SHORT 39u
#define KK_FEL_GF_POLY                0x11Du
#define KK_FEL_REC_IDLE               0u
#define KK_FEL_REC_DATA               1u
#define KK_FEL_REC_MARKER             2u
#define KK_FEL_REC_PRIO               3u
#define KK_FEL_REC_KIND_SHIFT         6u
#define KK_FEL_REC_START_FLAG         0x20u
#define KK_FEL_REC_CHANNEL_MASK       0x1Fu
#define KK_FEL_MARK_DED               0x01u
#define KK_FEL_MARK_CHANNEL_RESET     0x02u
#define KK_FEL_MARK_CORE_RESET        0x03u
#define KK_FEL_MARK_RING_DED          0x04u

/* downlink frame */
#define KK_FEL_DL_HEADER              0xE4u
#define KK_FEL_DL_FRAME_BITS          72u
#define KK_FEL_DL_RS_N                8u
#define KK_FEL_DL_RS_K                6u
#define KK_FEL_DL_SCRAMBLER_TAP_LONG  23u
#define KK_FEL_DL_SCRAMBLER_TAP_SHORT 18u

/* fast command bits */
#define KK_FEL_FC_L1A        0x01u
#define KK_FEL_FC_BC0        0x02u
#define KK_FEL_FC_ECR        0x04u
#define KK_FEL_FC_OCR        0x08u
#define KK_FEL_FC_CALIB      0x10u
#define KK_FEL_FC_USER_SHIFT 5u
#define KK_FEL_FC_USER_MASK  0xE0u

/* CRCs, MSB first, no reflection, no final inversion */
#define KK_FEL_CRC8_POLY  0x07u
#define KK_FEL_CRC8_INIT  0xFFu
#define KK_FEL_CRC16_POLY 0x1021u
#define KK_FEL_CRC16_INIT 0xFFFFu

/* front-end packets */
#define KK_FEL_FE_IDLE 0x00u

static inline uint16_t kk_fel_ch_addr(unsigned channel, unsigned offset)
{
    return (uint16_t)(KK_FEL_CHANNEL_BASE + KK_FEL_CHANNEL_STRIDE * channel + offset);
}

static inline uint16_t kk_fel_counter_addr(unsigned index)
{
    return (uint16_t)(KK_FEL_COUNTER_BASE + index);
}

static inline uint16_t kk_fel_seu_addr(unsigned unit)
{
    return (uint16_t)(KK_FEL_SEU_BASE + unit);
}

static inline uint16_t kk_fel_check_counter_addr(unsigned index)
{
    return (uint16_t)(KK_FEL_CHECK_COUNTER_BASE + index);
}

static inline uint8_t kk_fel_crc8(uint8_t crc, uint8_t data)
{
    unsigned value = (unsigned)(crc ^ data);

    for (int bit = 0; bit < 8; bit++) {
        value = (value & 0x80u) ? (value << 1) ^ KK_FEL_CRC8_POLY : (value << 1);
    }
    return (uint8_t)value;
}

/* the four words of a request: start, address, data and check */
static inline void kk_fel_sc_request(uint16_t words[KK_FEL_SC_REQUEST_WORDS], unsigned cmd,
                                     uint8_t seq, uint16_t addr, uint16_t data)
{
    uint8_t crc = KK_FEL_CRC8_INIT;

    words[0] = (uint16_t)((KK_FEL_SC_START_TAG << KK_FEL_SC_TAG_SHIFT) |
                          ((cmd & 0xFu) << KK_FEL_SC_CMD_SHIFT) | seq);
    words[1] = addr;
    words[2] = data;

    for (int i = 0; i < 3; i++) {
        crc = kk_fel_crc8(crc, (uint8_t)(words[i] >> 8));
        crc = kk_fel_crc8(crc, (uint8_t)words[i]);
    }
    words[3] = crc;
}

#endif
