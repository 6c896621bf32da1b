/* Bandon-FBC register map, offsets from the block's APB base */

#ifndef BDN_FBC_REGS_H
#define BDN_FBC_REGS_H

#define BDN_ID                 0x000u
#define BDN_CTRL               0x004u
#define BDN_STATUS             0x008u
#define BDN_IRQ_STATUS         0x00Cu
#define BDN_IRQ_MASK           0x010u
#define BDN_JOB_COUNT          0x014u
#define BDN_FAULT_LOG          0x018u
#define BDN_FAULT_OVERFLOW     0x01Cu
#define BDN_ECC_CORRECTED      0x020u
#define BDN_STALE_COUNT        0x024u
#define BDN_ILLEGAL_READS      0x028u
#define BDN_REFUSED_WRITES     0x02Cu

/* Shadow descriptor */
#define BDN_FORMAT             0x040u
#define BDN_FRAME              0x044u
#define BDN_TAGS               0x048u
#define BDN_WINDOW             0x04Cu
#define BDN_RING               0x050u
#define BDN_TIMEOUT            0x054u
#define BDN_CONCEAL            0x058u
#define BDN_TARGET_HEADER_Y    0x060u
#define BDN_TARGET_HEADER_C    0x064u
#define BDN_TARGET_DATA_Y      0x068u
#define BDN_TARGET_DATA_C      0x06Cu
#define BDN_REF_HEADER_Y       0x070u
#define BDN_REF_HEADER_C       0x074u
#define BDN_REF_DATA_Y         0x078u
#define BDN_REF_DATA_C         0x07Cu

/* Read-only copy of the active job's descriptor */
#define BDN_ACTIVE_OFFSET      0x080u
#define BDN_ACTIVE(reg)        ((reg) + BDN_ACTIVE_OFFSET)

/* Fault records per cause, after the once-per-tile filter */
#define BDN_FAULT_COUNT(cause) (0x100u + 4u * (cause))

/* Traffic counters */
#define BDN_SECTORS_WRITTEN    0x140u
#define BDN_SECTORS_READ       0x144u
#define BDN_RECORD_READS       0x148u
#define BDN_HEADER_READS       0x14Cu
#define BDN_TILES_HIT          0x150u
#define BDN_TILES_MERGED       0x154u
#define BDN_TILES_MISSED       0x158u
#define BDN_TILES_FAULTED      0x15Cu

#define BDN_ID_VALUE           0xBDF00001u

/* Codec aperture address bit that carries the frame parity */
#define BDN_APT_PARITY_SHIFT   25
#define BDN_APT_PARITY         (1u << BDN_APT_PARITY_SHIFT)

/* CTRL */
#define BDN_CTRL_ARM           (1u << 0)
#define BDN_CTRL_ABORT         (1u << 1)

/* STATUS */
#define BDN_STATUS_ACTIVE      (1u << 0)
#define BDN_STATUS_ARMED       (1u << 1)
#define BDN_STATUS_DRAIN       (1u << 2)
#define BDN_STATUS_ABORTING    (1u << 3)
#define BDN_STATUS_PARITY      (1u << 4)

/* IRQ_STATUS (write one to clear) and IRQ_MASK */
#define BDN_IRQ_JOB_DONE       (1u << 0)
#define BDN_IRQ_FAULT_LOGGED   (1u << 1)
#define BDN_IRQ_ABORT_DONE     (1u << 2)
#define BDN_IRQ_LOG_OVERFLOW   (1u << 3)

