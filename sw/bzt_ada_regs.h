/* Bizerte-ERC Adagrad engine register map */

#ifndef BZT_ADA_REGS_H
#define BZT_ADA_REGS_H

#include <stdint.h>

/* Registers */
#define BZT_ADA_ID                 0x000u
#define BZT_ADA_CONFIG             0x004u
#define BZT_ADA_IRQ_STATUS         0x008u
#define BZT_ADA_IRQ_ENABLE         0x00Cu
#define BZT_ADA_CTRL               0x010u
#define BZT_ADA_TENANT             0x014u
#define BZT_ADA_STATUS             0x018u
#define BZT_ADA_LR                 0x020u
#define BZT_ADA_EPS                0x024u
#define BZT_ADA_ERR_STATUS         0x030u
#define BZT_ADA_ERR_ROW            0x034u
#define BZT_ADA_ERR_COUNT          0x038u
#define BZT_ADA_ERR_CLEAR          0x03Cu
#define BZT_ADA_STATE_CMD          0x040u
#define BZT_ADA_STATE_ADDR         0x044u
#define BZT_ADA_STATE_WDATA        0x048u
#define BZT_ADA_STATE_RDATA        0x04Cu
#define BZT_ADA_STATE_STATUS       0x050u
#define BZT_ADA_STATE_INIT         0x054u
/* ECC_CORRECTED, cleared by a write of any value */
#define BZT_ADA_ECC_CORRECTED      0x058u

/* Counters */
#define BZT_ADA_LOOKUPS            0x080u
#define BZT_ADA_UPDATES            0x084u
#define BZT_ADA_RAW_UPDATES        0x088u
#define BZT_ADA_OWN_RSPS           0x08Cu
#define BZT_ADA_ROW_ERRORS         0x090u
#define BZT_ADA_STALLS             0x094u

/* Table n's registers */
#define BZT_ADA_TABLE_BASE         0x400u
#define BZT_ADA_TABLE_STRIDE       0x10u
#define BZT_ADA_TABLE_CTRL(n)        (BZT_ADA_TABLE_BASE + (uint32_t)(n) * BZT_ADA_TABLE_STRIDE + 0x0u)
#define BZT_ADA_TABLE_STATE_BASE(n)  (BZT_ADA_TABLE_BASE + (uint32_t)(n) * BZT_ADA_TABLE_STRIDE + 0x4u)
#define BZT_ADA_TABLE_STATE_ROWS(n)  (BZT_ADA_TABLE_BASE + (uint32_t)(n) * BZT_ADA_TABLE_STRIDE + 0x8u)
#define BZT_ADA_NUM_TABLES         64u

/* Field access: FIELD_SHIFT and FIELD_MASK, the mask in place */
#define BZT_ADA_FIELD_GET(field, value) (((uint32_t)(value) & field##_MASK) >> field##_SHIFT)
#define BZT_ADA_FIELD_PREP(field, value) (((uint32_t)(value) << field##_SHIFT) & field##_MASK)

/* ID */
#define BZT_ADA_ID_VALUE                    0x425A4144u

/* CONFIG */
#define BZT_ADA_CONFIG_TENANTS_SHIFT        4
#define BZT_ADA_CONFIG_TENANTS_MASK         0x000000F0u
#define BZT_ADA_CONFIG_REQ_CREDITS_SHIFT    8
#define BZT_ADA_CONFIG_REQ_CREDITS_MASK     0x0000FF00u
#define BZT_ADA_CONFIG_PAY_CREDITS_SHIFT    16
#define BZT_ADA_CONFIG_PAY_CREDITS_MASK     0x000F0000u
#define BZT_ADA_CONFIG_LOG2_STATE_ROWS_SHIFT 24
#define BZT_ADA_CONFIG_LOG2_STATE_ROWS_MASK 0x1F000000u

/* IRQ_STATUS and IRQ_ENABLE */
#define BZT_ADA_IRQ_ERROR_SHIFT             0
#define BZT_ADA_IRQ_ERROR_MASK              0x00000001u
#define BZT_ADA_IRQ_STATE_DONE_SHIFT        1
#define BZT_ADA_IRQ_STATE_DONE_MASK         0x00000002u

/* CTRL */
#define BZT_ADA_CTRL_ENABLE_SHIFT           0
#define BZT_ADA_CTRL_ENABLE_MASK            0x00000001u

/* TENANT, refused with PSLVERR unless STATUS.IDLE is set */
#define BZT_ADA_TENANT_TENANT_SHIFT         0
#define BZT_ADA_TENANT_TENANT_MASK          0x00000007u

/* STATUS */
#define BZT_ADA_STATUS_IDLE_SHIFT           0
#define BZT_ADA_STATUS_IDLE_MASK            0x00000001u
#define BZT_ADA_STATUS_FENCE_SHIFT          1
#define BZT_ADA_STATUS_FENCE_MASK           0x00000002u
#define BZT_ADA_STATUS_REQ_CREDITS_SHIFT    8
#define BZT_ADA_STATUS_REQ_CREDITS_MASK     0x0000FF00u
#define BZT_ADA_STATUS_PAY_CREDITS_SHIFT    16
#define BZT_ADA_STATUS_PAY_CREDITS_MASK     0x000F0000u
#define BZT_ADA_STATUS_RSP_CREDITS_SHIFT    24
#define BZT_ADA_STATUS_RSP_CREDITS_MASK     0xFF000000u

