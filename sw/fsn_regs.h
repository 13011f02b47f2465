#ifndef FSN_REGS_H
#define FSN_REGS_H

#include <stdint.h>

/* register offsets on the APB port */
#define FSN_ID              0x000u
#define FSN_BUILD           0x004u
#define FSN_CONTROL         0x010u
#define FSN_STATUS          0x014u
#define FSN_IRQ_STATUS      0x018u
#define FSN_IRQ_ENABLE      0x01Cu
#define FSN_POOL_BASE_LO    0x020u
#define FSN_POOL_BASE_HI    0x024u
#define FSN_POOL_CHUNKS     0x028u
#define FSN_AGE_LIMIT       0x02Cu
#define FSN_LAST_EPOCH      0x030u
#define FSN_VERTEX_LIMIT    0x034u
#define FSN_LOG_HEAD        0x040u
#define FSN_LOG_INFO_LO     0x044u
#define FSN_LOG_INFO_HI     0x048u
#define FSN_EVENT(n)        (0x100u + 4u * (uint32_t)(n))
#define FSN_READ_BYTES_LO   0x200u
#define FSN_READ_BYTES_HI   0x204u
#define FSN_WRITE_BYTES_LO  0x208u
#define FSN_WRITE_BYTES_HI  0x20Cu
#define FSN_ACCESS_TIME_LO  0x210u
#define FSN_ACCESS_TIME_HI  0x214u
#define FSN_READ_BURSTS     0x218u
#define FSN_WRITE_BURSTS    0x21Cu
#define FSN_DRAM_T_RP       0x240u
#define FSN_DRAM_T_RCD      0x244u
#define FSN_DRAM_T_AC       0x248u
#define FSN_DRAM_T_CK       0x24Cu
#define FSN_DRAM_WIDTH      0x250u

#define FSN_ID_VALUE        0x46534E01u

/* BUILD */
#define FSN_BUILD_LANES(v)      ((v) & 0xFu)
#define FSN_BUILD_TARGETS(v)    (((v) >> 4) & 0xFu)
#define FSN_BUILD_TILE_SIZE(v)  (((v) >> 8) & 0xFFu)
#define FSN_BUILD_TAGS(v)       (((v) >> 16) & 0xFFFFu)

/* CONTROL; keep ENABLE set when writing a one-shot bit */
#define FSN_CONTROL_ENABLE          (1u << 0)
#define FSN_CONTROL_SOFT_ABORT      (1u << 1)
#define FSN_CONTROL_COUNTER_CLEAR   (1u << 2)
#define FSN_CONTROL_EPOCH_RESTART   (1u << 3)

/* STATUS */
#define FSN_STATUS_IDLE             (1u << 0)
#define FSN_STATUS_PHASE(v)         (((v) >> 1) & 0x7u)
#define FSN_STATUS_BUSY             (1u << 4)
#define FSN_STATUS_ERROR_PENDING    (1u << 5)
#define FSN_STATUS_ABORT            (1u << 6)
#define FSN_STATUS_LOG_OVERFLOW     (1u << 7)
#define FSN_STATUS_IN_PASS          (1u << 8)
#define FSN_STATUS_DISCARD          (1u << 9)
#define FSN_STATUS_SLOTS_USED(v)    (((v) >> 16) & 0xFFu)

#define FSN_PHASE_IDLE      0u
#define FSN_PHASE_BIN       1u
#define FSN_PHASE_PARTIAL   2u
#define FSN_PHASE_FINAL     3u
#define FSN_PHASE_DRAIN     4u

/* IRQ_STATUS and IRQ_ENABLE */
#define FSN_IRQ_ERROR           (1u << 0)
#define FSN_IRQ_PASS_DONE       (1u << 1)
#define FSN_IRQ_ABORT_DONE      (1u << 2)
#define FSN_IRQ_LOG_OVERFLOW    (1u << 3)

/* LOG_HEAD; reading LOG_INFO_HI removes the entry */
#define FSN_LOG_CODE(v)         ((v) & 0xFFu)
#define FSN_LOG_SOURCE(v)       (((v) >> 8) & 0xFu)
#define FSN_LOG_ABORT           (1u << 12)
#define FSN_LOG_EMPTY           (1u << 16)
#define FSN_LOG_OVERFLOW        (1u << 17)
#define FSN_LOG_COUNT(v)        (((v) >> 24) & 0x1Fu)

