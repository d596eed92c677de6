/* Dentex-PP register map */

#ifndef DTX_REGS_H
#define DTX_REGS_H

/* Identification and control */
#define DTX_REG_ID                    0x0000u
#define DTX_REG_BUILD                 0x0004u
#define DTX_REG_CONTROL               0x0008u
#define DTX_REG_STATUS                0x000Cu

/* Commit and epochs */
#define DTX_REG_COMMIT                0x0010u
#define DTX_REG_COMMIT_STATUS         0x0014u
#define DTX_REG_INFLIGHT0             0x0018u
#define DTX_REG_INFLIGHT1             0x001Cu

/* Frame limits per source */
#define DTX_REG_FRAME_LIMIT0          0x0020u
#define DTX_REG_FRAME_LIMIT1          0x0024u
#define DTX_REG_FRAME_LIMIT_CPU       0x0028u

/* Reason dispositions, one bit per reason, set means punt */
#define DTX_REG_PUNT_MASK_LO          0x0030u
#define DTX_REG_PUNT_MASK_HI          0x0034u

/* Banked configuration write */
#define DTX_REG_CFG_WRITE             0x0040u

/* Tokens */
#define DTX_REG_TOKEN_ADDR            0x0050u
#define DTX_REG_TOKEN_CMD             0x0054u
#define DTX_REG_TOKEN_STATUS          0x0058u

/* Responses */
#define DTX_REG_RESP_STATUS           0x0060u
#define DTX_REG_RESP_POP              0x0064u
#define DTX_REG_RESP_DATA             0x0080u
#define DTX_RESP_DATA_WORDS           16u

/* Staging words, word 0 holds bits 31 to 0 */
#define DTX_REG_STAGING               0x0100u
#define DTX_STAGING_WORDS             16u

/* Counters */
#define DTX_REG_PKT_IN                0x0200u
#define DTX_REG_PKT_OUT               0x0210u
#define DTX_REG_DROP_COUNT            0x0400u
#define DTX_REG_PUNT_COUNT            0x0500u
#define DTX_REG_PARSE_ERROR_COUNT     0x0600u

#define DTX_REG_PKT_IN_SRC(s)         (DTX_REG_PKT_IN + 4u * (s))
#define DTX_REG_PKT_OUT_SRC(s)        (DTX_REG_PKT_OUT + 4u * (s))
#define DTX_REG_DROP_COUNT_REASON(r)  (DTX_REG_DROP_COUNT + 4u * (r))
#define DTX_REG_PUNT_COUNT_REASON(r)  (DTX_REG_PUNT_COUNT + 4u * (r))
#define DTX_REG_PARSE_ERROR_COUNT_REASON(r) (DTX_REG_PARSE_ERROR_COUNT + 4u * (r))

/* CONTROL */
#define DTX_CONTROL_ENABLE_BIT        0u

/* STATUS */
#define DTX_STATUS_INIT_DONE_BIT      0u
#define DTX_STATUS_COMMITTED_BIT      1u
#define DTX_STATUS_TOKEN_FULL_BIT     2u
#define DTX_STATUS_RESP_VALID_BIT     3u

/* COMMIT_STATUS */
#define DTX_COMMIT_ACTIVE_EPOCH_BIT   0u
#define DTX_COMMIT_DRAINING_BIT       1u
#define DTX_COMMIT_ENGINE_BUSY_BIT    2u
#define DTX_COMMIT_DONE_ONCE_BIT      3u
#define DTX_COMMIT_PENDING_BIT        4u

/* BUILD */
#define DTX_BUILD_STAGES_LSB          0u
#define DTX_BUILD_STAGES_MASK         0xFFu
#define DTX_BUILD_EGRESS_BIT          8u

/* FRAME_LIMIT */
#define DTX_FRAME_LIMIT_MASK          0x3FFFu
#define DTX_FRAME_LIMIT_MAX           9216u

/* CFG_WRITE */
#define DTX_CFG_WRITE_BANK_BIT        31u
#define DTX_CFG_WRITE_TARGET_LSB      24u
#define DTX_CFG_WRITE_TARGET_MASK     0x3Fu
#define DTX_CFG_WRITE_STAGE_LSB       16u
#define DTX_CFG_WRITE_STAGE_MASK      0xFu
#define DTX_CFG_WRITE_INDEX_LSB       0u
#define DTX_CFG_WRITE_INDEX_MASK      0xFFFFu