/* ERR_STATUS and ERR_ROW */
#define BZT_ADA_ERR_STATUS_VALID_SHIFT      0
#define BZT_ADA_ERR_STATUS_VALID_MASK       0x00000001u
#define BZT_ADA_ERR_STATUS_OVERFLOW_SHIFT   1
#define BZT_ADA_ERR_STATUS_OVERFLOW_MASK    0x00000002u
#define BZT_ADA_ERR_STATUS_CODE_SHIFT       4
#define BZT_ADA_ERR_STATUS_CODE_MASK        0x000000F0u
#define BZT_ADA_ERR_STATUS_TAG_SHIFT        8
#define BZT_ADA_ERR_STATUS_TAG_MASK         0x00007F00u
#define BZT_ADA_ERR_STATUS_TABLE_SHIFT      16
#define BZT_ADA_ERR_STATUS_TABLE_MASK       0x003F0000u
#define BZT_ADA_ERR_ROW_ROW_SHIFT           0
#define BZT_ADA_ERR_ROW_ROW_MASK            0x0FFFFFFFu

/* Error codes in ERR_STATUS.CODE */
#define BZT_ADA_ERR_STATE_POISON    1u
#define BZT_ADA_ERR_STATE_RANGE     2u
#define BZT_ADA_ERR_ROW_POISON      3u
#define BZT_ADA_ERR_ROW_DECERR      4u
#define BZT_ADA_ERR_RSP_STRAY       5u
#define BZT_ADA_ERR_NO_CREDIT       6u
#define BZT_ADA_ERR_NO_PAY_CREDIT   7u
#define BZT_ADA_ERR_REQ_TENANT      8u
#define BZT_ADA_ERR_PAY_TENANT      9u
#define BZT_ADA_ERR_TENANT          10u
#define BZT_ADA_ERR_CREDIT_SURPLUS  11u

/* STATE_CMD, refused with PSLVERR while STATE_STATUS.BUSY is set */
#define BZT_ADA_STATE_CMD_OP_SHIFT          0
#define BZT_ADA_STATE_CMD_OP_MASK           0x00000003u
#define BZT_ADA_STATE_CMD_TABLE_SHIFT       8
#define BZT_ADA_STATE_CMD_TABLE_MASK        0x00003F00u
#define BZT_ADA_STATE_OP_INIT               1u
#define BZT_ADA_STATE_OP_READ               2u
#define BZT_ADA_STATE_OP_WRITE              3u

/* STATE_ADDR */
#define BZT_ADA_STATE_ADDR_WORD_SHIFT       0
#define BZT_ADA_STATE_ADDR_WORD_MASK        0x0003FFFFu

/* STATE_STATUS */
#define BZT_ADA_STATE_STATUS_BUSY_SHIFT          0
#define BZT_ADA_STATE_STATUS_BUSY_MASK           0x00000001u
#define BZT_ADA_STATE_STATUS_CORRECTED_SHIFT     1
#define BZT_ADA_STATE_STATUS_CORRECTED_MASK      0x00000002u
#define BZT_ADA_STATE_STATUS_UNCORRECTABLE_SHIFT 2
#define BZT_ADA_STATE_STATUS_UNCORRECTABLE_MASK  0x00000004u

/* TABLE_CTRL */
#define BZT_ADA_TABLE_CTRL_ADAGRAD_SHIFT    0
#define BZT_ADA_TABLE_CTRL_ADAGRAD_MASK     0x00000001u
#define BZT_ADA_TABLE_CTRL_FORMAT_SHIFT     1
#define BZT_ADA_TABLE_CTRL_FORMAT_MASK      0x00000002u
#define BZT_ADA_FORMAT_FP32                 0u
#define BZT_ADA_FORMAT_BF16                 1u

/* TABLE_STATE_BASE and TABLE_STATE_ROWS, base + rows at most the store's words */
#define BZT_ADA_TABLE_STATE_BASE_WORD_SHIFT 0
#define BZT_ADA_TABLE_STATE_BASE_WORD_MASK  0x0003FFFFu
#define BZT_ADA_TABLE_STATE_ROWS_ROWS_SHIFT 0
#define BZT_ADA_TABLE_STATE_ROWS_ROWS_MASK  0x0007FFFFu

/* Row status in the host response TUSER, bits 1:0 */
#define BZT_ADA_RSP_OKAY            0u
#define BZT_ADA_RSP_POISON          1u
#define BZT_ADA_RSP_DECERR          2u

/* Pack STATE_CMD */
static inline uint32_t bzt_ada_state_cmd(uint32_t op, uint32_t table) {
  return BZT_ADA_FIELD_PREP(BZT_ADA_STATE_CMD_OP, op) |
         BZT_ADA_FIELD_PREP(BZT_ADA_STATE_CMD_TABLE, table);
}

#endif /* BZT_ADA_REGS_H */
