#ifndef HW_ORC_REGS_H
#define HW_ORC_REGS_H

#include <stdint.h>

/* register offsets on the AXI4-Lite port */
#define HW_ORC_ID              0x000u
#define HW_ORC_VERSION         0x004u
#define HW_ORC_CAP             0x008u
#define HW_ORC_CTRL            0x00cu
#define HW_ORC_STATUS          0x010u
#define HW_ORC_RING_TAIL       0x014u
#define HW_ORC_RING_HEAD       0x018u
#define HW_ORC_RING_DONE       0x01cu
#define HW_ORC_ABORT           0x020u
#define HW_ORC_IRQ_STATUS      0x024u
#define HW_ORC_IRQ_ENABLE      0x028u
#define HW_ORC_GLOBAL_ERR      0x02cu
#define HW_ORC_ECC_COUNT       0x030u
#define HW_ORC_ABORT_INFO      0x034u
#define HW_ORC_RING_BASE       0x400u
#define HW_ORC_RING_SLOTS      16u
#define HW_ORC_RING_SLOT_BYTES 64u
#define HW_ORC_RING_WORD(slot, word) \
  (HW_ORC_RING_BASE + HW_ORC_RING_SLOT_BYTES * (slot) + 4u * (word))

#define HW_ORC_ID_VALUE        0x48574f52u
#define HW_ORC_VERSION_VALUE   0x00010000u

/* CAP */
#define HW_ORC_CAP_INF         (1u << 0)
#define HW_ORC_CAP_FLT         (1u << 1)
#define HW_ORC_CAP_SLOTS(v)    (((v) >> 8) & 0xfu)
#define HW_ORC_CAP_ENGINES(v)  (((v) >> 12) & 0xfu)
#define HW_ORC_CAP_RING(v)     (((v) >> 16) & 0x1fu)

/* CTRL and STATUS */
#define HW_ORC_CTRL_ENABLE     (1u << 0)
#define HW_ORC_STATUS_IDLE     (1u << 0)
#define HW_ORC_STATUS_ABORTING (1u << 1)
#define HW_ORC_STATUS_BUSY(v)  (((v) >> 4) & 0xfu)

/* ABORT */
#define HW_ORC_ABORT_INDEX(i)  ((uint32_t)(i) & 0xfu)
#define HW_ORC_ABORT_ALL       (1u << 31)

/* IRQ_STATUS and IRQ_ENABLE */
#define HW_ORC_IRQ_RECORD        (1u << 0)
#define HW_ORC_IRQ_JOB_ERROR     (1u << 1)
#define HW_ORC_IRQ_ABORT_IGNORED (1u << 2)
#define HW_ORC_IRQ_GLOBAL_ERR    (1u << 3)
#define HW_ORC_IRQ_IDLE          (1u << 4)
#define HW_ORC_IRQ_ECC           (1u << 5)

/* GLOBAL_ERR and ABORT_INFO */
#define HW_ORC_INFO_VALID      (1u << 0)
#define HW_ORC_INFO_INDEX(v)   (((v) >> 4) & 0xfu)

/* descriptor word 1 */
#define HW_ORC_CODEC_NONE      0u
#define HW_ORC_CODEC_ZLIB      1u
#define HW_ORC_WIDTH_8         0u
#define HW_ORC_WIDTH_16        1u
#define HW_ORC_WIDTH_32        2u
#define HW_ORC_WIDTH_64        3u
#define HW_ORC_MODE_NONE       0u
#define HW_ORC_MODE_PRED       1u
#define HW_ORC_MODE_BITMAP     2u
#define HW_ORC_MODE_PRED_BITMAP 3u
#define HW_ORC_OP_LT           0u
#define HW_ORC_OP_LE           1u
#define HW_ORC_OP_GT           2u
#define HW_ORC_OP_GE           3u
#define HW_ORC_OP_EQ           4u
#define HW_ORC_OP_NE           5u
#define HW_ORC_CONTROL(stream_hi, codec, width, is_signed, bmo_en, mode, op_a, op_b) \
  (((uint32_t)(stream_hi) & 0xffu) | (((uint32_t)(codec) & 3u) << 8) |             \
   (((uint32_t)(width) & 3u) << 10) | (((uint32_t)(is_signed) & 1u) << 12) |        \
   (((uint32_t)(bmo_en) & 1u) << 13) | (((uint32_t)(mode) & 7u) << 16) |            \
   (((uint32_t)(op_a) & 7u) << 20) | (((uint32_t)(op_b) & 7u) << 24))

struct hw_orc_desc {
  uint32_t stream_lo;
  uint32_t control;
  uint32_t stream_len;
  uint32_t chunk_limit;
  uint32_t count;
  uint32_t out_capacity;
  uint32_t out_lo;
  uint32_t bitmap_in_lo;
  uint32_t bitmap_out_lo;
  uint32_t record_lo;
  uint32_t addr_hi;
  uint32_t reserved;
  uint32_t bound_a_lo;
  uint32_t bound_a_hi;
  uint32_t bound_b_lo;
  uint32_t bound_b_hi;
};

/* completion record */
#define HW_ORC_REC_VALID          (1u << 31)
#define HW_ORC_REC_INDEX(w0)      ((w0) & 0xfu)
#define HW_ORC_REC_STATUS(w0)     (((w0) >> 8) & 3u)
#define HW_ORC_REC_CODE(w0)       (((w0) >> 16) & 0xffu)
#define HW_ORC_STATUS_DONE        0u
#define HW_ORC_STATUS_ERROR       1u
#define HW_ORC_STATUS_ABORTED     2u

struct hw_orc_record {
  uint32_t status;
  uint32_t err_offset;
  uint32_t dec_offset_lo;
  uint32_t dec_offset_hi;
  uint32_t values;
  uint32_t rows;
  uint32_t out_bytes;
  uint32_t bitmap_bytes;
  uint32_t ecc_fixed;
  uint32_t reserved[7];
};

/* error codes */
#define HW_ORC_ERR_DESC_CODEC        0x01u
#define HW_ORC_ERR_DESC_CHUNK_LIMIT  0x02u
#define HW_ORC_ERR_DESC_MODE         0x03u
#define HW_ORC_ERR_DESC_OPERATOR     0x04u
#define HW_ORC_ERR_DESC_WINDOW       0x05u
#define HW_ORC_ERR_CHUNK_OVER_LIMIT  0x10u
#define HW_ORC_ERR_CHUNK_PAST_END    0x11u
#define HW_ORC_ERR_CHUNK_NO_INFLATE  0x12u
#define HW_ORC_ERR_INF_FIRST         0x20u
#define HW_ORC_ERR_INF_LAST          0x2eu
#define HW_ORC_ERR_STG_ECC           0x30u
#define HW_ORC_ERR_HDR_TRUNCATED     0x40u
#define HW_ORC_ERR_HDR_VARINT        0x41u
#define HW_ORC_ERR_HDR_PB_WIDTH      0x42u
#define HW_ORC_ERR_HDR_PB_INDEX      0x43u
#define HW_ORC_ERR_HDR_PB_FILLER     0x44u
#define HW_ORC_ERR_HDR_PB_UNBUILT    0x45u
#define HW_ORC_ERR_DEC_WIDTH         0x50u
#define HW_ORC_ERR_DEC_COUNT_OVER    0x51u
#define HW_ORC_ERR_DEC_COUNT_SHORT   0x52u
#define HW_ORC_ERR_OUT_OVERFLOW      0x60u
#define HW_ORC_ERR_BUS_READ          0x61u
#define HW_ORC_ERR_BUS_WRITE         0x62u

#endif
