/* Pigeonhole-FH register and record definitions */

#ifndef PFH_REGS_H
#define PFH_REGS_H

#include <stdint.h>

/* Identification */
#define PFH_ID_VALUE 0x50464801u

/* Global registers */
#define PFH_REG_ID 0x00000u
#define PFH_REG_BUILD 0x00004u
#define PFH_REG_STEP_LIMIT 0x0000Cu
#define PFH_REG_STORE_FREE 0x00010u
#define PFH_REG_BANK_ACTIVE 0x00020u
#define PFH_REG_BANK_BUSY 0x00024u
#define PFH_REG_BANK_SWAP 0x00028u

#define PFH_BUILD_LINES(v) ((v) & 0xFu)
#define PFH_BUILD_FEEDS(v) (((v) >> 4) & 0xFu)
#define PFH_BUILD_ENGINES(v) (((v) >> 8) & 0xFu)
#define PFH_BUILD_STORE_KIB(v) (((v) >> 16) & 0xFFFFu)

#define PFH_STEP_LIMIT_RESET 64u

/* Protocol slots */
#define PFH_PROTO_SLOTS 8u
#define PFH_REG_SLOT_CFG(s) (0x00100u + 8u * (uint32_t)(s))
#define PFH_SLOT_CFG_TYPE_OFFSET_MASK 0x7Fu

/* Match table */
#define PFH_MATCH_ENTRIES 64u
#define PFH_REG_MATCH_GROUP(i) (0x01000u + 16u * (uint32_t)(i))
#define PFH_REG_MATCH_PORT(i) (0x01004u + 16u * (uint32_t)(i))
#define PFH_REG_MATCH_CTRL(i) (0x01008u + 16u * (uint32_t)(i))
#define PFH_MATCH_CTRL_FEED(f) ((uint32_t)(f) & 0x3u)
#define PFH_MATCH_CTRL_SIDE_B (1u << 8)
#define PFH_MATCH_CTRL_VALID (1u << 31)

/* Feed registers */
#define PFH_FEED_BASE(f) (0x02000u + 256u * (uint32_t)(f))
#define PFH_REG_FEED_CTRL(f) (PFH_FEED_BASE(f) + 0x00u)
#define PFH_REG_HDR_SESSION(f) (PFH_FEED_BASE(f) + 0x04u)
#define PFH_REG_HDR_SEQ(f) (PFH_FEED_BASE(f) + 0x08u)
#define PFH_REG_HDR_COUNT(f) (PFH_FEED_BASE(f) + 0x0Cu)
#define PFH_REG_FRAMING(f) (PFH_FEED_BASE(f) + 0x10u)
#define PFH_REG_MSG(f) (PFH_FEED_BASE(f) + 0x14u)
#define PFH_REG_HOLD(f) (PFH_FEED_BASE(f) + 0x18u)
#define PFH_REG_ABANDON(f) (PFH_FEED_BASE(f) + 0x1Cu)
#define PFH_REG_QUOTA(f) (PFH_FEED_BASE(f) + 0x20u)
#define PFH_REG_DRAIN_THRESHOLD(f) (PFH_FEED_BASE(f) + 0x24u)
#define PFH_REG_HIGH_WATER(f) (PFH_FEED_BASE(f) + 0x28u)
#define PFH_REG_FIRST_SEQ_LO(f) (PFH_FEED_BASE(f) + 0x30u)
#define PFH_REG_FIRST_SEQ_HI(f) (PFH_FEED_BASE(f) + 0x34u)
#define PFH_REG_NEXT_SEQ_LO(f) (PFH_FEED_BASE(f) + 0x40u)
#define PFH_REG_NEXT_SEQ_HI(f) (PFH_FEED_BASE(f) + 0x44u)
#define PFH_REG_SESSION_LO(f) (PFH_FEED_BASE(f) + 0x48u)
#define PFH_REG_SESSION_HI(f) (PFH_FEED_BASE(f) + 0x4Cu)
#define PFH_REG_STATE(f) (PFH_FEED_BASE(f) + 0x50u)
#define PFH_REG_HELD(f) (PFH_FEED_BASE(f) + 0x54u)

