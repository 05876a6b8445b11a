/* bathurst-ccb register map (APB4, 32-bit registers) */
#ifndef BTH_REGS_H
#define BTH_REGS_H

#include <stdint.h>

/* Release */
#define BTH_RELEASE         "1.1"

/* Offsets */
#define BTH_ID              0x000u
#define BTH_STATUS          0x004u
#define BTH_CMD_OP          0x010u
#define BTH_CMD_BASE_LO     0x014u
#define BTH_CMD_BASE_HI     0x018u
#define BTH_CMD_LEN         0x01Cu
#define BTH_CMD_DOORBELL    0x020u
#define BTH_CMPL_DATA       0x030u
#define BTH_HOST_BASE_LO    0x040u
#define BTH_HOST_BASE_HI    0x044u
#define BTH_HOST_LIMIT_LO   0x048u
#define BTH_HOST_LIMIT_HI   0x04Cu
#define BTH_MAP_CTRL        0x050u
#define BTH_SPLIT_LO        0x054u
#define BTH_SPLIT_HI        0x058u
#define BTH_TIMEOUT         0x060u
#define BTH_SCRUB           0x064u
#define BTH_ERR_STATUS      0x080u
#define BTH_ERR_INFO        0x084u
#define BTH_ERR_ADDR_LO     0x088u
#define BTH_ERR_ADDR_HI     0x08Cu
#define BTH_POISON_COUNT    0x090u
#define BTH_POISON_ADDR_LO  0x094u
#define BTH_POISON_ADDR_HI  0x098u
#define BTH_DROP_COUNT      0x0A0u
#define BTH_IRQ_STATUS      0x0C0u
#define BTH_IRQ_MASK        0x0C4u

/* ID */
#define BTH_ID_VERSION(v)   ((v) & 0xFFu)
#define BTH_ID_VERSION_1_0  0x01u
#define BTH_ID_VERSION_1_1  0x02u
#define BTH_ID_PORTS(v)     (((v) >> 8) & 0xFu)
#define BTH_ID_SLICES(v)    (((v) >> 12) & 0xFu)
#define BTH_ID_LINKS(v)     (((v) >> 16) & 0xFu)
#define BTH_ID_CONTEXTS(v)  (((v) >> 20) & 0x1Fu)

/* STATUS */
#define BTH_STATUS_INIT_DONE       (1u << 0)
#define BTH_STATUS_LINK_UP(l)      (1u << (1 + (l)))
#define BTH_STATUS_CMD_FULL        (1u << 8)
#define BTH_STATUS_CMD_FREE(v)     (((v) >> 16) & 0x7Fu)
#define BTH_STATUS_CMPL_COUNT(v)   (((v) >> 24) & 0x7Fu)

/* CMD_OP */
#define BTH_OP_REL        0u
#define BTH_OP_ACQ        1u
#define BTH_OP_REL_ACQ    2u
#define BTH_OP_INV_RANGE  3u
#define BTH_SCOPE_DEV     0u
#define BTH_SCOPE_SYS     1u
#define BTH_CMD_OP_WORD(op, all, ctx, scope, tag) \
  (((uint32_t)(op) & 0x3u) | (((uint32_t)(all) & 0x1u) << 4) | (((uint32_t)(ctx) & 0xFu) << 8) | \
   (((uint32_t)(scope) & 0x1u) << 16) | (((uint32_t)(tag) & 0xFFu) << 24))

/* CMPL_DATA */
#define BTH_CMPL_VALID            (1u << 31)
#define BTH_CMPL_STATUS(v)        (((v) >> 24) & 0x3u)
#define BTH_CMPL_TAG(v)           (((v) >> 16) & 0xFFu)
#define BTH_CMPL_LINES(v)         ((v) & 0xFFFFu)
#define BTH_CMPL_OK               0u
#define BTH_CMPL_TIMEOUT          1u
#define BTH_CMPL_POISON           2u
#define BTH_CMPL_LINK_ERR         3u

/* MAP_CTRL */
#define BTH_MAP_CTRL_SPLIT        (1u << 0)
#define BTH_MAP_CTRL_ILV_BIT(b)   (((uint32_t)(b) & 0x1Fu) << 8)

/* ERR_STATUS */
#define BTH_ERR_CAPTURED          (1u << 0)
#define BTH_ERR_MORE              (1u << 1)
#define BTH_ERR_CMD_DROPPED       (1u << 2)

/* ERR_INFO */
#define BTH_ERR_TYPE(v)           ((v) & 0xFu)
#define BTH_ERR_LINK(v)           (((v) >> 4) & 0x1u)
#define BTH_ERR_CTX(v)            (((v) >> 8) & 0xFu)
#define BTH_ERR_CMPL_STATUS(v)    (((v) >> 16) & 0x3u)
#define BTH_ERR_TYPE_LINK_ERR     1u
#define BTH_ERR_TYPE_POISON       2u
#define BTH_ERR_TYPE_TIMEOUT      3u
#define BTH_ERR_TYPE_FREE_TAG     4u
#define BTH_ERR_TYPE_DROPPED      5u
#define BTH_ERR_TYPE_HOST_STRAY   6u

/* IRQ_STATUS and IRQ_MASK */
#define BTH_IRQ_CMPL              (1u << 0)
#define BTH_IRQ_ERROR             (1u << 1)
#define BTH_IRQ_POISON            (1u << 2)
#define BTH_IRQ_CMD_DROPPED       (1u << 3)

/* Reset values, and queue depths */
#define BTH_ID_RESET_LARGE        0x01022402u
#define BTH_ID_RESET_SMALL        0x00811202u
#define BTH_STATUS_RESET          0x00400000u
#define BTH_CMD_OP_RESET          0x00000000u
#define BTH_CMD_BASE_LO_RESET     0x00000000u
#define BTH_CMD_BASE_HI_RESET     0x00000000u
#define BTH_CMD_LEN_RESET         0x00000000u
#define BTH_CMPL_DATA_RESET       0x00000000u
#define BTH_HOST_BASE_LO_RESET    0x00000000u
#define BTH_HOST_BASE_HI_RESET    0x00000000u
#define BTH_HOST_LIMIT_LO_RESET   0xFFFFF000u
#define BTH_HOST_LIMIT_HI_RESET   0x0000FFFFu
#define BTH_MAP_CTRL_RESET        0x00000600u
#define BTH_SPLIT_LO_RESET        0x00000000u
#define BTH_SPLIT_HI_RESET        0x00000000u
#define BTH_TIMEOUT_RESET         0x00001000u
#define BTH_TIMEOUT_MIN           64u
#define BTH_SCRUB_RESET           0x00000000u
#define BTH_ERR_STATUS_RESET      0x00000000u
#define BTH_ERR_INFO_RESET        0x00000000u
#define BTH_ERR_ADDR_LO_RESET     0x00000000u
#define BTH_ERR_ADDR_HI_RESET     0x00000000u
#define BTH_POISON_COUNT_RESET    0x00000000u
#define BTH_POISON_ADDR_LO_RESET  0x00000000u
#define BTH_POISON_ADDR_HI_RESET  0x00000000u
#define BTH_DROP_COUNT_RESET      0x00000000u
#define BTH_IRQ_STATUS_RESET      0x00000000u
#define BTH_IRQ_MASK_RESET        0x00000000u
#define BTH_CMD_QUEUE_DEPTH       64u
#define BTH_CMPL_QUEUE_DEPTH      64u

#endif
