// Match-action stage

`include "dtx_assert.svh"

module dtx_stage
  import dtx_pkg::*;
#(
    parameter stage_t          STAGE    = '0,
    parameter stage_features_t FEATURES = '{exact: 1'b1, ternary: 1'b0, lpm: 1'b0, stateful: 1'b1}
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  slot_t            slot_i,
    output slot_t            slot_o,
    input  cfg_write_t       cfg_write_i,
    output logic             hash_busy_o,
    output logic       [1:0] exact_live_o,
    output logic             exact_busy_o,
    output logic             maint_req_o,
    output logic             command_done_o,
    output response_t        response_o,
    input  logic             response_ready_i,
    output logic             init_done_o
);

  // Table kinds built in this stage
  localparam logic [NUM_TABLE_KINDS-1:0] KINDS = {
    FEATURES.lpm, FEATURES.lpm, FEATURES.ternary, FEATURES.exact
  };

  // Positions within the stage, counted in cycles after slot_i
  localparam int unsigned LOOKUP_PAD = FEATURES.lpm ? (LPM_STAGE_LATENCY - STAGE_LATENCY) : 0;
  localparam int unsigned LATENCY = STAGE_LATENCY + LOOKUP_PAD;
  localparam int unsigned HASH_LATENCY = 2;
  localparam int unsigned TABLE_LATENCY = 3;
  localparam int unsigned POS_XBAR = 0;
  localparam int unsigned POS_HASH = POS_XBAR + 1;
  localparam int unsigned POS_TABLE = POS_HASH + HASH_LATENCY;
  localparam int unsigned POS_RESULT = POS_TABLE + TABLE_LATENCY;
  localparam int unsigned POS_SELECT = POS_RESULT + LOOKUP_PAD;
  localparam int unsigned POS_INSTR = POS_SELECT + 1;
  localparam int unsigned POS_STATEFUL = POS_INSTR + 1;
  localparam int unsigned POS_ALU = POS_STATEFUL + 1;
  localparam int unsigned POS_OUTPUT = POS_ALU + 1;
  localparam int unsigned KIND_W = $clog2(NUM_TABLE_KINDS);

  typedef logic [NUM_HASHES-1:0][HASH_W-1:0] hashes_t;

  // Slot and lookup context from position 0 to result select
  typedef struct packed {
    slot_t       slot;
    table_kind_e kind;
    table_cfg_t  cfg;
    hashes_t     hash;
  } lane_t;

  typedef struct packed {
    logic                    hit;
    action_id_t              action_id;
    action_data_t            action_data;
    logic                    read_valid;
    logic [TOKEN_DATA_W-1:0] read_data;
  } lookup_t;

  lane_t                          lane_d          [        POS_SELECT+1];
  lane_t                          lane_q          [        POS_SELECT+1];
  slot_kind_e                     slot_kind_q     [        POS_SELECT+1];
  logic                           apply_q         [        POS_SELECT+1];
  table_kind_e                    table_kind;
  logic                           kind_present;
  table_cfg_t                     table_cfg;
  logic                           apply_d;

  // Key and hashes
  key_t                           xbar_key;
  logic         [EXACT_KEY_W-1:0] exact_key_q     [POS_HASH:POS_TABLE-1];
  hashes_t                        pipe_hash;
  key_t                           engine_key;
  logic                           engine_valid;
  epoch_t                         engine_epoch;
  hashes_t                        engine_hash;
  logic                           banks_differ;
  logic                           hash_init_done;

  // Exact lookup and tokens
  token_t                         table_token;
  epoch_t                         table_epoch;
  logic                           lookup_valid;
  logic                           token_valid;
  logic                           result_valid;
  lookup_t                        lookup_result;
  lookup_t                        select_result;
  logic                           exact_init_done;

  // Action selection
  action_id_t                     action_id_q;
  action_data_t                   action_data_q;
  slot_t                          engine_slot;

  // Decide at the crossbar whether the slot uses a table of this stage
  assign table_kind   = table_kind_e'(slot_i.meta.next_table[3:0]);
  assign kind_present = (table_kind < 4'(NUM_TABLE_KINDS)) && KINDS[table_kind[KIND_W-1:0]];

  dtx_table_config #(
      .STAGE(STAGE),
      .KINDS(KINDS)
  ) u_table_config (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_write_i(cfg_write_i),
      .epoch_i    (slot_i.meta.flags.epoch),
      .kind_i     (table_kind),
      .cfg_o      (table_cfg)
  );

  assign apply_d = (slot_i.kind == SLOT_PACKET) && !slot_i.meta.flags.parse_fail &&
      (slot_i.meta.next_table[7:4] == STAGE) && kind_present && table_cfg.enable;

  dtx_key_xbar #(
      .STAGE(STAGE),
      .KINDS(KINDS)
  ) u_key_xbar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_write_i(cfg_write_i),
      .valid_i    (apply_d),
      .epoch_i    (slot_i.meta.flags.epoch),
      .kind_i     (table_kind),
      .phv_i      (slot_i.phv.data),
      .meta_i     (slot_i.meta),
      .key_o      (xbar_key)
  );

  // Hash the key
  dtx_stage_hash #(
      .STAGE(STAGE)
  ) u_hash (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_write_i   (cfg_write_i),
      .pipe_valid_i  (apply_q[POS_XBAR]),
      .pipe_key_i    (xbar_key),
      .pipe_epoch_i  (lane_q[POS_XBAR].slot.meta.flags.epoch),
      .pipe_hash_o   (pipe_hash),
      .engine_valid_i(engine_valid),
      .engine_key_i  (engine_key),
      .engine_epoch_i(engine_epoch),
      .engine_hash_o (engine_hash),
      .busy_o        (hash_busy_o),
      .banks_differ_o(banks_differ),
      .init_done_o   (hash_init_done)
  );

  // Delay the exact key to the table read
  always_ff @(posedge clk_i) begin
    exact_key_q[POS_HASH] <= xbar_key[KEY_W-1-:EXACT_KEY_W];
    for (int p = POS_HASH + 1; p < POS_TABLE; p++) begin
      exact_key_q[p] <= exact_key_q[p-1];
    end
  end

  // Look up the exact table and pass its tokens at the table position
  assign table_token = lane_q[POS_TABLE-1].slot.token;
  assign table_epoch = lane_q[POS_TABLE-1].slot.meta.flags.epoch;
  assign lookup_valid = apply_q[POS_TABLE-1] && (lane_q[POS_TABLE-1].kind == TABLE_EXACT);
  assign token_valid = (slot_kind_q[POS_TABLE-1] == SLOT_TOKEN) && (table_token.stage == STAGE) &&
      (table_token.op inside {TOK_EXACT_INSERT, TOK_EXACT_DELETE, TOK_EXACT_MODIFY,
                                        TOK_EXACT_READ});

  if (FEATURES.exact) begin : g_exact
    logic hit;

    dtx_exact_match #(
        .STAGE(STAGE)
    ) u_exact (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .lookup_valid_i  (lookup_valid),
        .lookup_key_i    (exact_key_q[POS_TABLE-1]),
        .lookup_epoch_i  (table_epoch),
        .lookup_hash_i   (pipe_hash),
        .result_valid_o  (result_valid),
        .hit_o           (hit),
        .action_id_o     (lookup_result.action_id),
        .action_data_o   (lookup_result.action_data),
        .token_valid_i   (token_valid),
        .token_i         (table_token),
        .read_valid_o    (lookup_result.read_valid),
        .read_data_o     (lookup_result.read_data),
        .engine_valid_o  (engine_valid),
        .engine_key_o    (engine_key),
        .engine_epoch_o  (engine_epoch),
        .engine_hash_i   (engine_hash),
        .banks_differ_i  (banks_differ),
        .maint_req_o     (maint_req_o),
        .command_done_o  (command_done_o),
        .response_o      (response_o),
        .response_ready_i(response_ready_i),
        .live_o          (exact_live_o),
        .busy_o          (exact_busy_o),
        .init_done_o     (exact_init_done)
    );

    assign lookup_result.hit = result_valid && hit;
  end else begin : g_no_exact
    assign result_valid = 1'b0;
    assign lookup_result = '0;
    assign engine_valid = 1'b0;
    assign engine_key = '0;
    assign engine_epoch = 1'b0;
    assign maint_req_o = 1'b0;
    assign command_done_o = 1'b0;
    assign response_o = '0;
    assign exact_live_o = '0;
    assign exact_busy_o = 1'b0;
    assign exact_init_done = 1'b1;
  end

  // Wait for the longer LPM lookup before result select
  if (LOOKUP_PAD == 0) begin : g_no_pad
    assign select_result = lookup_result;
  end else begin : g_pad
    lookup_t pad_q[LOOKUP_PAD];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int i = 0; i < LOOKUP_PAD; i++) begin
          pad_q[i] <= '0;
        end
      end else begin
        pad_q[0] <= lookup_result;
        for (int i = 1; i < LOOKUP_PAD; i++) begin
          pad_q[i] <= pad_q[i-1];
        end
      end
    end

    assign select_result = pad_q[LOOKUP_PAD-1];
  end

  // Advance the lane, adding hashes at the table position and read data at result select
  always_comb begin
    lane_d[POS_XBAR].slot = slot_i;
    lane_d[POS_XBAR].kind = table_kind;
    lane_d[POS_XBAR].cfg  = table_cfg;
    lane_d[POS_XBAR].hash = '0;
    for (int p = 1; p <= POS_SELECT; p++) begin
      lane_d[p] = lane_q[p-1];
    end
    lane_d[POS_TABLE].hash = pipe_hash;
    if (select_result.read_valid) begin
      lane_d[POS_SELECT].slot.token.data = select_result.read_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p <= POS_SELECT; p++) begin
        slot_kind_q[p] <= SLOT_EMPTY;
        apply_q[p] <= 1'b0;
      end
    end else begin
      slot_kind_q[POS_XBAR] <= slot_i.kind;
      apply_q[POS_XBAR] <= apply_d;
      for (int p = 1; p <= POS_SELECT; p++) begin
        slot_kind_q[p] <= slot_kind_q[p-1];
        apply_q[p] <= apply_q[p-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p <= POS_SELECT; p++) begin
      lane_q[p] <= lane_d[p];
    end
  end

  // Select the hit entry or the table default
  always_ff @(posedge clk_i) begin
    if (select_result.hit && (lane_q[POS_SELECT-1].kind == TABLE_EXACT)) begin
      action_id_q   <= select_result.action_id;
      action_data_q <= select_result.action_data;
    end else begin
      action_id_q   <= lane_q[POS_SELECT-1].cfg.default_action;
      action_data_q <= lane_q[POS_SELECT-1].cfg.default_data;
    end
  end

  // Run the action
  always_comb begin
    engine_slot = lane_q[POS_SELECT].slot;
    engine_slot.kind = slot_kind_q[POS_SELECT];
  end

  // There is no stateful unit in the stage yet, so stateful operands read zero
  dtx_action_engine #(
      .STAGE(STAGE)
  ) u_action_engine (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_write_i  (cfg_write_i),
      .slot_i       (engine_slot),
      .apply_i      (apply_q[POS_SELECT]),
      .action_id_i  (action_id_q),
      .action_data_i(action_data_q),
      .hash_i       (lane_q[POS_SELECT].hash),
      .stateful_i   ('0),
      .slot_o       (slot_o)
  );

  assign init_done_o = hash_init_done && exact_init_done;

  if (POS_OUTPUT != LATENCY - 1) begin : g_bad_positions
    $error("stage positions do not add up to the stage latency");
  end

  `DTX_ASSERT_KNOWN(SlotKindKnown, slot_i.kind)
  `DTX_ASSERT_KNOWN(SlotOutKindKnown, slot_o.kind)
  `DTX_ASSERT(ResultAligned,
              result_valid == (apply_q[POS_RESULT-1] && (lane_q[POS_RESULT-1].kind == TABLE_EXACT)))
  `DTX_ASSERT(
      ReadAligned,
      lookup_result.read_valid |-> (slot_kind_q[POS_RESULT-1] == SLOT_TOKEN) && (lane_q[POS_RESULT-1].slot.token.op == TOK_EXACT_READ) && (lane_q[POS_RESULT-1].slot.token.stage == STAGE))

endmodule
