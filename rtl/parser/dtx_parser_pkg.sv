// Parser internal types

package dtx_parser_pkg;

  import dtx_pkg::*;

  localparam int unsigned ENGINE_ID_W = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1;
  localparam int unsigned LOCAL_CONTEXT_W = $clog2(CONTEXTS_PER_ENGINE);
  localparam int unsigned COUNT_W = $clog2(MAX_TRANSITIONS + 1);
  localparam int unsigned REL_OFFSET_W = HDR_OFFSET_W + 1;
  localparam int unsigned ABS_OFFSET_W = HDR_OFFSET_W + 2;
  localparam int unsigned MATCH_SPAN_W = WINDOW_OFFSET_W + 1;
  localparam int unsigned SPAN_BYTES = EXTRACT_SPAN_BYTES + 3;
  localparam int unsigned OP_BYTES = 4;

  typedef logic [ENGINE_ID_W-1:0] engine_id_t;
  typedef logic [LOCAL_CONTEXT_W-1:0] local_context_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [HDR_REGION_BYTES-1:0][7:0] region_t;
  typedef logic [WINDOW_BYTES-1:0][7:0] window_t;
  typedef logic [SPAN_BYTES-1:0][7:0] span_t;

  // Context life cycle
  typedef enum logic [2:0] {
    CTX_FREE  = 3'd0,
    CTX_READY = 3'd1,
    CTX_LOOP  = 3'd2,
    CTX_DRAIN = 3'd3,
    CTX_DONE  = 3'd4
  } context_status_e;

  // Point where a parse resumes
  typedef struct packed {
    parse_state_t                        state;
    match_field_t [NUM_MATCH_FIELDS-1:0] match;
    hdr_offset_t                         base;
    count_t                              count;
  } resume_t;

  // One loop slot, with the bytes present when its window was formed
  typedef struct packed {
    logic           valid;
    local_context_t context_id;
    epoch_t         epoch;
    resume_t        resume;
    window_t        window;
    hdr_offset_t    received;
    logic           ended;
  } loop_slot_t;

  typedef enum logic [1:0] {
    STEP_WAIT     = 2'd0,
    STEP_CONTINUE = 2'd1,
    STEP_FINISH   = 2'd2
  } step_e;

  // Result of a finished parse, kept in its context
  typedef struct packed {
    logic        fail;
    reason_t     reason;
    hdr_offset_t parse_end;
    count_t      transitions;
  } outcome_t;

  // Extraction request of one transition
  typedef struct packed {
    logic                              valid;
    local_context_t                    context_id;
    logic                              apply;
    logic                              finish;
    outcome_t                          outcome;
    hdr_offset_t                       base;
    hdr_offset_t                       length;
    extract_op_t [NUM_EXTRACT_OPS-1:0] ops;
  } extract_req_t;

  // Container writes of one transition
  typedef struct packed {
    logic                      valid;
    local_context_t            context_id;
    logic [NUM_CONTAINERS-1:0] enable;
    phv_data_t                 data;
  } phv_write_t;

  typedef struct packed {
    logic           valid;
    local_context_t context_id;
    outcome_t       outcome;
  } complete_t;

endpackage
