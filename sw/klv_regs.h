/* Kelvin-RTR register map, byte offsets from the APB base */
#ifndef KLV_REGS_H
#define KLV_REGS_H

#include <stdint.h>

/* Global registers */
#define KLV_REG_ID                0x0000u
#define KLV_REG_PARAMS            0x0004u
#define KLV_REG_CTRL              0x0008u
#define KLV_REG_STATUS            0x000Cu
#define KLV_REG_ROUTER_ID         0x0010u
#define KLV_REG_FIELD_WIDTHS      0x0014u
#define KLV_REG_INPUT_TIMEOUT     0x0018u
#define KLV_REG_CONG_CTRL         0x001Cu
#define KLV_REG_INT_STATUS        0x0020u
#define KLV_REG_INT_ENABLE        0x0024u
#define KLV_REG_UGAL_BIAS         0x0028u
#define KLV_REG_GROUP_COUNT       0x002Cu
#define KLV_REG_PORT_VALID_LO     0x0030u
#define KLV_REG_PORT_VALID_HI     0x0034u
#define KLV_REG_VTIME_SCALE       0x0038u
#define KLV_REG_PORT_ROLE(k)      (0x0040u + 4u * (uint32_t)(k))
#define KLV_REG_CLASS_WEIGHT      0x0050u
#define KLV_REG_AGE_THRESHOLD     0x0054u
#define KLV_REG_WATCHDOG          0x0058u
#define KLV_REG_RESET_MIN_TIME    0x005Cu
#define KLV_REG_PORT_RESET_LO     0x0060u
#define KLV_REG_PORT_RESET_HI     0x0064u
#define KLV_REG_LINK_DEAD_LO      0x0068u
#define KLV_REG_LINK_DEAD_HI      0x006Cu
#define KLV_REG_DRAIN_DONE_LO     0x0070u
#define KLV_REG_DRAIN_DONE_HI     0x0074u
#define KLV_REG_RESET_DONE_LO     0x0078u
#define KLV_REG_RESET_DONE_HI     0x007Cu

/* Port bit registers: port p is bit p % 32 of the LO word for p < 32, else of the HI word */
#define KLV_PORT_WORD(lo, p)      ((lo) + 4u * ((uint32_t)(p) / 32u))
#define KLV_PORT_BIT(p)           (1u << ((uint32_t)(p) % 32u))

/* Per-port, per-VC registers, with a stride of eight VCs in every build */
#define KLV_VC_STRIDE             8u
#define KLV_PORT_VC(p, v)         (4u * (KLV_VC_STRIDE * (uint32_t)(p) + (uint32_t)(v)))
#define KLV_REG_ALLOTMENT(p, v)    (0x1000u + KLV_PORT_VC(p, v))
#define KLV_REG_RESERVATION(p, v)  (0x1800u + KLV_PORT_VC(p, v))
#define KLV_REG_DS_ALLOTMENT(p, v) (0x2000u + KLV_PORT_VC(p, v))

/* Tables, written into the inactive bank, reads return 0 */
#define KLV_REG_GROUP_TABLE(i)    (0x4000u + 4u * (uint32_t)(i))
#define KLV_REG_INGROUP_TABLE(i)  (0x6000u + 4u * (uint32_t)(i))

/* Counters: a read returns the count, a write of any value clears it */
#define KLV_REG_IN_COUNTER(p, s)  (0x8000u + 0x80u * (uint32_t)(p) + 4u * (uint32_t)(s))
#define KLV_REG_OUT_COUNTER(p, s) (0xA000u + 0x80u * (uint32_t)(p) + 4u * (uint32_t)(s))
#define KLV_REG_VC_COUNTER(p, k, v) \
  (0xC000u + 0x100u * (uint32_t)(p) + 0x20u * (uint32_t)(k) + 4u * (uint32_t)(v))

#define KLV_ID_VALUE              0x4B4C5652u

/* PARAMS */
#define KLV_PARAMS_PORTS(x)       ((x) & 0xFFu)
#define KLV_PARAMS_VCS(x)         (((x) >> 8) & 0xFFu)
#define KLV_PARAMS_IBUF_DEPTH(x)  (((x) >> 16) & 0xFFFFu)

/* CTRL and STATUS */
#define KLV_CTRL_ADAPTIVE_ENABLE  (1u << 0)
#define KLV_CTRL_READ_CLEARS      (1u << 1)
#define KLV_CTRL_BANK_SWAP        (1u << 8)
#define KLV_STATUS_ACTIVE_BANK    (1u << 0)

/* ROUTER_ID */
#define KLV_ROUTER_ID(group, router) \
  (((uint32_t)(group) & 0x3FFu) | (((uint32_t)(router) & 0x3Fu) << 16))

/* FIELD_WIDTHS: terminal, router and group field widths */
#define KLV_FIELD_WIDTHS(tw, rw, gw) \
  (((uint32_t)(tw) & 0x7u) | (((uint32_t)(rw) & 0x7u) << 8) | (((uint32_t)(gw) & 0xFu) << 16))
