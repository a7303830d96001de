/* Chuxiong-HN register map, one 4 KiB window per slice */

#ifndef CHX_HN_REGS_H
#define CHX_HN_REGS_H

#include <stdint.h>

#define CHX_HN_SLICES               4u
#define CHX_HN_SLICE_STRIDE         0x1000u
#define CHX_HN_SLICE_BASE(base, k)  ((base) + (uintptr_t)(k) * CHX_HN_SLICE_STRIDE)

/* Register offsets inside a slice window */
#define CHX_REG_ID                  0x000u
#define CHX_REG_CTRL                0x004u
#define CHX_REG_SCRUB_INTERVAL      0x008u
#define CHX_REG_STATUS              0x00Cu
#define CHX_REG_FAULT_CAUSE         0x010u

/* ID */
#define CHX_ID_VALUE                0x43480100u

/* CTRL */
#define CHX_CTRL_SCRUB_EN           (1u << 0)

/* SCRUB_INTERVAL */
#define CHX_SCRUB_INTERVAL_MASK     0xFFFFu
#define CHX_SCRUB_INTERVAL_RESET    0x0100u

/* STATUS */
#define CHX_STATUS_READY            (1u << 0)
#define CHX_STATUS_SAFE_STATE       (1u << 1)
#define CHX_STATUS_FAULT            (1u << 2)

/* FAULT_CAUSE */
#define CHX_FAULT_DIVERGENCE        (1u << 0)
#define CHX_FAULT_PORT_BUFFER       (1u << 1)
#define CHX_FAULT_CONFIG_PARITY     (1u << 2)

static inline uint32_t chx_reg_read(uintptr_t slice_base, uint32_t offset)
{
    return *(volatile const uint32_t *)(slice_base + offset);
}

static inline void chx_reg_write(uintptr_t slice_base, uint32_t offset, uint32_t value)
{
    *(volatile uint32_t *)(slice_base + offset) = value;
}

#endif /* CHX_HN_REGS_H */
