/* Goji-TCQF register map */

#ifndef GT_TCQF_REGS_H
#define GT_TCQF_REGS_H

#include <stdint.h>

/* Global registers */
#define GT_ID                    0x00000u
#define GT_ID_VALUE              0x47544346u
#define GT_BUILD                 0x00004u
#define GT_BUILD_PE              (1u << 0)
#define GT_BUILD_IP              (1u << 1)
#define GT_BUILD_LAYOUT          (1u << 2)
#define GT_BUILD_FLOWS_SHIFT     16
#define GT_INIT_STATUS           0x00008u
#define GT_INIT_STATUS_DONE      (1u << 0)
#define GT_PORT_ENABLE           0x0000Cu
#define GT_IRQ_STATUS            0x00010u
#define GT_IRQ_MASK              0x00014u
#define GT_INJECT                0x00018u
#define GT_INJECT_GO             (1u << 0)
#define GT_INJECT_MEM_SHIFT      1
#define GT_INJECT_DOUBLE         (1u << 4)
#define GT_SHARED_CELLS          0x0001Cu
#define GT_RESERVE_CELLS(p)      (0x00020u + 4u * (uint32_t)(p))
#define GT_ALPHA                 0x00030u
#define GT_IFACE_PIPE(k)         (0x00040u + 4u * (uint32_t)(k))

/* Memories for error injection */
#define GT_MEM_DATA              0u
#define GT_MEM_LINK              1u
#define GT_MEM_FREE              2u
#define GT_MEM_BLOCK             3u
#define GT_MEM_NONE              4u
#define GT_MEM_ERROR_EVENTS      5u

/* Interrupt status bits */
#define GT_IRQ_RESYNC(p)         (1u << (p))
#define GT_IRQ_SWAP(p)           (1u << (4 + (p)))
#define GT_IRQ_ECC_CORRECTED     (1u << 8)
#define GT_IRQ_ECC_DATA          (1u << 9)
#define GT_IRQ_ECC_FATAL         (1u << 10)
#define GT_IRQ_INIT_DONE         (1u << 11)

/* Swap control and status, per port */
#define GT_SWAP_CTRL(p)          (0x00100u + 0x20u * (uint32_t)(p))
#define GT_SWAP_CTRL_ARM         (1u << 0)
#define GT_SWAP_TARGET(p)        (0x00104u + 0x20u * (uint32_t)(p))
#define GT_PORT_STATUS(p)        (0x00108u + 0x20u * (uint32_t)(p))
#define GT_PORT_STATUS_RUNNING   (1u << 0)
#define GT_PORT_STATUS_BANK      (1u << 1)
#define GT_PORT_STATUS_CYCLE(v)  (((v) >> 4) & 0x7u)
#define GT_PORT_STATUS_N(v)      (((v) >> 8) & 0xFu)
#define GT_BCOUNT(p)             (0x0010Cu + 0x20u * (uint32_t)(p))

/* Error status, health and occupancy */
#define GT_ERROR_STATUS          0x00200u
#define GT_ERROR_MASK            0x00204u
#define GT_ERROR_LOST_DESC       (1u << 0)
#define GT_ERROR_BLOCK_OVERRUN   (1u << 1)
#define GT_ERROR_QUEUE_FATAL     (1u << 2)
#define GT_ERROR_PAIRING         (1u << 3)
#define GT_HEALTH                0x00208u
#define GT_HEALTH_QUEUE          (1u << 0)
#define GT_HEALTH_BUFFER         (1u << 1)
#define GT_HEALTH_ADMISSION      (1u << 2)
#define GT_FREE_CELLS(g)         (0x00210u + 4u * (uint32_t)(g))
#define GT_RESERVE_USED(p)       (0x00220u + 4u * (uint32_t)(p))
#define GT_RECLAIM_USED(p)       (0x00230u + 4u * (uint32_t)(p))
#define GT_SHARED_USED           0x00240u
#define GT_IN_FLIGHT             0x00244u
#define GT_BLOCKS_USED           0x00248u
#define GT_GROUP_FLOOR           0x0024Cu
#define GT_CLASS_USED(p, c)      (0x00280u + 0x20u * (uint32_t)(p) + 4u * (uint32_t)(c))

/* Banked port settings */
#define GT_PORT_BASE(p, b)       (0x10000u + 0x800u * (uint32_t)(p) + 0x400u * (uint32_t)(b))
#define GT_PORT_CYCLE            0x000u
#define GT_PORT_PHASE_LO         0x004u
#define GT_PORT_PHASE_HI         0x008u
#define GT_PORT_WINDOW           0x00Cu
#define GT_PORT_GUARD            0x010u
#define GT_GUARD_RECOMMENDED_NS  47u  /* egress page, Guard */
#define GT_ALLOWANCE_MIN_NS      123u /* egress page, Read path latency */
#define GT_PORT_LEAD             0x014u
#define GT_PORT_WIRE             0x018u
#define GT_WIRE_BYTE_TIME_SHIFT  12
#define GT_PORT_BOUNDARY         0x01Cu
#define GT_PORT_QUANTUM(c)       (0x020u + 4u * (uint32_t)(c))
#define GT_PORT_CYCLE_TO_DSCP(k) (0x040u + 4u * (uint32_t)(k))
#define GT_PORT_DSCP_TO_CYCLE(d) (0x100u + 4u * (uint32_t)(d))
#define GT_DSCP_TO_CYCLE_VALID   (1u << 3)

