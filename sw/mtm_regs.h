#ifndef MTM_REGS_H
#define MTM_REGS_H

#include <stdint.h>

/* identification */
#define MTM_ID                    0x0000u
#define MTM_ID_VALUE              0x4D544D01u
#define MTM_BUILD                 0x0004u
#define MTM_BUILD_PORTS_MASK      0x000000FFu
#define MTM_BUILD_PORTS_SHIFT     0u
#define MTM_BUILD_LOG2_BANKS_MASK 0x0000FF00u
#define MTM_BUILD_LOG2_BANKS_SHIFT 8u
#define MTM_BUILD_FIXED_MASK      0x00FF0000u
#define MTM_BUILD_FIXED_SHIFT     16u
#define MTM_BUILD_POOL_SEG_MASK   0xFF000000u
#define MTM_BUILD_POOL_SEG_SHIFT  24u
#define MTM_VERSION               0x002Cu
#define MTM_VERSION_VALUE         0x00000100u
#define MTM_VERSION_MINOR_MASK    0x000000FFu
#define MTM_VERSION_MINOR_SHIFT   0u
#define MTM_VERSION_MAJOR_MASK    0x0000FF00u
#define MTM_VERSION_MAJOR_SHIFT   8u

/* port enables, one bit per port */
#define MTM_INGRESS_EN            0x0008u
#define MTM_EGRESS_EN             0x000Cu

/* pool of shared segments */
#define MTM_POOL_CFG              0x0010u
#define MTM_POOL_CFG_RESET        0x000102CDu
#define MTM_POOL_CFG_THRESHOLD_MASK 0x000003FFu
#define MTM_POOL_CFG_THRESHOLD_SHIFT 0u
#define MTM_POOL_CFG_ENABLE       0x00010000u
#define MTM_POOL_STATUS           0x0014u
#define MTM_POOL_STATUS_IN_USE_MASK 0x0000007Fu
#define MTM_POOL_STATUS_IN_USE_SHIFT 0u

/* multicast ring, a size write waits for the reservation pipeline */
#define MTM_RING_CFG              0x001Cu
#define MTM_RING_CFG_RESET        0x00000002u
#define MTM_RING_CFG_SIZE_MASK    0x00000003u
#define MTM_RING_CFG_SIZE_SHIFT   0u
#define MTM_RING_SIZE_OFF         0u
#define MTM_RING_SIZE_HALF        1u
#define MTM_RING_SIZE_FULL        2u
#define MTM_RING_STATUS           0x0020u
#define MTM_RING_STATUS_RESET     0x0000000Eu
#define MTM_RING_STATUS_SIZE_MASK 0x00000003u
#define MTM_RING_STATUS_SIZE_SHIFT 0u
#define MTM_RING_STATUS_CHANGE    0x00000004u
#define MTM_RING_STATUS_EMPTY     0x00000008u
#define MTM_RING_STATUS_LENT      0x00000010u

/* watermarks, any write restarts */
#define MTM_POOL_WATERMARK        0x0018u
#define MTM_POOL_WATERMARK_IN_USE_MASK 0x0000007Fu
#define MTM_POOL_WATERMARK_IN_USE_SHIFT 0u
#define MTM_RING_WATERMARK        0x0024u
#define MTM_RING_WATERMARK_WORDS_MASK 0x00003FFFu
#define MTM_RING_WATERMARK_WORDS_SHIFT 0u
#define MTM_DESC_WATERMARK        0x0028u
#define MTM_DESC_WATERMARK_IN_USE_MASK 0x000003FFu
#define MTM_DESC_WATERMARK_IN_USE_SHIFT 0u
#define MTM_QUEUE_WATERMARK(q)    (0x0200u + 4u * (uint32_t)(q))
#define MTM_QUEUE_WATERMARK_WORDS_MASK 0x0001FFFFu
#define MTM_QUEUE_WATERMARK_WORDS_SHIFT 0u
#define MTM_QUEUE_BE(p)           ((uint32_t)(p))
#define MTM_QUEUE_SCHED(n, p)     ((uint32_t)(n) + (uint32_t)(p))

/* stream table */
#define MTM_STREAM(s)             (0x0100u + 4u * (uint32_t)(s))
#define MTM_STREAM_COUNT          64u
#define MTM_STREAM_MAX_LEN_MASK   0x000007FFu
#define MTM_STREAM_ENABLE         0x80000000u