#define KLV_FIELD_WIDTHS_RESET    0x000A0504u
#define KLV_FIELD_WIDTH_MAX       6u
#define KLV_GROUP_WIDTH_MAX       10u
#define KLV_FIELD_WIDTH_SUM_MAX   20u

#define KLV_INPUT_TIMEOUT_RESET   4096u

/* CONG_CTRL: filter shift and scale */
#define KLV_CONG_CTRL(shift, scale) \
  (((uint32_t)(shift) & 0xFu) | (((uint32_t)(scale) & 0xFu) << 8))
#define KLV_CONG_CTRL_RESET       0x00000002u

/* UGAL_BIAS */
#define KLV_UGAL_BIAS_MASK        0xFFu

/* GROUP_COUNT: groups over which intermediate groups are drawn, 2 to the group table size */
#define KLV_GROUP_COUNT_MASK      0x7FFu
#define KLV_GROUP_COUNT_MIN       2u

/* CLASS_WEIGHT: service class c in byte c, a weight of 0 is served as 1 */
#define KLV_CLASS_WEIGHT(w0, w1, w2, w3) \
  (((uint32_t)(w0) & 0xFFu) | (((uint32_t)(w1) & 0xFFu) << 8) | \
   (((uint32_t)(w2) & 0xFFu) << 16) | (((uint32_t)(w3) & 0xFFu) << 24))
#define KLV_CLASS_WEIGHT_RESET    0x01020408u

/* AGE_THRESHOLD, WATCHDOG and RESET_MIN_TIME in cycles */
#define KLV_AGE_THRESHOLD_RESET   32768u
#define KLV_AGE_THRESHOLD_MIN     2176u
#define KLV_VTIME_SCALE_RESET     63u
#define KLV_WATCHDOG_MASK         0xFFFFFu
#define KLV_WATCHDOG_RESET        0u
#define KLV_RESET_MIN_TIME_RESET  512u

/* INT_STATUS and INT_ENABLE: bits 0 to 15 are the reasons below */
#define KLV_INT_REASON(r)         (1u << (uint32_t)(r))
#define KLV_INT_LINK_DEAD         (1u << 16)
#define KLV_INT_DRAIN_DONE        (1u << 17)
#define KLV_INT_RESET_DONE        (1u << 18)
#define KLV_INT_ALL               0x0007FFFFu

/* PORT_ROLE: port 16k + i in bits 2i + 1 and 2i of word k */
#define KLV_ROLE_DISABLED         0u
#define KLV_ROLE_TERMINAL         1u
#define KLV_ROLE_LOCAL            2u
#define KLV_ROLE_GLOBAL           3u
#define KLV_PORT_ROLE_SHIFT(p)    (2u * ((uint32_t)(p) % 16u))

/* ALLOTMENT, RESERVATION and DS_ALLOTMENT values */
#define KLV_ALLOT_MASK            0x1FFu
#define KLV_ALLOTMENT_MIN         2u
#define KLV_RESERVATION_RESET     2u
#define KLV_DS_ALLOTMENT_MAX      256u

/* Group table entry */
#define KLV_GROUP_ENTRY(base, count) \
  (0x8000u | (((uint32_t)(count) & 0x3Fu) << 6) | ((uint32_t)(base) & 0x3Fu))

/* In-group table entry */
#define KLV_INGROUP_ENTRY(port)   (0x40u | ((uint32_t)(port) & 0x3Fu))

/* IN_COUNTER selects 0 to 15 are the drop and poison reasons */
#define KLV_REASON_NO_CREDIT       0u
#define KLV_REASON_ORPHAN_FLIT     1u
#define KLV_REASON_HEAD_IN_PACKET  2u
#define KLV_REASON_BAD_LENGTH      3u
#define KLV_REASON_BAD_VC          4u
#define KLV_REASON_CLASS_MISMATCH  5u
#define KLV_REASON_SHORT_PACKET    6u
#define KLV_REASON_LONG_PACKET     7u
#define KLV_REASON_UNROUTABLE      8u
#define KLV_REASON_ROUTE_ERROR     9u
#define KLV_REASON_POISON_IN       10u
#define KLV_REASON_INPUT_TIMEOUT   11u
#define KLV_REASON_LINK_DOWN       12u
#define KLV_REASON_DRAIN_DISCARD   13u
#define KLV_REASON_ORDERED_DEAD    14u
#define KLV_REASON_PORT_FLUSH      15u
#define KLV_IN_FLITS               16u
#define KLV_IN_PACKETS             17u
#define KLV_IN_NONMINIMAL          18u

/* OUT_COUNTER selects */
#define KLV_OUT_FLITS              0u
#define KLV_OUT_PACKETS            1u
#define KLV_OUT_DISCARDED          2u
#define KLV_OUT_DRAIN_DISCARDED    3u
#define KLV_OUT_STALL_CYCLES       4u

/* VC_COUNTER kinds */
#define KLV_VC_IN_DISCARDED        0u
#define KLV_VC_OUT_FLITS           1u
#define KLV_VC_OUT_PACKETS         2u
#define KLV_VC_OUT_STALL_CYCLES    3u
#define KLV_VC_OUT_DISCARDED       4u

#endif /* KLV_REGS_H */