#define FSN_LOG_SOURCE_COMMAND  8u
#define FSN_LOG_SOURCE_SEQUENCE 9u

/* command errors: LOG_INFO_LO holds the packet number, LOG_INFO_HI the word index */
#define FSN_LOG_WORD_INDEX(info_hi)  ((info_hi) & 0xFFu)

/* error codes */
#define FSN_ERR_NONE            0x00u
#define FSN_ERR_OPCODE          0x01u
#define FSN_ERR_LENGTH          0x02u
#define FSN_ERR_RESERVED        0x03u
#define FSN_ERR_RANGE           0x04u
#define FSN_ERR_PHASE           0x05u
#define FSN_ERR_COMBINATION     0x06u
#define FSN_ERR_VERTEX_COUNT    0x07u
#define FSN_ERR_OVERLAP         0x08u
#define FSN_ERR_NONFINITE       0x10u
#define FSN_ERR_POOL_PRIMITIVE  0x20u
#define FSN_ERR_POOL_TOO_SMALL  0x21u
#define FSN_ERR_POOL_OVERFLOW   0x22u
#define FSN_ERR_TAG_UNKNOWN     0x30u
#define FSN_ERR_TAG_DUPLICATE   0x31u
#define FSN_ERR_TAG_GENERATION  0x32u
#define FSN_ERR_TAG_LANE        0x33u
#define FSN_ERR_QUAD_LOST       0x34u
#define FSN_ERR_UNDECLARED      0x35u
#define FSN_ERR_POINTER         0x40u
#define FSN_ERR_CHAIN           0x41u
#define FSN_ERR_AXI_SLVERR      0x50u
#define FSN_ERR_AXI_DECERR      0x51u
#define FSN_ERR_CLIP_PENDING    0x60u

/* event counters, FSN_EVENT(n) */
#define FSN_EVENT_QUADS_RETIRED          0u
#define FSN_EVENT_QUADS_DISPATCHED       1u
#define FSN_EVENT_QUADS_EARLY_KILLED     2u
#define FSN_EVENT_QUADS_RASTERIZED       3u
#define FSN_EVENT_TILE_SKIPPED           4u
#define FSN_EVENT_TILE_WRITTEN           5u
#define FSN_EVENT_TILE_RENDERED          6u
#define FSN_EVENT_BIN_ENTRY              7u
#define FSN_EVENT_TRI_BINNED             8u
#define FSN_EVENT_TRI_CULLED_DEGENERATE  9u
#define FSN_EVENT_TRI_CULLED_FACING      10u
#define FSN_EVENT_TRI_CULLED_FRUSTUM     11u
#define FSN_EVENT_TRI_CULLED_NONFINITE   12u
#define FSN_EVENT_TRI_NEEDS_CLIP         13u
#define FSN_EVENT_TRI_ASSEMBLED          14u
#define FSN_EVENT_PARTIAL_RENDER         15u
#define FSN_EVENT_HIZ_REJECT             16u

/* command packets: opcode in bits 7:0, length in words in bits 15:8 */
#define FSN_OP_PASS_BEGIN       0x01u
#define FSN_OP_PASS_END         0x02u
#define FSN_OP_VIEWPORT         0x10u
#define FSN_OP_SCISSOR          0x11u
#define FSN_OP_RASTER           0x12u
#define FSN_OP_DEPTH            0x13u
#define FSN_OP_STENCIL          0x14u
#define FSN_OP_BLEND_TARGET     0x15u
#define FSN_OP_BLEND_CONSTANT   0x16u
#define FSN_OP_DITHER           0x17u
#define FSN_OP_DRAW             0x20u

#define FSN_LEN_PASS_BEGIN      20u
#define FSN_LEN_PASS_END        1u
#define FSN_LEN_VIEWPORT        3u
#define FSN_LEN_SCISSOR         2u
#define FSN_LEN_RASTER          1u
#define FSN_LEN_DEPTH           1u
#define FSN_LEN_STENCIL         3u
#define FSN_LEN_BLEND_TARGET    2u
#define FSN_LEN_BLEND_CONSTANT  3u
#define FSN_LEN_DITHER          1u
#define FSN_LEN_DRAW            2u

#define FSN_HEADER(op, len, fields) \
  ((uint64_t)(op) | ((uint64_t)(len) << 8) | ((uint64_t)(fields) << 16))

#define FSN_MIN_POOL_CHUNKS     3u

#endif