/* Interface table, two words an entry */
#define GT_IFACE_ENTRY(b, f, p)  (0x20000u + 0x1000u * (uint32_t)(b) + 0x20u * (uint32_t)(f) + 0x8u * (uint32_t)(p))
#define GT_IFACE_ENABLE          (1u << 0)
#define GT_IFACE_TAG_MODE_SHIFT  4
#define GT_IFACE_TAG_MODE_DSCP   4u
#define GT_IFACE_OFFSET_SHIFT    8
#define GT_IFACE_CELLS_SHIFT     16

/* Flow tables of the PE regulators (default build), word 1 of a contract writes it */
#define GT_FLOW_CONTRACT(q, b, f) (0x40000u + 0x10000u * (uint32_t)(q) + 0x2000u * (uint32_t)(b) + 8u * (uint32_t)(f))
#define GT_FLOW_CELLS_WORD        0x0u
#define GT_FLOW_BYTES_WORD        0x4u
#define GT_FLOW_PORT(q, f)        (0x44000u + 0x10000u * (uint32_t)(q) + 4u * (uint32_t)(f))

/* Counters, 64 bits, read the low word first */
#define GT_CNT_DROP(p, r)        (0x80000u + 0x100u * (uint32_t)(p) + 8u * (uint32_t)(r))
#define GT_CNT_SENT_FRAMES(p, k) (0x80400u + 0x40u * (uint32_t)(p) + 0x10u * (uint32_t)(k))
#define GT_CNT_SENT_BYTES(p, k)  (0x80408u + 0x40u * (uint32_t)(p) + 0x10u * (uint32_t)(k))
#define GT_CNT_RESYNC(p)         (0x80500u + 8u * (uint32_t)(p))
#define GT_CNT_DEMOTED(p)        (0x80520u + 8u * (uint32_t)(p))
#define GT_CNT_ECC_CORRECTED     0x80540u
#define GT_CNT_ECC_DATA          0x80548u
#define GT_CNT_ECC_FATAL         0x80550u
#define GT_CNT_LOST_DESC         0x80560u
#define GT_CNT_BLOCK_OVERRUN     0x80568u
#define GT_CNT_PAIRING           0x80570u
#define GT_CNT_PEAK(p, c)        (0x80600u + 0x40u * (uint32_t)(p) + 8u * (uint32_t)(c))
#define GT_CNT_LATE(f, p)        (0x90000u + 0x80u * (uint32_t)(f) + 0x20u * (uint32_t)(p))
#define GT_CNT_EARLY(f, p)       (0x90008u + 0x80u * (uint32_t)(f) + 0x20u * (uint32_t)(p))
#define GT_CNT_OVER_BUDGET(f, p) (0x90010u + 0x80u * (uint32_t)(f) + 0x20u * (uint32_t)(p))

/* Over-contract drops per PE flow (default build), read like the counters above */
#define GT_CNT_OVER_CONTRACT(q, f) (0x48000u + 0x10000u * (uint32_t)(q) + 8u * (uint32_t)(f))

/* Kinds of sent frames */
#define GT_KIND_DETNET           0u
#define GT_KIND_DEMOTED          1u
#define GT_KIND_BEST_EFFORT      2u

/* Drop reasons */
enum gt_drop_reason {
  GT_DROP_NONE = 0,
  GT_DROP_RUNT = 1,
  GT_DROP_GIANT = 2,
  GT_DROP_BAD_KEEP = 3,
  GT_DROP_BAD_CLASS = 4,
  GT_DROP_NO_TAG = 5,
  GT_DROP_PE_NOT_BUILT = 6,
  GT_DROP_IP_NOT_BUILT = 7,
  GT_DROP_OVER_CONTRACT = 8,
  GT_DROP_FLOW_PORT = 9,
  GT_DROP_LATE = 10,
  GT_DROP_EARLY = 11,
  GT_DROP_OVER_BUDGET = 12,
  GT_DROP_IF_DISABLED = 13,
  GT_DROP_IF_WRONG_PIPE = 14,
  GT_DROP_RESERVE_FULL = 15,
  GT_DROP_POOL_FULL = 16,
  GT_DROP_CLASS_THRESHOLD = 17,
  GT_DROP_BOUNDARY = 18,
  GT_DROP_STALE = 19,
  GT_DROP_PTP_STEP = 20,
  GT_DROP_PORT_DISABLED = 21,
  GT_NUM_DROP_REASONS = 22
};

#endif
