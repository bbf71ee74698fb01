/* Krafla-RDC register map and host formats */
#ifndef KR_RDC_REGS_H
#define KR_RDC_REGS_H

#include <stdint.h>

/* Host domain */
#define KR_ID                 0x000u
#define KR_HOST_STATUS        0x004u
#define KR_IRQ_STATUS         0x008u
#define KR_IRQ_ENABLE         0x00Cu
#define KR_CNT_CMD            0x010u
#define KR_CNT_CPL            0x014u
#define KR_CNT_IN_DROP        0x018u
#define KR_CNT_OUT_CUT        0x01Cu

#define KR_ID_VALUE           0x4B520100u

#define KR_HOST_STATUS_CH_DOWN   (1u << 0)
#define KR_HOST_STATUS_IN_DROP   (1u << 1)

#define KR_IRQ_CPL            (1u << 0)
#define KR_IRQ_CH_ERROR       (1u << 1)
#define KR_IRQ_CH_DOWN        (1u << 2)
#define KR_IRQ_OUT_CUT        (1u << 3)
#define KR_IRQ_IN_DROP        (1u << 4)

/* Channel domain */
#define KR_CH_CTRL            0x100u
#define KR_CH_STATUS          0x104u
#define KR_ERR_STATUS         0x108u
#define KR_DRIVE_KEY_LO       0x10Cu
#define KR_DRIVE_KEY_HI       0x110u
#define KR_CNT_GATE_IGNORED   0x114u
#define KR_CNT_FLUSHED        0x118u
#define KR_CNT_EPOCH_DROP     0x11Cu
#define KR_CNT_SECTORS        0x120u
#define KR_ZONE_FREQ(zone)    (0x140u + 4u * (uint32_t)(zone))

#define KR_ZONE_FREQ_VALUE(v)      ((v) & 0x3FFFFu)
#define KR_ZONE_FREQ_KNOWN         (1u << 31)

#define KR_CH_CTRL_QUEUE_RESTART   (1u << 0)

#define KR_CH_STATUS_HALTED        (1u << 0)
#define KR_CH_STATUS_ENTRIES(v)    (((v) >> 4) & 0x1Fu)
#define KR_CH_STATUS_RECEIVING     (1u << 12)
#define KR_CH_STATUS_WRITING       (1u << 13)
#define KR_CH_STATUS_REPLAYING     (1u << 14)
#define KR_CH_STATUS_EPOCH(v)      (((v) >> 16) & 0x3u)

#define KR_ERR_GATE_EMPTY     (1u << 0)
#define KR_ERR_GATE_TYPE      (1u << 1)
#define KR_ERR_GATE_CONFLICT  (1u << 2)
#define KR_ERR_OVERFLOW       (1u << 3)
#define KR_ERR_BAD_COMMAND    (1u << 4)
#define KR_ERR_WRITE_UNDERRUN (1u << 5)
#define KR_ERR_WRITE_SHORT    (1u << 6)
#define KR_ERR_HALTED         (1u << 7)

/* Zone profiles, eight of them */
#define KR_PROFILE(zone)      (0x400u + 0x80u * (uint32_t)(zone))
#define KR_PRF_FIR_TAP(n)     (0x00u + 4u * (uint32_t)(n))
#define KR_PRF_TARGET         0x40u
#define KR_PRF_TARGET4        0x44u
#define KR_PRF_AGC            0x48u
#define KR_PRF_BASELINE       0x4Cu
#define KR_PRF_TIMING_ACQ     0x50u
#define KR_PRF_TIMING_TRK     0x54u
#define KR_PRF_ASPERITY       0x58u
#define KR_PRF_PRECOMP_LO     0x5Cu
#define KR_PRF_PRECOMP_HI     0x60u
#define KR_PRF_LLR_SCALE      0x64u
#define KR_PRF_DECODE         0x68u

#define KR_TIMING_ACQ(kp_shift, ki_shift, detect, bits) \
  (((uint32_t)(kp_shift) & 0xFu) | (((uint32_t)(ki_shift) & 0xFu) << 4) | \
   (((uint32_t)(detect) & 0xFFu) << 8) | (((uint32_t)(bits) & 0xFFFu) << 16))
#define KR_TIMING_ACQ_RESET   0x00806495u

#define KR_DECODE(global_iters, local_iters, deadline) \
  (((uint32_t)(global_iters) & 0x3u) | (((uint32_t)(local_iters) & 0x7u) << 4) | \
   (((uint32_t)(deadline) & 0x7u) << 8))

/* Adaptation and statistics */
#define KR_ADAPT_BASE         0x800u

/* Command descriptor, first beat of a command packet (little-endian words) */
enum kr_opcode {
  KR_OP_READ = 1,
  KR_OP_WRITE = 2,
  KR_OP_REDECODE = 3
};

