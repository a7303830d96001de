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
#define CHX_REG_IRQ_ENABLE          0x014u
#define CHX_REG_IRQ_STATUS          0x018u
#define CHX_REG_INJ_ARRAY_SET       0x040u
#define CHX_REG_INJ_ARRAY           0x044u
#define CHX_REG_INJ_CMP             0x048u
#define CHX_REG_INJ_PIPE            0x04Cu
#define CHX_REG_INJ_ARM             0x050u
#define CHX_REG_INJ_DATA            0x054u
#define CHX_REG_CE_LOG              0x080u
#define CHX_REG_UE_LOG              0x084u
#define CHX_REG_AXI_LOG             0x088u
#define CHX_REG_PROTO_LOG           0x08Cu
#define CHX_REG_DCE_LOG             0x090u
#define CHX_REG_DCE_ADDR            0x094u
#define CHX_REG_DUE_LOG             0x098u
#define CHX_REG_DUE_ADDR            0x09Cu
#define CHX_REG_CE_COUNT            0x0C0u
#define CHX_REG_UE_COUNT            0x0C4u
#define CHX_REG_AXI_ERR_COUNT       0x0C8u
#define CHX_REG_PROTO_ERR_COUNT     0x0CCu
#define CHX_REG_RETRY_COUNT         0x0D0u
#define CHX_REG_DCE_COUNT           0x0D4u
#define CHX_REG_DUE_COUNT           0x0D8u
#define CHX_REG_QUAR_ENTRY(n)       (0x100u + 4u * (uint32_t)(n))
#define CHX_QUAR_ENTRIES            4u

/* Field helpers */
#define CHX_FIELD_GET(value, name)  (((value) & name##_MASK) >> name##_SHIFT)
#define CHX_FIELD_PUT(field, name)  (((uint32_t)(field) << name##_SHIFT) & name##_MASK)

/* ID */
#define CHX_ID_VALUE                0x43480100u

/* CTRL */
#define CHX_CTRL_SCRUB_EN           (1u << 0)

/* SCRUB_INTERVAL */
#define CHX_SCRUB_INTERVAL_MASK     0x0000FFFFu
#define CHX_SCRUB_INTERVAL_SHIFT    0
#define CHX_SCRUB_INTERVAL_RESET    0x0100u

/* STATUS */
#define CHX_STATUS_READY            (1u << 0)
#define CHX_STATUS_FENCE            (1u << 1)
#define CHX_STATUS_FAULT            (1u << 2)
#define CHX_STATUS_QUAR_COUNT_MASK  0x00000070u
#define CHX_STATUS_QUAR_COUNT_SHIFT 4
#define CHX_STATUS_ARRAY_FIRED      (1u << 8)
#define CHX_STATUS_CMP_FIRED        (1u << 9)
#define CHX_STATUS_PIPE_FIRED       (1u << 10)
#define CHX_STATUS_CMP_SEEN         (1u << 11)
#define CHX_STATUS_DATA_FIRED       (1u << 12)

/* FAULT_CAUSE: cause bits, in SEEN and shifted into FIRST */
#define CHX_FAULT_DIVERGENCE        (1u << 0)
#define CHX_FAULT_PORT_BUFFER       (1u << 1)
#define CHX_FAULT_CONFIG_PARITY     (1u << 2)
#define CHX_FAULT_QUAR_OVERFLOW     (1u << 3)
#define CHX_FAULT_DATA_UE           (1u << 4)
#define CHX_FAULT_DATA_ADDR         (1u << 5)
#define CHX_FAULT_SEEN_MASK         0x0000003Fu
#define CHX_FAULT_SEEN_SHIFT        0
#define CHX_FAULT_FIRST_MASK        0x00003F00u
#define CHX_FAULT_FIRST_SHIFT       8

/* IRQ_ENABLE and IRQ_STATUS (write 1 to clear) */
#define CHX_IRQ_CE                  (1u << 0)
#define CHX_IRQ_UE                  (1u << 1)
#define CHX_IRQ_AXI                 (1u << 2)
#define CHX_IRQ_PROTO               (1u << 3)
#define CHX_IRQ_INJ                 (1u << 4)
#define CHX_IRQ_DCE                 (1u << 5)
#define CHX_IRQ_DUE                 (1u << 6)
#define CHX_IRQ_ALL                 0x0000007Fu

/* INJ_ARRAY_SET */
#define CHX_INJ_ARRAY_SET_MASK      0x000003FFu
#define CHX_INJ_ARRAY_SET_SHIFT     0

/* INJ_ARRAY */
#define CHX_INJ_ARRAY_TARGET_MASK   0x00000003u
#define CHX_INJ_ARRAY_TARGET_SHIFT  0
#define CHX_INJ_TARGET_WRITE        0u
#define CHX_INJ_TARGET_READ         1u
#define CHX_INJ_ARRAY_DOUBLE        (1u << 2)
#define CHX_INJ_ARRAY_WAY_MASK      0x000000F0u
#define CHX_INJ_ARRAY_WAY_SHIFT     4
#define CHX_INJ_ARRAY_BIT0_MASK     0x00003F00u
#define CHX_INJ_ARRAY_BIT0_SHIFT    8
#define CHX_INJ_ARRAY_BIT1_MASK     0x003F0000u
#define CHX_INJ_ARRAY_BIT1_SHIFT    16

/* INJ_CMP */
#define CHX_INJ_CMP_GROUP_MASK      0x0000000Fu
#define CHX_INJ_CMP_GROUP_SHIFT     0
#define CHX_INJ_CMP_FENCE           (1u << 4)