#define DTX_CFG_WRITE_WORD(bank, target, stage, index)                   \
  ((((unsigned)(bank) & 1u) << DTX_CFG_WRITE_BANK_BIT) |                 \
   (((unsigned)(target) & DTX_CFG_WRITE_TARGET_MASK) << DTX_CFG_WRITE_TARGET_LSB) | \
   (((unsigned)(stage) & DTX_CFG_WRITE_STAGE_MASK) << DTX_CFG_WRITE_STAGE_LSB) | \
   (((unsigned)(index) & DTX_CFG_WRITE_INDEX_MASK) << DTX_CFG_WRITE_INDEX_LSB))

/* Configuration targets */
#define DTX_CFG_GLOBAL                0u
#define DTX_CFG_PARSE_TCAM            1u
#define DTX_CFG_PARSE_ACTION          2u
#define DTX_CFG_XBAR                  3u
#define DTX_CFG_HASH                  4u
#define DTX_CFG_TABLE                 5u
#define DTX_CFG_ACTION                6u
#define DTX_CFG_EMIT                  7u
#define DTX_CFG_CSUM                  8u

/* CFG_GLOBAL indices */
#define DTX_GLOBAL_PARSE_START        0u
#define DTX_GLOBAL_FIRST_TABLE        1u
#define DTX_GLOBAL_HDR_GROWTH         2u

/* TOKEN_ADDR */
#define DTX_TOKEN_ADDR_MASK           0xFFFFFFu

/* TOKEN_CMD */
#define DTX_TOKEN_CMD_STAGE_LSB       24u
#define DTX_TOKEN_CMD_STAGE_MASK      0xFu
#define DTX_TOKEN_CMD_OP_LSB          16u
#define DTX_TOKEN_CMD_OP_MASK         0xFu
#define DTX_TOKEN_CMD_TAG_LSB         0u
#define DTX_TOKEN_CMD_TAG_MASK        0xFFu

#define DTX_TOKEN_CMD_WORD(stage, op, tag)                                 \
  ((((unsigned)(stage) & DTX_TOKEN_CMD_STAGE_MASK) << DTX_TOKEN_CMD_STAGE_LSB) | \
   (((unsigned)(op) & DTX_TOKEN_CMD_OP_MASK) << DTX_TOKEN_CMD_OP_LSB) |    \
   (((unsigned)(tag) & DTX_TOKEN_CMD_TAG_MASK) << DTX_TOKEN_CMD_TAG_LSB))

/* Token operations */
#define DTX_TOK_NOP                   0u
#define DTX_TOK_EXACT_INSERT          1u
#define DTX_TOK_EXACT_DELETE          2u
#define DTX_TOK_EXACT_MODIFY          3u
#define DTX_TOK_EXACT_READ            4u
#define DTX_TOK_TERNARY_WRITE         5u
#define DTX_TOK_TERNARY_READ          6u
#define DTX_TOK_LPM_WRITE             7u
#define DTX_TOK_LPM_READ              8u
#define DTX_TOK_REG_WRITE             9u
#define DTX_TOK_REG_READ              10u
#define DTX_TOK_COUNTER_WRITE         11u
#define DTX_TOK_COUNTER_READ          12u
#define DTX_TOK_METER_WRITE           13u
#define DTX_TOK_METER_READ            14u

/* TOKEN_STATUS */
#define DTX_TOKEN_STATUS_COUNT_LSB    0u
#define DTX_TOKEN_STATUS_COUNT_MASK   0x1Fu
#define DTX_TOKEN_STATUS_FULL_BIT     8u
#define DTX_TOKEN_STATUS_RESERVED_LSB 16u
#define DTX_TOKEN_STATUS_RESERVED_MASK 0x1Fu
#define DTX_TOKEN_STATUS_RESP_COUNT_LSB 24u
#define DTX_TOKEN_STATUS_RESP_COUNT_MASK 0x1Fu

/* RESP_STATUS */
#define DTX_RESP_VALID_BIT            31u
#define DTX_RESP_STAGE_LSB            24u
#define DTX_RESP_STAGE_MASK           0xFu
#define DTX_RESP_STATUS_LSB           16u
#define DTX_RESP_STATUS_MASK          0xFu
#define DTX_RESP_TAG_LSB              0u
#define DTX_RESP_TAG_MASK             0xFFu

/* Response status codes */
#define DTX_STATUS_OK                 0u
#define DTX_STATUS_STASHED            1u
#define DTX_STATUS_FULL               2u
#define DTX_STATUS_NOT_FOUND          3u
#define DTX_STATUS_EXISTS             4u
#define DTX_STATUS_HASH_MISMATCH      5u
#define DTX_STATUS_BAD_COMMAND        6u

/* ID value */
#define DTX_ID_VALUE                  0x44545850u

/* AXI4-Lite responses */
#define DTX_RESP_OKAY                 0x0u
#define DTX_RESP_SLVERR               0x2u

#endif /* DTX_REGS_H */
