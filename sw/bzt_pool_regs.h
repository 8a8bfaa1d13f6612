/* Bizerte-ERC pooling engine register map */

#ifndef BZT_POOL_REGS_H
#define BZT_POOL_REGS_H

#include <stdint.h>

/* Registers */
#define BZT_POOL_ID                0x000u
#define BZT_POOL_CONFIG            0x004u
#define BZT_POOL_IRQ_STATUS        0x008u
#define BZT_POOL_IRQ_ENABLE        0x00Cu
#define BZT_POOL_CTRL              0x010u
#define BZT_POOL_TENANT            0x014u
#define BZT_POOL_STATUS            0x018u
#define BZT_POOL_FORMAT_LO         0x020u
#define BZT_POOL_FORMAT_HI         0x024u
#define BZT_POOL_ERR_STATUS        0x030u
#define BZT_POOL_ERR_ROW           0x034u
#define BZT_POOL_ERR_BAG           0x038u
#define BZT_POOL_ERR_COUNT         0x03Cu
#define BZT_POOL_ERR_CLEAR         0x040u

/* Counters */
#define BZT_POOL_FWD_BAGS          0x080u
#define BZT_POOL_BWD_BAGS          0x084u
#define BZT_POOL_ROWS              0x088u
#define BZT_POOL_UPDATES           0x08Cu
#define BZT_POOL_ERR_BAGS          0x090u
#define BZT_POOL_STALLS            0x094u

/* Field access: FIELD_SHIFT and FIELD_MASK, the mask in place */
#define BZT_POOL_FIELD_GET(field, value) (((uint32_t)(value) & field##_MASK) >> field##_SHIFT)
#define BZT_POOL_FIELD_PREP(field, value) (((uint32_t)(value) << field##_SHIFT) & field##_MASK)

/* ID */
#define BZT_POOL_ID_VALUE                 0x425A504Cu

/* CONFIG */
#define BZT_POOL_CONFIG_TRAINING_SHIFT    0
#define BZT_POOL_CONFIG_TRAINING_MASK     0x00000001u
#define BZT_POOL_CONFIG_TENANTS_SHIFT     4
#define BZT_POOL_CONFIG_TENANTS_MASK      0x000000F0u
#define BZT_POOL_CONFIG_SLOTS_SHIFT       8
#define BZT_POOL_CONFIG_SLOTS_MASK        0x0000FF00u
#define BZT_POOL_CONFIG_REQ_CREDITS_SHIFT 16
#define BZT_POOL_CONFIG_REQ_CREDITS_MASK  0x00FF0000u
#define BZT_POOL_CONFIG_PAY_CREDITS_SHIFT 24
#define BZT_POOL_CONFIG_PAY_CREDITS_MASK  0x0F000000u
#define BZT_POOL_CONFIG_GRAD_ROWS_SHIFT   28
#define BZT_POOL_CONFIG_GRAD_ROWS_MASK    0xF0000000u

/* IRQ_STATUS and IRQ_ENABLE */
#define BZT_POOL_IRQ_ERROR_SHIFT          0
#define BZT_POOL_IRQ_ERROR_MASK           0x00000001u

/* CTRL */
#define BZT_POOL_CTRL_ENABLE_SHIFT        0
#define BZT_POOL_CTRL_ENABLE_MASK         0x00000001u

/* TENANT, refused with PSLVERR unless STATUS.IDLE is set */
#define BZT_POOL_TENANT_TENANT_SHIFT      0
#define BZT_POOL_TENANT_TENANT_MASK       0x00000007u

/* STATUS */
#define BZT_POOL_STATUS_IDLE_SHIFT        0
#define BZT_POOL_STATUS_IDLE_MASK         0x00000001u
#define BZT_POOL_STATUS_SLOTS_SHIFT       8
#define BZT_POOL_STATUS_SLOTS_MASK        0x0000FF00u
#define BZT_POOL_STATUS_REQ_CREDITS_SHIFT 16
#define BZT_POOL_STATUS_REQ_CREDITS_MASK  0x00FF0000u
#define BZT_POOL_STATUS_PAY_CREDITS_SHIFT 24
#define BZT_POOL_STATUS_PAY_CREDITS_MASK  0x0F000000u
#define BZT_POOL_STATUS_GRAD_ROWS_SHIFT   28
#define BZT_POOL_STATUS_GRAD_ROWS_MASK    0x70000000u

