#ifndef GD_OCC_REGS_H
#define GD_OCC_REGS_H

/* REGISTER OFFSETS */
#define GD_OCC_ID_OFFSET          0x000u
#define GD_OCC_CTRL_OFFSET        0x004u
#define GD_OCC_DOMAIN_OFFSET      0x008u
#define GD_OCC_COND_OFFSET        0x00Cu
#define GD_OCC_SETTLE_OFFSET      0x010u
#define GD_OCC_LIMIT_OFFSET       0x014u
#define GD_OCC_STATUS_OFFSET      0x018u
#define GD_OCC_ERR_OFFSET         0x01Cu
#define GD_OCC_IRQ_EN_OFFSET      0x020u
#define GD_OCC_IRQ_STATUS_OFFSET  0x024u
#define GD_OCC_CAPTURES_OFFSET    0x028u
#define GD_OCC_LATENCY_OFFSET     0x02Cu
#define GD_OCC_LAST_COND_OFFSET   0x030u

/* DOMAINS */
/* The map has room for four domains. Fields of domains at or above NDOM read 0 and ignore writes. */
#define GD_OCC_DOM_MAX  4u
#define GD_OCC_SLOTS    4u

/* ID */
#define GD_OCC_ID_VERSION_SHIFT  0u
#define GD_OCC_ID_VERSION_MASK   0x000000FFu
#define GD_OCC_ID_NDOM_SHIFT     8u
#define GD_OCC_ID_NDOM_MASK      0x00000700u
#define GD_OCC_VERSION           0x10u

/* CTRL */
#define GD_OCC_CTRL_STAGGER  0x00000001u
#define GD_OCC_CTRL_CHAIN    0x00000002u

/* DOMAIN */
#define GD_OCC_DOMAIN_ENABLE_SHIFT  0u
#define GD_OCC_DOMAIN_ENABLE_MASK   0x0000000Fu
#define GD_OCC_DOMAIN_SLOW_SHIFT    8u
#define GD_OCC_DOMAIN_SLOW_MASK     0x00000F00u
#define GD_OCC_DOMAIN_ENABLE(d)     (1u << (GD_OCC_DOMAIN_ENABLE_SHIFT + (unsigned int)(d)))
#define GD_OCC_DOMAIN_SLOW(d)       (1u << (GD_OCC_DOMAIN_SLOW_SHIFT + (unsigned int)(d)))

/* COND, slot i of domain d in bit 4d + i */
#define GD_OCC_COND_SHIFT(d)       (GD_OCC_SLOTS * (unsigned int)(d))
#define GD_OCC_COND_MASK(d)        (0xFu << GD_OCC_COND_SHIFT(d))
#define GD_OCC_COND_BIT(d, i)      (1u << (GD_OCC_COND_SHIFT(d) + (unsigned int)(i)))
#define GD_OCC_COND(d, bits)       (((unsigned int)(bits) << GD_OCC_COND_SHIFT(d)) & GD_OCC_COND_MASK(d))

/* SETTLE, each field holds the count minus one */
#define GD_OCC_SETTLE_PRE_SHIFT   0u
#define GD_OCC_SETTLE_PRE_MASK    0x0000000Fu
#define GD_OCC_SETTLE_POST_SHIFT  8u
#define GD_OCC_SETTLE_POST_MASK   0x00000F00u
#define GD_OCC_SETTLE_MAX         16u
#define GD_OCC_SETTLE(p, q) \
  (((((unsigned int)(p) - 1u) << GD_OCC_SETTLE_PRE_SHIFT) & GD_OCC_SETTLE_PRE_MASK) | \
   ((((unsigned int)(q) - 1u) << GD_OCC_SETTLE_POST_SHIFT) & GD_OCC_SETTLE_POST_MASK))

/* LIMIT, watchdog limit in clk cycles */
#define GD_OCC_LIMIT_SHIFT  0u
#define GD_OCC_LIMIT_MASK   0x000000FFu