/* counters, any write clears */
#define MTM_ING_COUNTER(p, i)     (0x1000u + 0x80u * (uint32_t)(p) + 4u * (uint32_t)(i))
#define MTM_EGR_COUNTER(p, i)     (0x1040u + 0x80u * (uint32_t)(p) + 4u * (uint32_t)(i))

enum mtm_ing_counter {
  MTM_ING_RESET_DISCARD = 0,
  MTM_ING_TRUNCATED = 1,
  MTM_ING_RING_DROP = 2,
  MTM_ING_POOL_FULL = 3,
  MTM_ING_BE_FULL = 4,
  MTM_ING_SCHED_FULL = 5,
  MTM_ING_BAD_STREAM = 6,
  MTM_ING_BAD_DEST = 7,
  MTM_ING_BAD_TKEEP = 8,
  MTM_ING_OVERSIZE = 9,
  MTM_ING_RUNT = 10,
  MTM_ING_FCS_ERROR = 11,
  MTM_ING_STAGING_FULL = 12,
  MTM_ING_FRAME_IN = 13
};

enum mtm_egr_counter {
  MTM_EGR_TOO_LONG = 0,
  MTM_EGR_UNDERRUN = 1,
  MTM_EGR_CT_SKIPPED = 2,
  MTM_EGR_CT_ERRORED = 3,
  MTM_EGR_FRAME_OUT = 4,
  MTM_EGR_MC_DROP = 5
};

/* gate window of port p */
#define MTM_GATE_BASE(p)          (0x8000u + 0x400u * (uint32_t)(p))
#define MTM_GATE_ENTRY(p, i)      (MTM_GATE_BASE(p) + 4u * (uint32_t)(i))
#define MTM_GATE_ENTRY_COUNT      64u
#define MTM_GATE_ENTRY_OFFSET_MASK 0x3FFFFFFFu
#define MTM_GATE_ENTRY_SCHED_OPEN 0x40000000u
#define MTM_GATE_ENTRY_BE_OPEN    0x80000000u
#define MTM_GATE_BASE_LO(p)       (MTM_GATE_BASE(p) + 0x100u)
#define MTM_GATE_BASE_HI(p)       (MTM_GATE_BASE(p) + 0x104u)
#define MTM_GATE_CYCLE(p)         (MTM_GATE_BASE(p) + 0x108u)
#define MTM_GATE_LENGTH(p)        (MTM_GATE_BASE(p) + 0x10Cu)
#define MTM_GATE_CONTROL(p)       (MTM_GATE_BASE(p) + 0x110u)
#define MTM_GATE_CONTROL_ENABLE   0x1u
#define MTM_GATE_CONTROL_COMMIT   0x2u
#define MTM_GATE_CONTROL_CANCEL   0x4u
#define MTM_GATE_STATUS(p)        (MTM_GATE_BASE(p) + 0x114u)
#define MTM_GATE_STATUS_ACTIVE    0x001u
#define MTM_GATE_STATUS_ACTIVE_LIST 0x002u
#define MTM_GATE_STATUS_PENDING   0x004u
#define MTM_GATE_STATUS_REFUSED   0x008u
#define MTM_GATE_STATUS_BASE_PAST 0x010u
#define MTM_GATE_STATUS_SHORT_ENTRY 0x020u
#define MTM_GATE_STATUS_BAD_ORDER 0x040u
#define MTM_GATE_STATUS_BAD_CYCLE 0x080u
#define MTM_GATE_STATUS_BAD_LENGTH 0x100u
#define MTM_GATE_ACT_BASE_LO(p)   (MTM_GATE_BASE(p) + 0x118u)
#define MTM_GATE_ACT_BASE_HI(p)   (MTM_GATE_BASE(p) + 0x11Cu)
#define MTM_GATE_ACT_CYCLE(p)     (MTM_GATE_BASE(p) + 0x120u)
#define MTM_GATE_ACT_LENGTH(p)    (MTM_GATE_BASE(p) + 0x124u)
#define MTM_GATE_ACT_WINDOW(p)    (MTM_GATE_BASE(p) + 0x128u)

#endif