#define PFH_FEED_CTRL_ENABLE (1u << 0)
#define PFH_FEED_CTRL_PUBLISH (1u << 1)
#define PFH_FEED_CTRL_PER_PACKET (1u << 2)
#define PFH_FEED_CTRL_FIRST_SEEN (1u << 3)

#define PFH_HDR_FIELD(offset, wide, big_endian, present)                   \
  (((uint32_t)(offset) & 0x3Fu) | ((uint32_t)((wide) ? 1u : 0u) << 8) | \
   ((uint32_t)((big_endian) ? 1u : 0u) << 9) |                            \
   ((uint32_t)((present) ? 1u : 0u) << 10))

#define PFH_LEN_FIXED 0u
#define PFH_LEN_1BYTE 1u
#define PFH_LEN_2BYTE 2u
#define PFH_LEN_4BYTE 3u
#define PFH_FRAMING(hdr_len, len_offset, len_width, len_big_endian, len_adjust) \
  (((uint32_t)(hdr_len) & 0xFFu) | (((uint32_t)(len_offset) & 0x7Fu) << 8) |  \
   (((uint32_t)(len_width) & 0x3u) << 16) |                                    \
   ((uint32_t)((len_big_endian) ? 1u : 0u) << 18) |                            \
   (((uint32_t)(len_adjust) & 0xFFu) << 24))

#define PFH_MSG(min_msg_len, slot) \
  (((uint32_t)(min_msg_len) & 0xFFu) | (((uint32_t)(slot) & 0x7u) << 8))

#define PFH_HOLD_MIN 425u
#define PFH_HOLD_MAX 425000u
#define PFH_DRAIN_THRESHOLD_RESET 32u
#define PFH_HIGH_WATER_RESET 48u

#define PFH_STATE_DIRECT (1u << 0)
#define PFH_STATE_FLUSHING (1u << 1)
#define PFH_STATE_OPEN_GAPS(v) (((v) >> 8) & 0x1Fu)

/* Counters */
#define PFH_CNT_PACKETS 0u
#define PFH_CNT_DUPLICATES 1u
#define PFH_CNT_GAPS 2u
#define PFH_CNT_RECOVERED 3u
#define PFH_CNT_LATE 4u
#define PFH_CNT_DROPPED 5u
#define PFH_CNT_MALFORMED 6u
#define PFH_CNT_ERRORS 7u
#define PFH_CNT_KINDS 8u
#define PFH_SRC_RECOVERY 8u
#define PFH_REG_SRC_CNT_LO(s, k) (0x04000u + 64u * (uint32_t)(s) + 8u * (uint32_t)(k))
#define PFH_REG_SRC_CNT_HI(s, k) (PFH_REG_SRC_CNT_LO(s, k) + 4u)
#define PFH_REG_FEED_CNT_LO(f, k) (0x05000u + 64u * (uint32_t)(f) + 8u * (uint32_t)(k))
#define PFH_REG_FEED_CNT_HI(f, k) (PFH_REG_FEED_CNT_LO(f, k) + 4u)

/* Microcode windows, shadow bank */
#define PFH_JT_ENTRIES 256u
#define PFH_UC_WORDS 512u
#define PFH_REG_JT(s, t) (0x08000u + 1024u * (uint32_t)(s) + 4u * (uint32_t)(t))
#define PFH_JT_ENTRY(start) ((1u << 9) | ((uint32_t)(start) & 0x1FFu))
#define PFH_REG_UC(s, p, w) \
  (0x10000u + 8192u * (uint32_t)(s) + 16u * (uint32_t)(p) + 4u * (uint32_t)(w))

/* AXI4-Lite responses */
#define PFH_RESP_OKAY 0u
#define PFH_RESP_SLVERR 2u