struct kr_descriptor {
  uint32_t word0;   /* [3:0] opcode, [4] capture, [10:8] zone, [31:16] command ID */
  uint32_t lba_lo;  /* LBA[31:0] */
  uint32_t lba_hi;  /* [15:0] LBA[47:32], rest reserved */
  uint32_t reserved;
};

#define KR_DESC_WORD0(op, capture, zone, id) \
  (((uint32_t)(op) & 0xFu) | (((uint32_t)(capture) & 1u) << 4) | \
   (((uint32_t)(zone) & 0x7u) << 8) | (((uint32_t)(id) & 0xFFFFu) << 16))

/* Status beat, first beat of a completion packet */
enum kr_status {
  KR_ST_OK = 0,
  KR_ST_DECODE_FAIL = 1,
  KR_ST_CRC_FAIL = 2,
  KR_ST_TAG_MISMATCH = 3,
  KR_ST_SYNC_LOST = 4,
  KR_ST_DEADLINE = 5,
  KR_ST_WRITE_UNDERRUN = 6,
  KR_ST_WRITE_SHORT = 7,
  KR_ST_BAD_COMMAND = 8,
  KR_ST_FLUSHED = 9
};

struct kr_status_beat {
  uint32_t word0;   /* [15:0] ID, [19:16] opcode, [23:20] status, [25:24] global
                       iterations, [29:26] local iterations, [31:30] mark used */
  uint32_t word1;   /* [15:0] erased samples, rest reserved */
  uint32_t lba_lo;  /* LBA[31:0] */
  uint32_t lba_hi;  /* [15:0] LBA[47:32], rest reserved */
};

#define KR_STATUS_ID(w0)       ((w0) & 0xFFFFu)
#define KR_STATUS_OPCODE(w0)   (((w0) >> 16) & 0xFu)
#define KR_STATUS_CODE(w0)     (((w0) >> 20) & 0xFu)
#define KR_STATUS_GLOBAL(w0)   (((w0) >> 24) & 0x3u)
#define KR_STATUS_LOCAL(w0)    (((w0) >> 26) & 0xFu)
#define KR_STATUS_MARK(w0)     (((w0) >> 30) & 0x3u)

/* Adaptation and statistics, channel domain */
#define KR_ADAPT_CTRL         0x800u
#define KR_ADAPT_STATUS       0x804u
#define KR_ERR_HIST(bin)      (0x900u + 4u * (uint32_t)(bin))
#define KR_ERR_HIST_BINS      16u

#define KR_ADAPT_CTRL_CAPTURE_ARM    (1u << 0)
#define KR_ADAPT_CTRL_CAPTURE_CLEAR  (1u << 1)
#define KR_ADAPT_CTRL_HIST_CLEAR     (1u << 4)

#define KR_ADAPT_STATUS_HELD          (1u << 0)
#define KR_ADAPT_STATUS_CAPTURING     (1u << 1)
#define KR_ADAPT_STATUS_ARMED         (1u << 2)
#define KR_ADAPT_STATUS_REPLAYING     (1u << 3)
#define KR_ADAPT_STATUS_REPLAY_EMPTY  (1u << 4)
#define KR_ADAPT_STATUS_LENGTH(v)     (((v) >> 16) & 0x1FFFu)

/* LMS of the FIR taps and target */
#define KR_LMS_CTRL           0x808u
#define KR_LMS_STATUS         0x80Cu
#define KR_LMS_TAP(n)         (0xA00u + 4u * (uint32_t)(n))
#define KR_LMS_TARGET         0xA40u
#define KR_LMS_TARGET4        0xA44u

#define KR_LMS_CTRL_TAP_EN         (1u << 0)
#define KR_LMS_CTRL_TAP_FREEZE     (1u << 1)
#define KR_LMS_CTRL_TARGET_EN      (1u << 2)
#define KR_LMS_CTRL_TARGET_FREEZE  (1u << 3)
#define KR_LMS_CTRL_SIGN_ERROR     (1u << 4)
#define KR_LMS_CTRL_CARRY          (1u << 5)
#define KR_LMS_CTRL_DECIMATION(v)  (((uint32_t)(v) & 0x7u) << 8)
#define KR_LMS_CTRL_TAP_MU(v)      (((uint32_t)(v) & 0xFu) << 16)
#define KR_LMS_CTRL_TARGET_MU(v)   (((uint32_t)(v) & 0xFu) << 24)

#define KR_LMS_STATUS_APPLIED      (1u << 0)
#define KR_LMS_STATUS_OPEN         (1u << 1)
#define KR_LMS_STATUS_WINDOWS(v)   (((v) >> 16) & 0xFFFFu)

/* LLR magnitude histogram of the inline bank */
#define KR_LLR_HIST_CFG            0x810u
#define KR_LLR_HIST_CFG_ACCUMULATE (1u << 0)
#define KR_LLR_HIST(bin)           (0xB00u + 4u * (uint32_t)(bin))
#define KR_LLR_HIST_BINS           64u
#define KR_ADAPT_CTRL_LLR_HIST_CLEAR (1u << 5)

#endif