/* FAULT_LOG, read pops the oldest record */
#define BDN_FAULT_COL_SHIFT        0
#define BDN_FAULT_COL_MASK         0x0000003Fu
#define BDN_FAULT_ROW_SHIFT        6
#define BDN_FAULT_ROW_MASK         0x00007FC0u
#define BDN_FAULT_PLANE_SHIFT      15
#define BDN_FAULT_PLANE_MASK       0x00008000u
#define BDN_FAULT_TAG_SHIFT        16
#define BDN_FAULT_TAG_MASK         0x00FF0000u
#define BDN_FAULT_CAUSE_SHIFT      24
#define BDN_FAULT_CAUSE_MASK       0x0F000000u
#define BDN_FAULT_RECOVERED_SHIFT  28
#define BDN_FAULT_RECOVERED_MASK   0x10000000u
#define BDN_FAULT_VALID_SHIFT      31
#define BDN_FAULT_VALID_MASK       0x80000000u

/* Fault causes */
#define BDN_CAUSE_CRC              1u
#define BDN_CAUSE_LENGTH           2u
#define BDN_CAUSE_HEADER           3u
#define BDN_CAUSE_HEADER_TAG       4u
#define BDN_CAUSE_ECC              5u
#define BDN_CAUSE_READ_TIMEOUT     6u
#define BDN_CAUSE_READ_ERROR       7u
#define BDN_CAUSE_HEADER_READ      8u
#define BDN_CAUSE_WRITE_ERROR      9u
#define BDN_CAUSE_WRITE_TIMEOUT    10u
#define BDN_CAUSE_HEADER_WRITE     11u
#define BDN_CAUSE_PARTIAL_WRITE    12u

/* FORMAT */
#define BDN_FORMAT_DEPTH10         (1u << 0)
#define BDN_FORMAT_CONCEAL_SLVERR  (1u << 1)
#define BDN_FORMAT_FRAME_PARITY    (1u << 2)

/* FRAME */
#define BDN_FRAME_WIDTH_SHIFT      0
#define BDN_FRAME_WIDTH_MASK       0x0000007Fu
#define BDN_FRAME_HEIGHT_SHIFT     16
#define BDN_FRAME_HEIGHT_MASK      0x03FF0000u

/* TAGS */
#define BDN_TAGS_TARGET_SHIFT      0
#define BDN_TAGS_TARGET_MASK       0x000000FFu
#define BDN_TAGS_REFERENCE_SHIFT   8
#define BDN_TAGS_REFERENCE_MASK    0x0000FF00u

/* WINDOW */
#define BDN_WINDOW_LUMA_ROWS_SHIFT        0
#define BDN_WINDOW_LUMA_ROWS_MASK         0x0000007Fu
#define BDN_WINDOW_LUMA_TRAILING_SHIFT    8
#define BDN_WINDOW_LUMA_TRAILING_MASK     0x00007F00u
#define BDN_WINDOW_CHROMA_ROWS_SHIFT      16
#define BDN_WINDOW_CHROMA_ROWS_MASK       0x007F0000u
#define BDN_WINDOW_CHROMA_TRAILING_SHIFT  24
#define BDN_WINDOW_CHROMA_TRAILING_MASK   0x7F000000u

/* RING */
#define BDN_RING_LUMA_SECTORS_SHIFT  0
#define BDN_RING_LUMA_SECTORS_MASK   0x00003FFFu

/* TIMEOUT */
#define BDN_TIMEOUT_READ_SHIFT     0
#define BDN_TIMEOUT_READ_MASK      0x0000FFFFu
#define BDN_TIMEOUT_WRITE_SHIFT    16
#define BDN_TIMEOUT_WRITE_MASK     0xFFFF0000u

/* CONCEAL */
#define BDN_CONCEAL_Y_SHIFT        0
#define BDN_CONCEAL_Y_MASK         0x000003FFu
#define BDN_CONCEAL_CB_SHIFT       10
#define BDN_CONCEAL_CB_MASK        0x000FFC00u
#define BDN_CONCEAL_CR_SHIFT       20
#define BDN_CONCEAL_CR_MASK        0x3FF00000u

/* Base registers hold address bits 39:12 */
#define BDN_BASE_SHIFT             12
#define BDN_BASE_MASK              0x0FFFFFFFu

#endif
