// Dentex-PP shared definitions

package dtx_pkg;

  // Builds
  typedef enum logic {
    BUILD_INGRESS = 1'b0,
    BUILD_EGRESS  = 1'b1
  } build_e;

  // Stream interface
  localparam int unsigned AXIS_DATA_W = 512;
  localparam int unsigned BEAT_BYTES = AXIS_DATA_W / 8;
  localparam int unsigned BEAT_BYTES_W = $clog2(BEAT_BYTES) + 1;

  // Sources and sequence numbers
  localparam int unsigned NUM_CHANNELS = 2;
  localparam int unsigned NUM_SOURCES = 3;
  localparam int unsigned SEQ_W = 16;

  typedef enum logic [1:0] {
    SRC_CH0 = 2'd0,
    SRC_CH1 = 2'd1,
    SRC_CPU = 2'd2
  } src_e;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic epoch_t;

  // Frame sizes
  localparam int unsigned PKT_LEN_W = 14;
  localparam int unsigned MAX_FRAME_BYTES = 9216;
  localparam int unsigned RUNT_BYTES = 14;

  typedef logic [PKT_LEN_W-1:0] pkt_len_t;

  // Packet buffers
  localparam int unsigned CH_BUFFER_ROWS = 512;
  localparam int unsigned CPU_BUFFER_ROWS = 256;
  localparam int unsigned BUFFER_ROW_W = $clog2(CH_BUFFER_ROWS);

  typedef logic [BUFFER_ROW_W-1:0] buffer_row_t;

  // Header region
  localparam int unsigned HDR_REGION_BYTES = 256;
  localparam int unsigned HDR_REGION_BEATS = HDR_REGION_BYTES / BEAT_BYTES;
  localparam int unsigned HDR_OFFSET_W = 9;

  typedef logic [HDR_OFFSET_W-1:0] hdr_offset_t;

  // Reason codes
  localparam int unsigned REASON_W = 6;
  localparam int unsigned NUM_REASONS = 2 ** REASON_W;

  typedef logic [REASON_W-1:0] reason_t;

  localparam reason_t RSN_NONE = 6'd0;
  localparam reason_t RSN_RUNT = 6'd1;
  localparam reason_t RSN_OVERSIZE = 6'd2;
  localparam reason_t RSN_RX_ERROR = 6'd3;
  localparam reason_t RSN_HDR_BEYOND_256 = 6'd4;
  localparam reason_t RSN_TRUNCATED = 6'd5;
  localparam reason_t RSN_BAD_LENGTH = 6'd6;
  localparam reason_t RSN_NO_MATCH = 6'd7;
  localparam reason_t RSN_TOO_DEEP = 6'd8;
  localparam reason_t RSN_EMIT_OVERFLOW = 6'd9;
  // Parser reject codes 16 to 31, action codes 32 to 63
  localparam reason_t RSN_REJECT_FIRST = 6'd16;
  localparam reason_t RSN_REJECT_LAST = 6'd31;
  localparam reason_t RSN_ACTION_FIRST = 6'd32;

  // Packet header vector
  localparam int unsigned NUM_C8 = 32;
  localparam int unsigned NUM_C16 = 48;
  localparam int unsigned NUM_C32 = 32;
  localparam int unsigned NUM_CONTAINERS = NUM_C8 + NUM_C16 + NUM_C32;
  localparam int unsigned C16_BASE = NUM_C8;
  localparam int unsigned C32_BASE = NUM_C8 + NUM_C16;
  localparam int unsigned CONTAINER_W = 7;
  localparam int unsigned PHV_BYTES = NUM_C8 + 2 * NUM_C16 + 4 * NUM_C32;
  localparam int unsigned PHV_DATA_W = 8 * PHV_BYTES;

  typedef logic [CONTAINER_W-1:0] container_t;

  typedef struct packed {
    logic [NUM_C32-1:0][31:0] c32;
    logic [NUM_C16-1:0][15:0] c16;
    logic [NUM_C8-1:0][7:0]   c8;
  } phv_data_t;

  typedef logic [NUM_CONTAINERS-1:0] phv_valid_t;

  typedef struct packed {
    phv_data_t  data;
    phv_valid_t valid;
  } phv_t;

  // Intrinsic metadata, 32 bytes, byte 0 is the most significant byte
  localparam int unsigned META_BYTES = 32;
  localparam int unsigned NUM_CSUM_UNITS = 4;

  typedef struct packed {
    logic [1:0] src;
    logic       epoch;
    logic       drop;
    logic       punt;
    logic       parse_fail;
    logic       rx_error;
    logic       oversize;
  } meta_flags_t;

  typedef logic [7:0] table_id_t;

  typedef struct packed {
    logic [7:0]                           egress_port;     // byte 0
    logic [7:0]                           egress_queue;           // byte 1
    logic [7:0]                           mirror_session;  // byte 2
    table_id_t                            next_table;      // byte 3
    logic [1:0]                           reason_pad;      // byte 4
    reason_t                              reason;
    meta_flags_t                          flags;           // byte 5
    logic [6:0]                           channel_pad;     // byte 6
    logic                                 out_channel;
    logic [7:0]                           transitions;     // byte 7
    logic [15:0]                          parse_end;       // bytes 8 to 9
    logic [15:0]                          pkt_len;         // bytes 10 to 11
    logic [15:0]                          trunc_len;       // bytes 12 to 13
    seq_t                                 seq;             // bytes 14 to 15
    logic [31:0]                          timestamp;       // bytes 16 to 19
    logic [NUM_CSUM_UNITS-1:0][15:0]      csum_presum;     // bytes 20 to 27
    logic [31:0]                          scratch;         // bytes 28 to 31
  } meta_t;

  // Key crossbar byte view: PHV bytes 0 to 255, metadata bytes 256 to 287
  localparam int unsigned XBAR_SEL_W = 9;
  localparam int unsigned XBAR_META_BASE = PHV_BYTES;
  localparam int unsigned XBAR_SOURCES = PHV_BYTES + META_BYTES;
  localparam int unsigned KEY_BYTES = 64;
  localparam int unsigned KEY_W = 8 * KEY_BYTES;

  typedef logic [XBAR_SEL_W-1:0] xbar_sel_t;
  typedef logic [KEY_W-1:0] key_t;

  // Return the PHV as bytes in crossbar order, each container most significant byte first
  function automatic logic [PHV_BYTES-1:0][7:0] phv_bytes(phv_data_t data);
    logic [PHV_BYTES-1:0][7:0] bytes;
    for (int i = 0; i < NUM_C8; i++) begin
      bytes[i] = data.c8[i];
    end
    for (int i = 0; i < NUM_C16; i++) begin
      bytes[NUM_C8+2*i]   = data.c16[i][15:8];
      bytes[NUM_C8+2*i+1] = data.c16[i][7:0];
    end
    for (int i = 0; i < NUM_C32; i++) begin
      bytes[NUM_C8+2*NUM_C16+4*i]   = data.c32[i][31:24];
      bytes[NUM_C8+2*NUM_C16+4*i+1] = data.c32[i][23:16];
      bytes[NUM_C8+2*NUM_C16+4*i+2] = data.c32[i][15:8];
      bytes[NUM_C8+2*NUM_C16+4*i+3] = data.c32[i][7:0];
    end
    return bytes;
  endfunction

  // Return the metadata as bytes, byte 0 first
  function automatic logic [META_BYTES-1:0][7:0] meta_bytes(meta_t meta);
    logic [META_BYTES-1:0][7:0] bytes;
    logic [8*META_BYTES-1:0] flat;
    flat = meta;
    for (int i = 0; i < META_BYTES; i++) begin
      bytes[i] = flat[8*(META_BYTES-1-i)+:8];
    end
    return bytes;
  endfunction

  // Width of a container in bytes
  function automatic logic [2:0] container_bytes(container_t index);
    if (index < container_t'(C16_BASE)) return 3'd1;
    if (index < container_t'(C32_BASE)) return 3'd2;
    return 3'd4;
  endfunction

  // Parser
  localparam int unsigned NUM_ENGINES = 6;
  localparam int unsigned CONTEXTS_PER_ENGINE = 4;
  localparam int unsigned NUM_CONTEXTS = NUM_ENGINES * CONTEXTS_PER_ENGINE;
  localparam int unsigned CONTEXT_W = $clog2(NUM_CONTEXTS);
  localparam int unsigned LOOP_SLOTS_PER_ENGINE = 2;
  localparam int unsigned MAX_TRANSITIONS = 16;
  localparam int unsigned WINDOW_BYTES = 32;
  localparam int unsigned WINDOW_OFFSET_W = 5;
  localparam int unsigned EXTRACT_SPAN_BYTES = 64;
  localparam int unsigned EXTRACT_OFFSET_W = 6;
  localparam int unsigned NUM_EXTRACT_OPS = 16;
  localparam int unsigned NUM_MATCH_FIELDS = 4;
  localparam int unsigned MATCH_FIELD_W = 16;
  localparam int unsigned PARSE_STATE_W = 8;
  localparam int unsigned PARSE_TABLE_DEPTH = 256;
  localparam int unsigned PARSE_INDEX_W = $clog2(PARSE_TABLE_DEPTH);

  typedef logic [CONTEXT_W-1:0] context_t;
  typedef logic [PARSE_STATE_W-1:0] parse_state_t;

  // Ternary side: the state and four big-endian 16-bit fields
  typedef struct packed {
    logic [NUM_MATCH_FIELDS-1:0][MATCH_FIELD_W-1:0] fields;
    parse_state_t                                   state;
  } parse_key_t;

  localparam int unsigned PARSE_KEY_W = $bits(parse_key_t);

  typedef struct packed {
    logic       valid;
    parse_key_t value;
    parse_key_t care;
  } parse_tcam_entry_t;

  typedef enum logic [1:0] {
    PARSE_CONTINUE = 2'd0,
    PARSE_ACCEPT   = 2'd1,
    PARSE_REJECT   = 2'd2
  } parse_end_e;

  // A match field is two window bytes starting at offset
  typedef struct packed {
    logic                       enable;
    logic [WINDOW_OFFSET_W-1:0] offset;
  } match_field_t;

  typedef struct packed {
    logic                        enable;
    container_t                  container;
    logic [EXTRACT_OFFSET_W-1:0] offset;
  } extract_op_t;

  // Header length: ((field & mask) >> field_shift) << scale_shift, plus add
  typedef struct packed {
    logic                       from_field;
    logic [WINDOW_OFFSET_W-1:0] field_offset;
    logic [15:0]                field_mask;
    logic [3:0]                 field_shift;
    logic [2:0]                 scale_shift;
    hdr_offset_t                add;
  } hdr_length_t;

  // RAM side, one 512-bit configuration word
  typedef struct packed {
    parse_end_e                                     end_code;
    reason_t                                        reject_reason;
    parse_state_t                                   next_state;
    hdr_length_t                                    length;
    hdr_offset_t                                    min_length;
    logic [NUM_MATCH_FIELDS-1:0]                    match_pad;
    match_field_t [NUM_MATCH_FIELDS-1:0]            next_match;
    extract_op_t [NUM_EXTRACT_OPS-1:0]              extract;
  } parse_action_t;

  // First transition of every parse
  typedef struct packed {
    parse_state_t                        state;
    match_field_t [NUM_MATCH_FIELDS-1:0] match;
  } parse_start_t;

  // Match-action stages
  localparam int unsigned MAX_STAGES = 8;
  localparam int unsigned INGRESS_STAGES = 8;
  localparam int unsigned EGRESS_STAGES = 4;
  localparam int unsigned STAGE_W = 4;
  localparam int unsigned STAGE_LATENCY = 11;
  localparam int unsigned LPM_STAGE_LATENCY = 16;

  typedef logic [STAGE_W-1:0] stage_t;

  typedef struct packed {
    logic exact;
    logic ternary;
    logic lpm;
    logic stateful;
  } stage_features_t;

  // Stage 0 is the rightmost element
  localparam stage_features_t [INGRESS_STAGES-1:0] INGRESS_FEATURES = '{
      '{exact: 1'b1, ternary: 1'b0, lpm: 1'b0, stateful: 1'b1},
      '{exact: 1'b1, ternary: 1'b0, lpm: 1'b0, stateful: 1'b1},
      '{exact: 1'b1, ternary: 1'b0, lpm: 1'b0, stateful: 1'b1},
      '{exact: 1'b1, ternary: 1'b0, lpm: 1'b0, stateful: 1'b1},
      '{exact: 1'b1, ternary: 1'b1, lpm: 1'b0, stateful: 1'b1},
      '{exact: 1'b1, ternary: 1'b1, lpm: 1'b0, stateful: 1'b1},
      '{exact: 1'b1, ternary: 1'b0, lpm: 1'b1, stateful: 1'b1},
      '{exact: 1'b1, ternary: 1'b0, lpm: 1'b0, stateful: 1'b1}
  };

  localparam stage_features_t [EGRESS_STAGES-1:0] EGRESS_FEATURES = '{
      '{exact: 1'b1, ternary: 1'b0, lpm: 1'b0, stateful: 1'b1},
      '{exact: 1'b1, ternary: 1'b0, lpm: 1'b0, stateful: 1'b1},
      '{exact: 1'b1, ternary: 1'b0, lpm: 1'b0, stateful: 1'b1},
      '{exact: 1'b1, ternary: 1'b0, lpm: 1'b0, stateful: 1'b1}
  };

  // Table ids: stage in the upper nibble, table kind in the lower
  typedef enum logic [3:0] {
    TABLE_EXACT   = 4'd0,
    TABLE_TERNARY = 4'd1,
    TABLE_LPM4    = 4'd2,
    TABLE_LPM6    = 4'd3
  } table_kind_e;

  localparam int unsigned NUM_TABLE_KINDS = 4;
  localparam table_id_t TABLE_END = 8'hFF;

  // Key crossbar configuration, two slices of 32 selectors per table
  localparam int unsigned XBAR_SLICE_SELECTS = 32;

  typedef xbar_sel_t [XBAR_SLICE_SELECTS-1:0] xbar_slice_t;

  // Hash configuration: CRC over the 64 key bytes, masked bytes read as zero
  localparam int unsigned NUM_HASHES = 4;
  localparam int unsigned HASH_W = 32;

  typedef struct packed {
    logic [HASH_W-1:0]    polynomial;
    logic [KEY_BYTES-1:0] byte_mask;
  } hash_cfg_t;

  // Stateful index source of a table
  typedef enum logic [1:0] {
    SF_INDEX_NONE = 2'd0,
    SF_INDEX_DATA = 2'd1,
    SF_INDEX_HASH = 2'd2
  } sf_index_src_e;

  localparam int unsigned NUM_ACTIONS = 32;
  localparam int unsigned ACTION_ID_W = 5;
  localparam int unsigned ACTION_DATA_W = 64;

  typedef logic [ACTION_ID_W-1:0] action_id_t;
  typedef logic [ACTION_DATA_W-1:0] action_data_t;

  typedef struct packed {
    logic          enable;
    action_id_t    default_action;
    action_data_t  default_data;
    sf_index_src_e sf_index_src;
    logic [1:0]    sf_hash;
    logic [5:0]    sf_data_lsb;
  } table_cfg_t;

  // Exact match
  localparam int unsigned EXACT_WAYS = 4;
  localparam int unsigned EXACT_WAY_DEPTH = 2048;
  localparam int unsigned EXACT_INDEX_W = $clog2(EXACT_WAY_DEPTH);
  localparam int unsigned EXACT_STASH = 8;
  localparam int unsigned EXACT_KEY_W = 128;
  localparam int unsigned EXACT_CMD_DEPTH = 8;
  localparam int unsigned EXACT_MAX_MOVES = 4;

  typedef struct packed {
    logic [1:0]             epoch_mask;
    action_id_t             action_id;
    action_data_t           action_data;
    logic [EXACT_KEY_W-1:0] key;
  } exact_entry_t;

  // Action instructions: seven slices of 16 ALUs, then one slice of metadata ops
  localparam int unsigned ALUS_PER_SLICE = 16;
  localparam int unsigned ACTION_SLICES = 8;
  localparam int unsigned ACTION_META_SLICE = 7;

  typedef enum logic [3:0] {
    ALU_NOP       = 4'd0,
    ALU_SET       = 4'd1,
    ALU_ADD       = 4'd2,
    ALU_SUB       = 4'd3,
    ALU_AND       = 4'd4,
    ALU_OR        = 4'd5,
    ALU_XOR       = 4'd6,
    ALU_SHL       = 4'd7,
    ALU_SHR       = 4'd8,
    ALU_SET_VALID = 4'd9,
    ALU_CLR_VALID = 4'd10
  } alu_op_e;

  typedef enum logic [2:0] {
    OPD_IMM       = 3'd0,
    OPD_DATA      = 3'd1,
    OPD_CONTAINER = 3'd2,
    OPD_HASH      = 3'd3,
    OPD_META      = 3'd4,
    OPD_STATEFUL  = 3'd5
  } operand_src_e;

  typedef struct packed {
    alu_op_e      op;
    operand_src_e src;
    logic [6:0]   select;
    logic [15:0]  imm;
  } alu_instr_t;

  typedef struct packed {
    logic        enable;
    logic        from_data;
    logic [2:0]  data_byte;
    logic [15:0] imm;
  } meta_op_t;

  typedef enum logic [1:0] {
    DISP_NONE = 2'd0,
    DISP_DROP = 2'd1,
    DISP_PUNT = 2'd2
  } disposition_e;

  typedef enum logic [1:0] {
    PRED_ALWAYS        = 2'd0,
    PRED_CONTAINER_BIT = 2'd1,
    PRED_VALID_BIT     = 2'd2,
    PRED_COMPARE       = 2'd3
  } pred_kind_e;

  typedef enum logic [2:0] {
    CMP_EQ = 3'd0,
    CMP_NE = 3'd1,
    CMP_LT = 3'd2,
    CMP_GE = 3'd3,
    CMP_GT = 3'd4,
    CMP_LE = 3'd5
  } compare_e;

  typedef struct packed {
    pred_kind_e  kind;
    container_t  container;
    logic [4:0]  bit_index;
    compare_e    compare;
    logic [31:0] imm;
    table_id_t   next_true;
    table_id_t   next_false;
  } next_pred_t;

  typedef enum logic [3:0] {
    SF_NOP        = 4'd0,
    SF_REG_READ   = 4'd1,
    SF_REG_WRITE  = 4'd2,
    SF_REG_ADD    = 4'd3,
    SF_REG_MIN    = 4'd4,
    SF_REG_MAX    = 4'd5,
    SF_REG_CWRITE = 4'd6,
    SF_COUNT      = 4'd7,
    SF_METER      = 4'd8,
    SF_METER_AWARE = 4'd9
  } sf_op_e;

  typedef struct packed {
    sf_op_e      op;
    operand_src_e src;
    logic [6:0]  select;
  } sf_instr_t;

  typedef struct packed {
    next_pred_t   next;
    sf_instr_t    stateful;
    disposition_e disposition;
    reason_t      reason;
    meta_op_t     egress_port;
    meta_op_t     egress_queue;
    meta_op_t     mirror_session;
    meta_op_t     trunc_len;
    meta_op_t     scratch;
  } meta_instr_t;

  typedef alu_instr_t [ALUS_PER_SLICE-1:0] alu_slice_t;

  // Deparser
  localparam int unsigned EMIT_SLOTS = NUM_CONTAINERS;
  localparam int unsigned EMIT_SLICE_SLOTS = 64;
  localparam int unsigned HDR_MAX_BYTES = 320;
  localparam int unsigned HDR_ROWS = HDR_MAX_BYTES / BEAT_BYTES;
  localparam int unsigned HDR_ROWS_W = 3;

  typedef struct packed {
    logic       valid;
    container_t container;
  } emit_ref_t;

  typedef emit_ref_t [EMIT_SLICE_SLOTS-1:0] emit_slice_t;

  typedef enum logic [1:0] {
    CSUM_OFF         = 2'd0,
    CSUM_INCREMENTAL = 2'd1,
    CSUM_RECOMPUTE   = 2'd2,
    CSUM_UDP         = 2'd3
  } csum_mode_e;

  // A covered container starting on an odd byte of the checksummed header sets odd
  typedef struct packed {
    csum_mode_e                mode;
    container_t                field;
    logic [NUM_CONTAINERS-1:0] covered;
    logic [NUM_CONTAINERS-1:0] odd;
  } csum_cfg_t;

  // Banked configuration
  localparam int unsigned CFG_DATA_W = 512;
  localparam int unsigned CFG_INDEX_W = 16;

  typedef enum logic [5:0] {
    CFG_GLOBAL       = 6'd0,
    CFG_PARSE_TCAM   = 6'd1,
    CFG_PARSE_ACTION = 6'd2,
    CFG_XBAR         = 6'd3,
    CFG_HASH         = 6'd4,
    CFG_TABLE        = 6'd5,
    CFG_ACTION       = 6'd6,
    CFG_EMIT         = 6'd7,
    CFG_CSUM         = 6'd8
  } cfg_target_e;

  // Index of CFG_GLOBAL words
  localparam int unsigned GLOBAL_PARSE_START = 0;
  localparam int unsigned GLOBAL_FIRST_TABLE = 1;
  localparam int unsigned GLOBAL_HDR_GROWTH = 2;

  typedef struct packed {
    logic                  valid;
    logic                  bank;
    cfg_target_e           target;
    stage_t                stage;
    logic [CFG_INDEX_W-1:0] index;
    logic [CFG_DATA_W-1:0] data;
  } cfg_write_t;

  // Small banked registers held in the configuration unit
  typedef struct packed {
    parse_start_t parse_start;
    table_id_t    first_table;
    hdr_offset_t  hdr_growth;
  } bank_regs_t;

  // Tokens
  localparam int unsigned TOKEN_DATA_W = 512;
  localparam int unsigned TOKEN_ADDR_W = 24;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned TOKEN_QUEUE_DEPTH = 16;
  localparam int unsigned RESPONSE_DEPTH = 16;

  typedef enum logic [3:0] {
    TOK_NOP           = 4'd0,
    TOK_EXACT_INSERT  = 4'd1,
    TOK_EXACT_DELETE  = 4'd2,
    TOK_EXACT_MODIFY  = 4'd3,
    TOK_EXACT_READ    = 4'd4,
    TOK_TERNARY_WRITE = 4'd5,
    TOK_TERNARY_READ  = 4'd6,
    TOK_LPM_WRITE     = 4'd7,
    TOK_LPM_READ      = 4'd8,
    TOK_REG_WRITE     = 4'd9,
    TOK_REG_READ      = 4'd10,
    TOK_COUNTER_WRITE = 4'd11,
    TOK_COUNTER_READ  = 4'd12,
    TOK_METER_WRITE   = 4'd13,
    TOK_METER_READ    = 4'd14
  } token_op_e;

  typedef struct packed {
    stage_t                  stage;
    token_op_e               op;
    logic [TAG_W-1:0]        tag;
    logic [TOKEN_ADDR_W-1:0] addr;
    logic [TOKEN_DATA_W-1:0] data;
  } token_t;

  // A command to an insertion engine needs a credit, a read needs a response entry
  function automatic logic token_is_command(token_op_e op);
    return op inside {TOK_EXACT_INSERT, TOK_EXACT_DELETE, TOK_EXACT_MODIFY};
  endfunction

  function automatic logic token_is_read(token_op_e op);
    return op inside {TOK_EXACT_READ, TOK_TERNARY_READ, TOK_LPM_READ, TOK_REG_READ,
                      TOK_COUNTER_READ, TOK_METER_READ};
  endfunction

  typedef enum logic [3:0] {
    STATUS_OK            = 4'd0,
    STATUS_STASHED       = 4'd1,
    STATUS_FULL          = 4'd2,
    STATUS_NOT_FOUND     = 4'd3,
    STATUS_EXISTS        = 4'd4,
    STATUS_HASH_MISMATCH = 4'd5,
    STATUS_BAD_COMMAND   = 4'd6
  } status_e;

  typedef struct packed {
    logic                    valid;
    stage_t                  stage;
    logic [TAG_W-1:0]        tag;
    status_e                 status;
    logic [TOKEN_DATA_W-1:0] data;
  } response_t;

  // Pipe slots
  typedef enum logic [1:0] {
    SLOT_EMPTY = 2'd0,
    SLOT_PACKET = 2'd1,
    SLOT_TOKEN = 2'd2
  } slot_kind_e;

  typedef struct packed {
    slot_kind_e kind;
    phv_t       phv;
    meta_t      meta;
    token_t     token;
  } slot_t;

  // Front end to parser: copy of a header beat, tagged with its owner
  typedef struct packed {
    logic                                valid;
    context_t                            context_id;
    src_e                                src;
    seq_t                                seq;
    logic [$clog2(HDR_REGION_BEATS)-1:0] beat;
    logic [BEAT_BYTES_W-1:0]             bytes;
    logic                                last;
    logic [AXIS_DATA_W-1:0]              data;
  } hdr_beat_t;

  // Front end to parser: context taken at start of packet
  typedef struct packed {
    logic     valid;
    context_t context_id;
    seq_t     seq;
    epoch_t   epoch;
  } context_take_t;

  // Front end to reorder: end of packet
  typedef struct packed {
    logic       valid;
    seq_t       seq;
    pkt_len_t   length;
    logic       runt;
    logic       oversize;
    logic       rx_error;
    logic       out_channel;
    logic [7:0] egress_port;
    logic [7:0] egress_queue;
    logic [7:0] mirror_session;
  } pkt_tail_t;

  // Parser to reorder and output: a finished parse
  typedef struct packed {
    logic        valid;
    seq_t        seq;
    epoch_t      epoch;
    phv_t        phv;
    hdr_offset_t parse_end;
    logic [7:0]  transitions;
    logic        fail;
    reason_t     reason;
  } parse_result_t;

  // Header row credits
  typedef struct packed {
    logic                  valid;
    src_e                  src;
    logic [HDR_ROWS_W-1:0] rows;
  } credit_return_t;

  // Deparser to output: the header of one packet
  typedef struct packed {
    logic                             valid;
    meta_t                            meta;
    logic [HDR_OFFSET_W:0]            length;
    logic [HDR_ROWS_W-1:0]            reserved_rows;
    logic [HDR_MAX_BYTES-1:0][7:0]    bytes;
  } deparsed_t;

  // Packet leaving the deparser, for counters and epoch release
  typedef struct packed {
    logic  valid;
    meta_t meta;
  } pipe_exit_t;

  // Stream sideband
  typedef struct packed {
    logic out_channel;
    logic error;
  } cpu_user_t;

  // Front end sideband: error on the last beat, the rest on the first beat
  typedef struct packed {
    logic       out_channel;
    logic [7:0] egress_port;
    logic [7:0] egress_queue;
    logic [7:0] mirror_session;
    logic       error;
  } fe_user_t;

  typedef struct packed {
    logic [31:0] timestamp;
    logic [15:0] length;
    logic [1:0]  src;
    seq_t        seq;
    logic        epoch;
    logic [7:0]  mirror_session;
    logic [7:0]  egress_queue;
    logic [7:0]  egress_port;
    reason_t     reason;
    logic        drop;
    logic        error;
  } tm_user_t;

  typedef struct packed {
    logic [15:0] length;
    seq_t        seq;
    logic [1:0]  src;
    reason_t     reason;
    logic        error;
  } punt_user_t;

endpackage
