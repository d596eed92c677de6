// Dentex-PP register map

package dtx_reg_pkg;

  localparam int unsigned REG_ADDR_W = 16;

  typedef logic [REG_ADDR_W-1:0] reg_addr_t;

  // Identification and control
  localparam reg_addr_t REG_ID = 16'h0000;
  localparam reg_addr_t REG_BUILD = 16'h0004;
  localparam reg_addr_t REG_CONTROL = 16'h0008;
  localparam reg_addr_t REG_STATUS = 16'h000C;

  // Commit and epochs
  localparam reg_addr_t REG_COMMIT = 16'h0010;
  localparam reg_addr_t REG_COMMIT_STATUS = 16'h0014;
  localparam reg_addr_t REG_INFLIGHT0 = 16'h0018;
  localparam reg_addr_t REG_INFLIGHT1 = 16'h001C;

  // Frame limits per source
  localparam reg_addr_t REG_FRAME_LIMIT0 = 16'h0020;
  localparam reg_addr_t REG_FRAME_LIMIT1 = 16'h0024;
  localparam reg_addr_t REG_FRAME_LIMIT_CPU = 16'h0028;

  // Reason dispositions, one bit per reason, set means punt
  localparam reg_addr_t REG_PUNT_MASK_LO = 16'h0030;
  localparam reg_addr_t REG_PUNT_MASK_HI = 16'h0034;

  // Banked configuration write from the staging words
  localparam reg_addr_t REG_CFG_WRITE = 16'h0040;

  // Token commands from the staging words
  localparam reg_addr_t REG_TOKEN_ADDR = 16'h0050;
  localparam reg_addr_t REG_TOKEN_CMD = 16'h0054;
  localparam reg_addr_t REG_TOKEN_STATUS = 16'h0058;

  // Responses
  localparam reg_addr_t REG_RESP_STATUS = 16'h0060;
  localparam reg_addr_t REG_RESP_POP = 16'h0064;
  localparam reg_addr_t REG_RESP_DATA = 16'h0080;
  localparam int unsigned RESP_DATA_WORDS = 16;

  // Staging words, word 0 holds bits 31 to 0
  localparam reg_addr_t REG_STAGING = 16'h0100;
  localparam int unsigned STAGING_WORDS = 16;

  // Packet counters per source: admitted, left
  localparam reg_addr_t REG_PKT_IN = 16'h0200;
  localparam reg_addr_t REG_PKT_OUT = 16'h0210;

  // Counters per reason
  localparam reg_addr_t REG_DROP_COUNT = 16'h0400;
  localparam reg_addr_t REG_PUNT_COUNT = 16'h0500;
  localparam reg_addr_t REG_PARSE_ERROR_COUNT = 16'h0600;

  // Field positions
  localparam int unsigned CONTROL_ENABLE_BIT = 0;

  localparam int unsigned STATUS_INIT_DONE_BIT = 0;
  localparam int unsigned STATUS_COMMITTED_BIT = 1;
  localparam int unsigned STATUS_TOKEN_FULL_BIT = 2;
  localparam int unsigned STATUS_RESP_VALID_BIT = 3;

  localparam int unsigned COMMIT_ACTIVE_EPOCH_BIT = 0;
  localparam int unsigned COMMIT_DRAINING_BIT = 1;
  localparam int unsigned COMMIT_ENGINE_BUSY_BIT = 2;
  localparam int unsigned COMMIT_DONE_ONCE_BIT = 3;
  localparam int unsigned COMMIT_PENDING_BIT = 4;

  localparam int unsigned CFG_WRITE_BANK_BIT = 31;
  localparam int unsigned CFG_WRITE_TARGET_LSB = 24;
  localparam int unsigned CFG_WRITE_STAGE_LSB = 16;
  localparam int unsigned CFG_WRITE_INDEX_LSB = 0;

  localparam int unsigned TOKEN_CMD_STAGE_LSB = 24;
  localparam int unsigned TOKEN_CMD_OP_LSB = 16;
  localparam int unsigned TOKEN_CMD_TAG_LSB = 0;

  localparam int unsigned RESP_VALID_BIT = 31;
  localparam int unsigned RESP_STAGE_LSB = 24;
  localparam int unsigned RESP_STATUS_LSB = 16;
  localparam int unsigned RESP_TAG_LSB = 0;

  localparam logic [31:0] ID_VALUE = 32'h4454_5850;

  // AXI4-Lite responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

endpackage