/* FORMAT_LO holds tables 0 to 31 and FORMAT_HI tables 32 to 63 */
#define BZT_POOL_FORMAT_REG(table)  (BZT_POOL_FORMAT_LO + (((uint32_t)(table) >> 5) << 2))
#define BZT_POOL_FORMAT_BIT(table)  (1u << ((uint32_t)(table) & 31u))
#define BZT_POOL_FORMAT_FP32        0u
#define BZT_POOL_FORMAT_BF16        1u

/* ERR_STATUS, ERR_ROW and ERR_BAG */
#define BZT_POOL_ERR_STATUS_VALID_SHIFT    0
#define BZT_POOL_ERR_STATUS_VALID_MASK     0x00000001u
#define BZT_POOL_ERR_STATUS_OVERFLOW_SHIFT 1
#define BZT_POOL_ERR_STATUS_OVERFLOW_MASK  0x00000002u
#define BZT_POOL_ERR_STATUS_CODE_SHIFT     4
#define BZT_POOL_ERR_STATUS_CODE_MASK      0x000000F0u
#define BZT_POOL_ERR_STATUS_TAG_SHIFT      8
#define BZT_POOL_ERR_STATUS_TAG_MASK       0x00007F00u
#define BZT_POOL_ERR_STATUS_TABLE_SHIFT    16
#define BZT_POOL_ERR_STATUS_TABLE_MASK     0x003F0000u
#define BZT_POOL_ERR_ROW_ROW_SHIFT         0
#define BZT_POOL_ERR_ROW_ROW_MASK          0x0FFFFFFFu
#define BZT_POOL_ERR_BAG_BAG_SHIFT         0
#define BZT_POOL_ERR_BAG_BAG_MASK          0x0000FFFFu

/* Error codes in ERR_STATUS.CODE */
#define BZT_POOL_ERR_ROW_POISON      1u
#define BZT_POOL_ERR_ROW_DECERR      2u
#define BZT_POOL_ERR_FORMAT          3u
#define BZT_POOL_ERR_DIRECTION       4u
#define BZT_POOL_ERR_BACKWARD        5u
#define BZT_POOL_ERR_RSP_TAG         6u
#define BZT_POOL_ERR_RSP_LENGTH      7u
#define BZT_POOL_ERR_RSP_OPCODE      8u
#define BZT_POOL_ERR_TENANT          9u
#define BZT_POOL_ERR_CREDIT_SURPLUS 10u

/* Index entry, 96 bits as three little-endian words on the index port */
#define BZT_POOL_ENTRY_WORDS              3u
#define BZT_POOL_ENTRY_ROW_MASK           0x0FFFFFFFu
#define BZT_POOL_ENTRY_TABLE_MASK         0x0000003Fu
#define BZT_POOL_ENTRY_DIRECTION_SHIFT    8
#define BZT_POOL_ENTRY_EMPTY_SHIFT        9
#define BZT_POOL_ENTRY_BAG_SHIFT          16
#define BZT_POOL_DIRECTION_FORWARD        0u
#define BZT_POOL_DIRECTION_BACKWARD       1u

/* Pack an entry: word 0 weight bits, word 1 row, word 2 table, flags, bag */
static inline void bzt_pool_entry_pack(uint32_t words[BZT_POOL_ENTRY_WORDS], uint32_t weight_bits,
                                       uint32_t table, uint32_t row, uint32_t direction,
                                       uint32_t empty, uint32_t bag_id) {
  words[0] = weight_bits;
  words[1] = row & BZT_POOL_ENTRY_ROW_MASK;
  words[2] = (table & BZT_POOL_ENTRY_TABLE_MASK) |
             ((direction & 1u) << BZT_POOL_ENTRY_DIRECTION_SHIFT) |
             ((empty & 1u) << BZT_POOL_ENTRY_EMPTY_SHIFT) |
             ((bag_id & 0xFFFFu) << BZT_POOL_ENTRY_BAG_SHIFT);
}

/* Output TUSER, {bag_id[15:0], direction, status[1:0]} */
#define BZT_POOL_OUT_USER_STATUS_SHIFT    0
#define BZT_POOL_OUT_USER_STATUS_MASK     0x00000003u
#define BZT_POOL_OUT_USER_DIRECTION_SHIFT 2
#define BZT_POOL_OUT_USER_DIRECTION_MASK  0x00000004u
#define BZT_POOL_OUT_USER_BAG_SHIFT       3
#define BZT_POOL_OUT_USER_BAG_MASK        0x0007FFF8u

/* Bag status in TUSER */
#define BZT_POOL_BAG_OKAY           0u
#define BZT_POOL_BAG_POISON         1u
#define BZT_POOL_BAG_DECERR         2u

#endif /* BZT_POOL_REGS_H */
