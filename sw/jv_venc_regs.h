#ifndef JV_VENC_REGS_H
#define JV_VENC_REGS_H

#include <stdint.h>

/* register offsets from the block's APB base */
#define JV_REG_ID              0x000u
#define JV_REG_CTRL            0x004u
#define JV_REG_SIZE            0x008u
#define JV_REG_SLICE           0x00Cu
#define JV_REG_BUDGET          0x010u
#define JV_REG_LAMBDA          0x014u
#define JV_REG_REFRESH         0x018u
#define JV_REG_VRANGE          0x01Cu
#define JV_REG_STATUS          0x020u
#define JV_REG_EVENT           0x024u
#define JV_REG_IRQ_EN          0x028u
#define JV_REG_FRAME_NUM       0x02Cu
#define JV_REG_REF_BASE0       0x030u
#define JV_REG_REF_BASE1       0x034u
#define JV_REG_REF_STRIDE      0x038u
#define JV_REG_REF_CHROMA      0x03Cu
#define JV_REG_CNT(event)      (0x040u + 4u * (uint32_t)(event))
#define JV_REG_SLICE_BITS      0x080u
#define JV_REG_SLICE_BYTES     0x084u
#define JV_REG_SLICE_BYTES_MAX 0x088u
#define JV_REG_BUILD_CYCLES    0x08Cu
#define JV_REG_FB_BOUND        0x090u
#define JV_REG_REFRESH_POS     0x094u
#define JV_REG_QT(bank, table, k) \
  (0x400u + 4u * (128u * (uint32_t)(bank) + 64u * (uint32_t)(table) + (uint32_t)(k)))

#define JV_ID_VALUE            0x4A560100u

/* CTRL fields */
#define JV_CTRL_MODE_LINK      (1u << 0)
#define JV_CTRL_CHROMA_SHIFT   1u
#define JV_CTRL_CHROMA_MASK    (3u << JV_CTRL_CHROMA_SHIFT)
#define JV_CTRL_ADAPT          (1u << 3)
#define JV_CTRL_QBANK          (1u << 4)

#define JV_CHROMA_GRAY         0u
#define JV_CHROMA_420          1u
#define JV_CHROMA_422          2u
#define JV_CHROMA_444          3u

/* SIZE fields */
#define JV_SIZE(width, height) \
  (((uint32_t)(width) & 0x1FFFu) | (((uint32_t)(height) & 0x1FFFu) << 16))
#define JV_SIZE_WIDTH_MASK     0x1FFFu
#define JV_SIZE_HEIGHT_SHIFT   16u
#define JV_SIZE_HEIGHT_MASK    (0x1FFFu << JV_SIZE_HEIGHT_SHIFT)

/* SLICE fields */
#define JV_SLICE_ROWS_MASK     0x3FFu

/* LAMBDA and REFRESH fields */
#define JV_LAMBDA_MASK         0xFFFFu
#define JV_REFRESH_COLUMNS_MASK 0xFFu

/* VRANGE fields */
#define JV_VRANGE(horizontal, vertical) \
  (((uint32_t)(horizontal) & 0xFFu) | (((uint32_t)(vertical) & 0xFFu) << 16))

/* STATUS fields */
#define JV_STATUS_INIT_DONE    (1u << 0)
#define JV_STATUS_FRAME_OPEN   (1u << 1)
#define JV_STATUS_BUILD_BUSY   (1u << 2)
#define JV_STATUS_SET_PENDING  (1u << 3)
#define JV_STATUS_CUR_SET_SHIFT 4u
#define JV_STATUS_CUR_SET_MASK (3u << JV_STATUS_CUR_SET_SHIFT)
#define JV_CUR_SET_DEFAULT     0u
#define JV_CUR_SET_HALF0       1u
#define JV_CUR_SET_HALF1       2u
#define JV_STATUS_REF_BUF      (1u << 6)
#define JV_STATUS_INTRA_REQ    (1u << 7)
#define JV_STATUS_LOST_HDR     (1u << 8)
#define JV_STATUS_LOSS_BUSY    (1u << 9)

/* REFRESH_POS fields */
#define JV_REFRESH_POS_FIRST_MASK 0xFFu
#define JV_REFRESH_POS_BAND    (1u << 8)

/* reference buffer fields: base in units of 256 bytes, stride of 256, chroma offset of 128 */
#define JV_REF_BASE(address)   ((uint32_t)((address) >> 8))
#define JV_REF_STRIDE_MASK     0xFFFFFF00u
#define JV_REF_CHROMA_MASK     0xFFFFFF80u

/* FRAME_NUM and quantization entry fields */
#define JV_FRAME_NUM_MASK      0xFFFFu
#define JV_QT_ENTRY_MASK       0xFFu

/* EVENT, IRQ_EN and counter index */
enum jv_event {
  JV_EV_SHORT_REC  = 0,
  JV_EV_LONG_REC   = 1,
  JV_EV_ORDER      = 2,
  JV_EV_CUT_SHORT  = 3,
  JV_EV_EXTRA_REC  = 4,
  JV_EV_PARITY     = 5,
  JV_EV_REJECT     = 6,
  JV_EV_FALLBACK   = 7,
  JV_EV_LOSS       = 8,
  JV_EV_FRAME_DONE = 9,
  JV_EV_BUILD_DONE = 10,
  JV_EV_AXI_ERR    = 11,
  JV_EV_LOSS_ERR   = 12,
  JV_EV_LOSS_INTRA = 13,
  JV_EV_COUNT      = 14
};

#define JV_EVENT_MASK          ((1u << JV_EV_COUNT) - 1u)

/* TUSER fields of the bitstream output */
#define JV_TUSER_KIND(tuser)   ((uint32_t)(tuser) & 0xFu)
#define JV_TUSER_FRAME(tuser)  (((uint32_t)(tuser) >> 4) & 0xFFFFu)
#define JV_TUSER_SLICE(tuser)  (((uint32_t)(tuser) >> 20) & 0x1FFu)
#define JV_PKT_JPEG_HEADER     0u
#define JV_PKT_JPEG_SLICE      1u
#define JV_PKT_LINK_HEADER     2u
#define JV_PKT_LINK_SLICE      3u

#endif