/* STATUS */
#define GD_OCC_STATUS_TEST_MODE   0x00000001u
#define GD_OCC_STATUS_BUSY        0x00000002u
#define GD_OCC_STATUS_ACK         0x00000004u
#define GD_OCC_STATUS_HELD_SHIFT  4u
#define GD_OCC_STATUS_HELD_MASK   0x000000F0u
#define GD_OCC_STATUS_JOIN_SHIFT  8u
#define GD_OCC_STATUS_JOIN_MASK   0x00000F00u
#define GD_OCC_STATUS_SCAN_SHIFT  12u
#define GD_OCC_STATUS_SCAN_MASK   0x0000F000u
#define GD_OCC_STATUS_HELD(d)     (1u << (GD_OCC_STATUS_HELD_SHIFT + (unsigned int)(d)))
#define GD_OCC_STATUS_JOIN(d)     (1u << (GD_OCC_STATUS_JOIN_SHIFT + (unsigned int)(d)))
#define GD_OCC_STATUS_SCAN(d)     (1u << (GD_OCC_STATUS_SCAN_SHIFT + (unsigned int)(d)))

/* ERR, IRQ_EN AND IRQ_STATUS, one bit per error */
/* ERR is write one to clear. An error and a clear of the same bit in one cycle leave it set. */
#define GD_OCC_ERR_LOST_SHIFT  0u
#define GD_OCC_ERR_LOST_MASK   0x0000000Fu
#define GD_OCC_ERR_LOST(d)     (1u << (GD_OCC_ERR_LOST_SHIFT + (unsigned int)(d)))
#define GD_OCC_ERR_MISSION     0x00000010u
#define GD_OCC_ERR_WITHDRAWN   0x00000020u
#define GD_OCC_ERR_SHIFT_EN    0x00000040u
#define GD_OCC_ERR_MODE        0x00000080u
#define GD_OCC_ERR_ALL         0x000000FFu

/* CAPTURES, LATENCY AND LAST_COND */
#define GD_OCC_CAPTURES_MASK   0xFFFFFFFFu
#define GD_OCC_LATENCY_MASK    0x0000FFFFu
#define GD_OCC_LATENCY_MAX     65535u
#define GD_OCC_LAST_COND_MASK  0x0000FFFFu

/* RESET VALUES */
#define GD_OCC_CTRL_RESET        0x00000000u
#define GD_OCC_SETTLE_RESET      0x00000303u
#define GD_OCC_LIMIT_RESET       0x000000FFu
#define GD_OCC_ERR_RESET         0x00000000u
#define GD_OCC_IRQ_EN_RESET      0x00000000u
#define GD_OCC_CAPTURES_RESET    0x00000000u
#define GD_OCC_LATENCY_RESET     0x00000000u
#define GD_OCC_LAST_COND_RESET   0x00000000u

/* FULL BUILD */
#define GD_OCC_FULL_NDOM          4u
#define GD_OCC_FULL_ID            0x00000410u
#define GD_OCC_FULL_DOMAIN_RESET  0x0000000Fu
#define GD_OCC_FULL_COND_RESET    0x00003333u

/* REDUCED BUILD */
#define GD_OCC_REDUCED_NDOM          2u
#define GD_OCC_REDUCED_ID            0x00000210u
#define GD_OCC_REDUCED_DOMAIN_RESET  0x00000003u
#define GD_OCC_REDUCED_COND_RESET    0x00000033u

/* FIELD HELPERS */
#define GD_OCC_FIELD_GET(word, field) \
  (((word) & GD_OCC_##field##_MASK) >> GD_OCC_##field##_SHIFT)
#define GD_OCC_FIELD_SET(field, value) \
  (((unsigned int)(value) << GD_OCC_##field##_SHIFT) & GD_OCC_##field##_MASK)

#endif