/* Microword fields, bit positions in the 128-bit word */
#define PFH_UW_SLOT_LSB(k) (18u * (uint32_t)(k))
#define PFH_UW_SLOT_DEST 0u
#define PFH_UW_SLOT_WIDTH 6u
#define PFH_UW_SLOT_BIG_ENDIAN 9u
#define PFH_UW_SLOT_SIGN 10u
#define PFH_UW_SLOT_FIELD_MODE 11u
#define PFH_UW_SLOT_OFFSET 12u
#define PFH_UW_CONV_LSB 72u
#define PFH_UW_CONV_DEST 0u
#define PFH_UW_CONV_SCALE 6u
#define PFH_UW_CONV_LEN 11u
#define PFH_UW_CONV_OFFSET 16u
#define PFH_UW_CONV_FIELD_MODE 22u
#define PFH_UW_CONV_OP 23u
#define PFH_UW_SEQ_OP 97u
#define PFH_UW_COND 99u
#define PFH_UW_CMP_SLOT 101u
#define PFH_UW_IMM 103u
#define PFH_UW_TARGET 111u
#define PFH_UW_ADV_KIND 120u
#define PFH_UW_ADV_AMOUNT 122u

#define PFH_DEST_NONE 63u

#define PFH_SEQ_NEXT 0u
#define PFH_SEQ_END 1u
#define PFH_SEQ_BRANCH 2u
#define PFH_SEQ_JUMP 3u
#define PFH_COND_EQ 0u
#define PFH_COND_NE 1u
#define PFH_COND_LT 2u
#define PFH_COND_GE 3u
#define PFH_COND_WRITE_ACTION 1u
#define PFH_ADV_NONE 0u
#define PFH_ADV_BYTES 1u
#define PFH_ADV_FIELDS 2u
#define PFH_ADV_CONV 3u
#define PFH_CONV_NONE 0u
#define PFH_CONV_ASCII 1u
#define PFH_CONV_VARINT 2u
#define PFH_CONV_BINARY 3u
#define PFH_CONV_LEN_BINARY(width, big_endian, is_signed)              \
  ((((uint32_t)(width) - 1u) & 0x7u) | ((uint32_t)((big_endian) ? 1u : 0u) << 3) | \
   ((uint32_t)((is_signed) ? 1u : 0u) << 4))
#define PFH_CONV_LEN_VARINT(is_signed) ((uint32_t)((is_signed) ? 1u : 0u) << 4)

/* Records */
#define PFH_REC_BYTES 64u
#define PFH_REC_HDR_BYTES 24u
#define PFH_REC_BODY_BYTES 40u
#define PFH_REC_KIND 0u
#define PFH_REC_FLAGS 1u
#define PFH_REC_FEED_SOURCE 2u
#define PFH_REC_SLOT 3u
#define PFH_REC_TYPE 4u
#define PFH_REC_ACTION 5u
#define PFH_REC_INDEX 6u
#define PFH_REC_SEQ 8u
#define PFH_REC_TIME 16u
#define PFH_REC_BODY 24u

#define PFH_KIND_MESSAGE 0u
#define PFH_KIND_GAP 1u
#define PFH_KIND_ABANDON 2u
#define PFH_KIND_SESSION 3u
#define PFH_KIND_ERROR 4u

#define PFH_FLAG_RECOVERED (1u << 0)
#define PFH_FLAG_OUT_OF_ORDER (1u << 1)
#define PFH_FLAG_FIELD_ERROR (1u << 2)
#define PFH_FLAG_FRAME_ERROR (1u << 3)

#define PFH_SOURCE_RECOVERY 0xEu
#define PFH_SOURCE_NONE 0xFu

#define PFH_CAUSE_HOLD_EXPIRY 1u
#define PFH_CAUSE_ABANDON 2u
#define PFH_CAUSE_QUOTA 3u
#define PFH_CAUSE_TABLE_FULL 4u
#define PFH_CAUSE_SESSION 5u
#define PFH_CAUSE_LEN_PAST_END 16u
#define PFH_CAUSE_ZERO_LEN 17u
#define PFH_CAUSE_COUNT_MISMATCH 18u
#define PFH_CAUSE_OVERSIZE 19u
#define PFH_CAUSE_UNKNOWN_TYPE 20u
#define PFH_CAUSE_STEP_LIMIT 21u
#define PFH_CAUSE_FRAME_ERROR 22u

/* Recovery requests */
#define PFH_REQ_BEATS 4u
#define PFH_REQ_TAG 0xA5u
#define PFH_REQ_FEED(beat0) ((uint32_t)(((beat0) >> 48) & 0xFFu))

#endif