/* INJ_PIPE */
#define CHX_INJ_PIPE_BIT_MASK       0x000003FFu
#define CHX_INJ_PIPE_BIT_SHIFT      0
#define CHX_INJ_PIPE_TRIGGER_MASK   0x00003000u
#define CHX_INJ_PIPE_TRIGGER_SHIFT  12
#define CHX_INJ_TRIGGER_CYCLE       0u
#define CHX_INJ_TRIGGER_GRANT       1u
#define CHX_INJ_TRIGGER_SNOOP       2u
#define CHX_INJ_TRIGGER_ACCEPT      3u
#define CHX_INJ_PIPE_SHADOW         (1u << 15)
#define CHX_INJ_PIPE_COUNT_MASK     0xFFFF0000u
#define CHX_INJ_PIPE_COUNT_SHIFT    16

/* INJ_ARM (write only) */
#define CHX_INJ_ARM_ARRAY           (1u << 0)
#define CHX_INJ_ARM_CMP             (1u << 1)
#define CHX_INJ_ARM_PIPE            (1u << 2)
#define CHX_INJ_ARM_DATA            (1u << 3)

/* INJ_DATA: code bits of the 288-bit beat, word w = bit / 72, check bits at 64 to 71 of a word */
#define CHX_INJ_DATA_DOUBLE         (1u << 0)
#define CHX_INJ_DATA_BIT0_MASK      0x000003FEu
#define CHX_INJ_DATA_BIT0_SHIFT     1
#define CHX_INJ_DATA_BIT1_MASK      0x0007FC00u
#define CHX_INJ_DATA_BIT1_SHIFT     10
#define CHX_INJ_DATA_BEAT           (1u << 20)
#define CHX_DATA_CODE_BITS          288u

/* Every log: write CHX_LOG_VALID to clear VALID and OVERFLOW */
#define CHX_LOG_VALID               (1u << 0)
#define CHX_LOG_OVERFLOW            (1u << 1)

/* CE_LOG and UE_LOG */
#define CHX_ECC_LOG_INDEX           (1u << 2)
#define CHX_ECC_LOG_WAY_MASK        0x000000F0u
#define CHX_ECC_LOG_WAY_SHIFT       4
#define CHX_ECC_LOG_SYNDROME_MASK   0x00007F00u
#define CHX_ECC_LOG_SYNDROME_SHIFT  8
#define CHX_ECC_LOG_SET_MASK        0x03FF0000u
#define CHX_ECC_LOG_SET_SHIFT       16

/* AXI_LOG */
#define CHX_AXI_LOG_WRITE           (1u << 2)
#define CHX_AXI_LOG_RESP_MASK       0x00000030u
#define CHX_AXI_LOG_RESP_SHIFT      4
#define CHX_AXI_LOG_ID_MASK         0x00001F00u
#define CHX_AXI_LOG_ID_SHIFT        8

/* PROTO_LOG */
#define CHX_PROTO_LOG_AGENT_MASK    0x000000F0u
#define CHX_PROTO_LOG_AGENT_SHIFT   4
#define CHX_PROTO_LOG_CHANNEL_MASK  0x00000300u
#define CHX_PROTO_LOG_CHANNEL_SHIFT 8
#define CHX_PROTO_LOG_OPCODE_MASK   0x00007000u
#define CHX_PROTO_LOG_OPCODE_SHIFT  12
#define CHX_PROTO_LOG_REASON_MASK   0x00070000u
#define CHX_PROTO_LOG_REASON_SHIFT  16
#define CHX_PROTO_CHANNEL_RSP0      0u
#define CHX_PROTO_CHANNEL_RSP1      1u
#define CHX_PROTO_CHANNEL_DAT       2u
#define CHX_PROTO_REASON_OPCODE     0u
#define CHX_PROTO_REASON_STATE      1u
#define CHX_PROTO_REASON_STATUS     2u
#define CHX_PROTO_REASON_BEAT       3u
#define CHX_PROTO_REASON_BE         4u
#define CHX_PROTO_REASON_UNMATCHED  5u

/* DCE_LOG and DUE_LOG (MISMATCH only in DUE_LOG) */
#define CHX_DATA_LOG_PORT_MASK      0x0000000Cu
#define CHX_DATA_LOG_PORT_SHIFT     2
#define CHX_DATA_LOG_BEAT           (1u << 4)
#define CHX_DATA_LOG_WORD_MASK      0x00000060u
#define CHX_DATA_LOG_WORD_SHIFT     5
#define CHX_DATA_LOG_MISMATCH       (1u << 7)
#define CHX_DATA_LOG_SYNDROME_MASK  0x0000FF00u
#define CHX_DATA_LOG_SYNDROME_SHIFT 8
#define CHX_DATA_PORT_W             0u
#define CHX_DATA_PORT_M_DAT         1u
#define CHX_DATA_PORT_MERGE         2u
#define CHX_DATA_PORT_ARRAY_TEST    3u

/* DCE_ADDR and DUE_ADDR hold PA[39:8] of the line */
#define CHX_DATA_ADDR_PA_SHIFT      8

/* Counters saturate at all ones, and a write with any byte strobe clears them */
#define CHX_COUNT_MAX               0xFFFFFFFFu

/* QUAR_ENTRY */
#define CHX_QUAR_VALID              (1u << 0)
#define CHX_QUAR_REBUILD            (1u << 1)
#define CHX_QUAR_SET_MASK           0x03FF0000u
#define CHX_QUAR_SET_SHIFT          16

static inline uint32_t chx_reg_read(uintptr_t slice_base, uint32_t offset)
{
    return *(volatile const uint32_t *)(slice_base + offset);
}

static inline void chx_reg_write(uintptr_t slice_base, uint32_t offset, uint32_t value)
{
    *(volatile uint32_t *)(slice_base + offset) = value;
}

#endif /* CHX_HN_REGS_H */
