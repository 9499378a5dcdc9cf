/* Register map of the Ansbach-SGM stereo depth engine (APB4, 32-bit registers). */
#ifndef ASG_REGS_H
#define ASG_REGS_H

#include <stdint.h>

/* IDENTIFICATION */
#define ASG_ID_VALUE              0x4153474Du
#define ASG_VERSION_VALUE         0x00010200u

/* REGISTER OFFSETS */
#define ASG_REG_ID                0x000u
#define ASG_REG_VERSION           0x004u
#define ASG_REG_BUILD             0x008u
#define ASG_REG_BUILD_SPK         0x00Cu
#define ASG_REG_CMD               0x010u
#define ASG_REG_SUBMIT_TAG        0x014u
#define ASG_REG_STATUS            0x018u
#define ASG_REG_REFUSE            0x01Cu
#define ASG_REG_COMPLETION        0x020u
#define ASG_REG_IRQ_STATUS        0x024u
#define ASG_REG_IRQ_ENABLE        0x028u
#define ASG_REG_LEFT_ADDR         0x040u
#define ASG_REG_RIGHT_ADDR        0x044u
#define ASG_REG_GRID_ADDR         0x048u
#define ASG_REG_DISP_ADDR         0x04Cu
#define ASG_REG_CONF_ADDR         0x050u
#define ASG_REG_LEFT_STRIDE       0x054u
#define ASG_REG_RIGHT_STRIDE      0x058u
#define ASG_REG_GRID_STRIDE       0x05Cu
#define ASG_REG_DISP_STRIDE       0x060u
#define ASG_REG_CONF_STRIDE       0x064u
#define ASG_REG_SIZE              0x068u
#define ASG_REG_DISPARITY         0x06Cu
#define ASG_REG_PENALTY           0x070u
#define ASG_REG_MATCH             0x074u
#define ASG_REG_MODE              0x078u
#define ASG_REG_SPECKLE           0x07Cu
#define ASG_REG_STRIPE            0x080u
#define ASG_REG_CNT_DONE          0x100u
#define ASG_REG_CNT_ABORTED       0x104u
#define ASG_REG_CNT_BUS_ERR       0x108u
#define ASG_REG_CNT_PROT_ERR      0x10Cu
#define ASG_REG_CNT_CYCLES        0x110u
#define ASG_REG_CNT_MISSES        0x114u
#define ASG_REG_CNT_SPECKLE       0x118u
#define ASG_REG_ECC_CORR          0x120u
#define ASG_REG_ECC_UNCORR        0x140u
#define ASG_REG_ECC_CORR_N(k)     (ASG_REG_ECC_CORR + 4u * (k))
#define ASG_REG_ECC_UNCORR_N(k)   (ASG_REG_ECC_UNCORR + 4u * (k))

/* BUILD */
#define ASG_BUILD_MAX_WIDTH(v)    ((v) & 0xFFFFu)
#define ASG_BUILD_MAX_DISP(v)     (((v) >> 16) & 0xFFu)
#define ASG_BUILD_LANES(v)        (((v) >> 24) & 0x3Fu)

/* BUILD_SPK */
#define ASG_BUILD_SPK_ROWS(v)     ((v) & 0x3Fu)

/* CMD */
#define ASG_CMD_SUBMIT            (1u << 0)
#define ASG_CMD_ABORT             (1u << 1)
#define ASG_CMD_CLEAR_CNT         (1u << 2)

/* SUBMIT_TAG */
#define ASG_SUBMIT_TAG(v)         ((v) & 0xFFu)
#define ASG_SUBMIT_ACCEPTED       (1u << 8)

/* STATUS */
#define ASG_STATUS_RUNNING        (1u << 0)
#define ASG_STATUS_ABORTING       (1u << 1)
#define ASG_STATUS_HALTED         (1u << 2)
#define ASG_STATUS_QUEUE(v)       (((v) >> 4) & 0x7u)
#define ASG_STATUS_COMPL(v)       (((v) >> 8) & 0xFu)

/* REFUSE, sticky, write 1 to clear */
#define ASG_REFUSE_INVALID        (1u << 0)
#define ASG_REFUSE_QUEUE_FULL     (1u << 1)
#define ASG_REFUSE_COMPL_FULL     (1u << 2)
#define ASG_REFUSE_ABORTING       (1u << 3)
#define ASG_REFUSE_HALTED         (1u << 4)
#define ASG_REFUSE_WIDTH          (1u << 16)
#define ASG_REFUSE_HEIGHT         (1u << 17)
#define ASG_REFUSE_DISP           (1u << 18)
#define ASG_REFUSE_PENALTY        (1u << 19)
#define ASG_REFUSE_WINDOW         (1u << 20)
#define ASG_REFUSE_ALIGN          (1u << 21)
#define ASG_REFUSE_STRIDE         (1u << 22)
#define ASG_REFUSE_STRIPE         (1u << 23)

/* COMPLETION, a read pops the oldest record */
#define ASG_COMPL_TAG(v)          ((v) & 0xFFu)
#define ASG_COMPL_STATUS(v)       (((v) >> 8) & 0xFu)
#define ASG_COMPL_MEMERR          (1u << 12)
#define ASG_COMPL_VALID           (1u << 31)

#define ASG_JOB_DONE              1u
#define ASG_JOB_ABORTED           2u
#define ASG_JOB_BUS_ERROR         3u
#define ASG_JOB_PROT_ERROR        4u

/* IRQ_STATUS and IRQ_ENABLE */
#define ASG_IRQ_COMPLETE          (1u << 0)
#define ASG_IRQ_ABORT_DONE        (1u << 1)
#define ASG_IRQ_ERROR             (1u << 2)
#define ASG_IRQ_ECC               (1u << 3)
#define ASG_IRQ_HALT              (1u << 4)

/* SIZE */
#define ASG_SIZE(w, h)            (((uint32_t)(h) << 16) | ((uint32_t)(w) & 0xFFFFu))

/* PENALTY */
#define ASG_PENALTY(p1, p2, shift) \
  ((((uint32_t)(shift) & 0xFu) << 16) | (((uint32_t)(p2) & 0xFFu) << 8) | ((uint32_t)(p1) & 0xFFu))

/* MATCH */
#define ASG_MATCH(window, thresh, ratio) \
  ((((uint32_t)(ratio) & 0xFFu) << 24) | (((uint32_t)(thresh) & 0xFFFu) << 8) | ((uint32_t)(window) & 0x7u))

/* MODE */
#define ASG_MODE_PIX12            (1u << 0)
#define ASG_MODE_RECTIFY          (1u << 1)

/* SPECKLE, SPK_SIZE 0 turns the filter off */
#define ASG_SPECKLE(size, diff) \
  ((((uint32_t)(diff) & 0xFFu) << 8) | ((uint32_t)(size) & 0xFFu))

/* STRIPE, pass width and margin in units of 16 pixels, used when W > MAX_WIDTH */
#define ASG_STRIPE(pass, margin) \
  ((((uint32_t)(margin) & 0xFFu) << 8) | ((uint32_t)(pass) & 0xFFu))

/* RAM CLASSES of the ECC counters */
#define ASG_RAM_CLASS_CACHE       0u
#define ASG_RAM_CLASS_PIXLINE     1u
#define ASG_RAM_CLASS_DESC        2u
#define ASG_RAM_CLASS_PATH        3u
#define ASG_RAM_CLASS_GRID        4u
#define ASG_RAM_CLASS_MEDIAN      5u
#define ASG_RAM_CLASS_SPECKLE     6u
#define ASG_RAM_CLASSES           7u

#endif
