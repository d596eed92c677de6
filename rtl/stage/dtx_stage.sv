// Match-action stage

`include "dtx_assert.svh"

module dtx_stage
  import dtx_pkg::*;
  import dtx_lpm_pkg::*;
  import dtx_stateful_pkg::*;
#(
    parameter stage_features_t FEATURES = '{
        exact: 1'b1,
        ternary: 1'b0,
        lpm: 1'b0,
        stateful: 1'b1
    }
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  stage_t           stage_i,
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
  localparam int unsigned HASH_LATENCY = 2;
  localparam int unsigned TABLE_LATENCY = 3;
  localparam int unsigned LOOKUP_PAD = FEATURES.lpm ? (LPM_RESULT_DELAY - TABLE_LATENCY) : 0;
  localparam int unsigned LATENCY = STAGE_LATENCY + LOOKUP_PAD;
  localparam int unsigned LPM_LATENCY = STAGE_LATENCY + LPM_RESULT_DELAY - TABLE_LATENCY;
  localparam int unsigned POS_XBAR = 0;
  localparam int unsigned POS_HASH = POS_XBAR + 1;
  localparam int unsigned POS_TABLE = POS_HASH + HASH_LATENCY;
  localparam int unsigned POS_RESULT = POS_TABLE + TABLE_LATENCY;
  localparam int unsigned POS_SELECT = POS_RESULT + LOOKUP_PAD;
  localparam int unsigned POS_OPERAND = POS_SELECT + 1;
  localparam int unsigned POS_STATEFUL = POS_OPERAND + 1;
  localparam int unsigned POS_ALU = POS_STATEFUL + 1;
  localparam int unsigned POS_OUTPUT = POS_ALU + 1;
  localparam int unsigned KIND_W = $clog2(NUM_TABLE_KINDS);
  localparam int unsigned EXACT_ENTRY_W = $bits(exact_entry_t);
  localparam int unsigned READ_W = (TERNARY_ENTRY_W > EXACT_ENTRY_W) ? TERNARY_ENTRY_W :
      EXACT_ENTRY_W;
  localparam int unsigned LOOKUP_KEY_W = TERNARY_KEY_W;
  localparam int unsigned LPM_ADDR_W = 64;
  localparam int unsigned CONTAINER_MAX_W = 32;

  typedef logic [NUM_HASHES-1:0][HASH_W-1:0] hashes_t;

  // Slot and lookup context from position 0 to result select
  typedef struct packed {
    slot_t       slot;
    table_kind_e kind;
    table_cfg_t  cfg;
    hashes_t     hash;
  } lane_t;

  // Result of a table unit, or read data of one of its tokens
  typedef struct packed {
    logic                    result_valid;
    logic                    hit;
    action_id_t              action_id;
    action_data_t            action_data;
    logic                    read_valid;
    logic [TOKEN_DATA_W-1:0] read_data;
  } lookup_t;

  lane_t                            lane_d              [          POS_SELECT];
  lane_t                            lane_q              [          POS_SELECT];
  slot_kind_e                       slot_kind_q         [          POS_SELECT];
  logic                             apply_q             [          POS_SELECT];
  table_kind_e                      table_kind;
  logic                             kind_present;
  table_cfg_t                       table_cfg;
  logic                             apply_d;

  // Key and hashes
  key_t                             xbar_key;
  key_t                             hash_key;
  logic          [LOOKUP_KEY_W-1:0] lookup_key_q        [POS_HASH:POS_TABLE-1];
  hashes_t                          pipe_hash;
  key_t                             engine_key;
  logic                             engine_valid;
  epoch_t                           engine_epoch;
  hashes_t                          engine_hash;
  logic                             banks_differ;
  logic                             hash_init_done;

  // Table lookups and tokens at position 3
  token_t                           table_token;
  epoch_t                           table_epoch;
  table_kind_e                      table_slot_kind;
  logic                             table_apply;
  logic                             table_token_valid;
  lookup_t                          exact_result;
  lookup_t                          ternary_result;
  lookup_t                          lpm_result;
  lookup_t                          near_result;
  lookup_t                          far_result;
  lookup_t                          select_result;
  logic                             exact_init_done;
  logic                             ternary_init_done;
  logic                             lpm_init_done;

  // Action selection
  action_id_t                       select_action_id;
  action_data_t                     select_action_data;
  slot_t                            engine_slot;

  // Stateful access
  slot_t                            select_slot;
  sf_index_src_e                    index_src;
  logic          [             1:0] index_hash;
  logic          [             5:0] index_lsb;
  hashes_t                          select_hash;
  logic                             stateful_request;
  logic          [  SF_INDEX_W-1:0] stateful_index;
  sf_op_e                           stateful_op;
  logic          [ SF_RESULT_W-1:0] stateful_operand;
  logic          [ SF_RESULT_W-1:0] stateful_result;
  logic                             stateful_read_valid;
  logic          [TOKEN_DATA_W-1:0] stateful_read_data;
  logic                             stateful_init_done;

  // Decide at the crossbar whether the slot uses a table of this stage
  assign table_kind   = table_kind_e'(slot_i.meta.next_table[3:0]);
  assign kind_present = (table_kind < 4'(NUM_TABLE_KINDS)) && KINDS[table_kind[KIND_W-1:0]];

  dtx_table_config #(
      .KINDS(KINDS)
  ) u_table_config (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .stage_i    (stage_i),
      .cfg_write_i(cfg_write_i),
      .epoch_i    (slot_i.meta.flags.epoch),
      .kind_i     (table_kind),
      .cfg_o      (table_cfg)
  );

  assign apply_d = (slot_i.kind == SLOT_PACKET) && !slot_i.meta.flags.parse_fail &&
      (slot_i.meta.next_table[7:4] == stage_i) && kind_present && table_cfg.enable;

  dtx_key_xbar #(
      .KINDS(KINDS)
  ) u_key_xbar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .stage_i    (stage_i),
      .cfg_write_i(cfg_write_i),
      .valid_i    (apply_d),
      .epoch_i    (slot_i.meta.flags.epoch),
      .kind_i     (table_kind),
      .phv_i      (slot_i.phv.data),
      .meta_i     (slot_i.meta),
      .key_o      (xbar_key)
  );

  // Zero key bytes 16 to 63 of an exact lookup before the hash. The insertion engine hashes the
  // 128-bit key alone, so lookups must see the same message.
  always_comb begin
    hash_key = xbar_key;
    if (lane_q[POS_XBAR].kind == TABLE_EXACT) begin
      hash_key[KEY_W-EXACT_KEY_W-1:0] = '0;
    end
  end

  dtx_stage_hash u_hash (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .stage_i       (stage_i),
      .cfg_write_i   (cfg_write_i),
      .pipe_valid_i  (apply_q[POS_XBAR]),
      .pipe_key_i    (hash_key),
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

  // Delay the lookup key bytes to the table read
  always_ff @(posedge clk_i) begin
    lookup_key_q[POS_HASH] <= xbar_key[KEY_W-1-:LOOKUP_KEY_W];
    for (int p = POS_HASH + 1; p < POS_TABLE; p++) begin
      lookup_key_q[p] <= lookup_key_q[p-1];
    end
  end

  // Present lookups and tokens at the table position
  assign table_token = lane_q[POS_TABLE-1].slot.token;
  assign table_epoch = lane_q[POS_TABLE-1].slot.meta.flags.epoch;
  assign table_slot_kind = lane_q[POS_TABLE-1].kind;
  assign table_apply = apply_q[POS_TABLE-1];
  assign table_token_valid = (slot_kind_q[POS_TABLE-1] == SLOT_TOKEN) &&
      (table_token.stage == stage_i);

  // Exact table
  if (FEATURES.exact) begin : g_exact
    logic valid;
    logic hit;
    logic token_valid;

    assign valid = table_apply && (table_slot_kind == TABLE_EXACT);
    assign token_valid = table_token_valid && (token_is_command(
        table_token.op
    ) || (table_token.op == TOK_EXACT_READ));

    dtx_exact_match u_exact (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .stage_i         (stage_i),
        .lookup_valid_i  (valid),
        .lookup_key_i    (lookup_key_q[POS_TABLE-1][LOOKUP_KEY_W-1-:EXACT_KEY_W]),
        .lookup_epoch_i  (table_epoch),
        .lookup_hash_i   (pipe_hash),
        .result_valid_o  (exact_result.result_valid),
        .hit_o           (hit),
        .action_id_o     (exact_result.action_id),
        .action_data_o   (exact_result.action_data),
        .token_valid_i   (token_valid),
        .token_i         (table_token),
        .read_valid_o    (exact_result.read_valid),
        .read_data_o     (exact_result.read_data),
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

    assign exact_result.hit = exact_result.result_valid && hit;
  end else begin : g_no_exact
    assign exact_result = '0;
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

  // Ternary table
  if (FEATURES.ternary) begin : g_ternary
    logic valid;
    logic token_valid;

    assign valid = table_apply && (table_slot_kind == TABLE_TERNARY);
    assign token_valid = table_token_valid &&
        (table_token.op inside {TOK_TERNARY_WRITE, TOK_TERNARY_READ});

    dtx_ternary u_ternary (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .stage_i       (stage_i),
        .lookup_valid_i(valid),
        .lookup_key_i  (lookup_key_q[POS_TABLE-1]),
        .lookup_epoch_i(table_epoch),
        .result_valid_o(ternary_result.result_valid),
        .hit_o         (ternary_result.hit),
        .action_id_o   (ternary_result.action_id),
        .action_data_o (ternary_result.action_data),
        .token_valid_i (token_valid),
        .token_i       (table_token),
        .read_valid_o  (ternary_result.read_valid),
        .read_data_o   (ternary_result.read_data),
        .init_done_o   (ternary_init_done)
    );
  end else begin : g_no_ternary
    assign ternary_result = '0;
    assign ternary_init_done = 1'b1;
  end

  // LPM unit
  if (FEATURES.lpm) begin : g_lpm
    logic valid;
    logic token_valid;

    assign valid = table_apply && (table_slot_kind inside {TABLE_LPM4, TABLE_LPM6});
    assign token_valid = table_token_valid && (table_token.op inside {TOK_LPM_WRITE, TOK_LPM_READ});

    dtx_lpm u_lpm (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .stage_i       (stage_i),
        .lookup_valid_i(valid),
        .lookup_v6_i   (table_slot_kind == TABLE_LPM6),
        .lookup_addr_i (lookup_key_q[POS_TABLE-1][LOOKUP_KEY_W-1-:LPM_ADDR_W]),
        .result_valid_o(lpm_result.result_valid),
        .hit_o         (lpm_result.hit),
        .action_id_o   (lpm_result.action_id),
        .action_data_o (lpm_result.action_data),
        .token_valid_i (token_valid),
        .token_i       (table_token),
        .read_valid_o  (lpm_result.read_valid),
        .read_data_o   (lpm_result.read_data),
        .init_done_o   (lpm_init_done)
    );
  end else begin : g_no_lpm
    assign lpm_result = '0;
    assign lpm_init_done = 1'b1;
  end

  // Merge the exact and ternary results, which never meet in one slot
  always_comb begin
    near_result = exact_result;
    if (ternary_result.result_valid) begin
      near_result.result_valid = 1'b1;
      near_result.hit = ternary_result.hit;
      near_result.action_id = ternary_result.action_id;
      near_result.action_data = ternary_result.action_data;
    end
    if (ternary_result.read_valid) begin
      near_result.read_valid = 1'b1;
      near_result.read_data  = ternary_result.read_data;
    end
  end

  // Wait for the longer LPM lookup before result select
  if (LOOKUP_PAD == 0) begin : g_no_pad
    assign far_result = near_result;
  end else begin : g_pad
    typedef struct packed {
      logic              result_valid;
      logic              hit;
      action_id_t        action_id;
      action_data_t      action_data;
      logic              read_valid;
      logic [READ_W-1:0] read_data;
    } pad_t;

    pad_t pad_d;
    pad_t pad_q [LOOKUP_PAD];

    // Carry only the entry bits of exact and ternary read data, the rest being zero
    always_comb begin
      pad_d.result_valid = near_result.result_valid;
      pad_d.hit = near_result.hit;
      pad_d.action_id = near_result.action_id;
      pad_d.action_data = near_result.action_data;
      pad_d.read_valid = near_result.read_valid;
      pad_d.read_data = near_result.read_data[READ_W-1:0];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int i = 0; i < LOOKUP_PAD; i++) begin
          pad_q[i] <= '0;
        end
      end else begin
        pad_q[0] <= pad_d;
        for (int i = 1; i < LOOKUP_PAD; i++) begin
          pad_q[i] <= pad_q[i-1];
        end
      end
    end

    always_comb begin
      far_result.result_valid = pad_q[LOOKUP_PAD-1].result_valid;
      far_result.hit = pad_q[LOOKUP_PAD-1].hit;
      far_result.action_id = pad_q[LOOKUP_PAD-1].action_id;
      far_result.action_data = pad_q[LOOKUP_PAD-1].action_data;
      far_result.read_valid = pad_q[LOOKUP_PAD-1].read_valid;
      far_result.read_data = TOKEN_DATA_W'(pad_q[LOOKUP_PAD-1].read_data);
    end

    logic unused_read_data;

    assign unused_read_data = ^near_result.read_data[TOKEN_DATA_W-1:READ_W];
  end

  // Merge the LPM result, which arrives at result select
  always_comb begin
    select_result = far_result;
    if (lpm_result.result_valid) begin
      select_result.result_valid = 1'b1;
      select_result.hit = lpm_result.hit;
      select_result.action_id = lpm_result.action_id;
      select_result.action_data = lpm_result.action_data;
    end
    if (lpm_result.read_valid) begin
      select_result.read_valid = 1'b1;
      select_result.read_data  = lpm_result.read_data;
    end
  end

  // Advance the lane, adding hashes at the table position
  always_comb begin
    lane_d[POS_XBAR].slot = slot_i;
    lane_d[POS_XBAR].kind = table_kind;
    lane_d[POS_XBAR].cfg  = table_cfg;
    lane_d[POS_XBAR].hash = '0;
    for (int p = 1; p < POS_SELECT; p++) begin
      lane_d[p] = lane_q[p-1];
    end
    lane_d[POS_TABLE].hash = pipe_hash;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < POS_SELECT; p++) begin
        slot_kind_q[p] <= SLOT_EMPTY;
        apply_q[p] <= 1'b0;
      end
    end else begin
      slot_kind_q[POS_XBAR] <= slot_i.kind;
      apply_q[POS_XBAR] <= apply_d;
      for (int p = 1; p < POS_SELECT; p++) begin
        slot_kind_q[p] <= slot_kind_q[p-1];
        apply_q[p] <= apply_q[p-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < POS_SELECT; p++) begin
      lane_q[p] <= lane_d[p];
    end
  end

  // Select the hit entry or the table default
  assign select_slot = lane_q[POS_SELECT-1].slot;
  assign select_hash = lane_q[POS_SELECT-1].hash;

  always_comb begin
    if (select_result.result_valid && select_result.hit) begin
      select_action_id   = select_result.action_id;
      select_action_data = select_result.action_data;
    end else begin
      select_action_id   = lane_q[POS_SELECT-1].cfg.default_action;
      select_action_data = lane_q[POS_SELECT-1].cfg.default_data;
    end
  end

  // Take the stateful index from action data or a hash. The index leaves result select
  // unregistered, because the meters read at this position to give the refill multiply a
  // cycle of its own before the compute.
  assign index_src  = lane_q[POS_SELECT-1].cfg.sf_index_src;
  assign index_hash = lane_q[POS_SELECT-1].cfg.sf_hash;
  assign index_lsb  = lane_q[POS_SELECT-1].cfg.sf_data_lsb;

  always_comb begin
    stateful_request = 1'b0;
    stateful_index   = '0;
    if (FEATURES.stateful && apply_q[POS_SELECT-1]) begin
      unique case (index_src)
        SF_INDEX_DATA: begin
          stateful_request = 1'b1;
          stateful_index   = SF_INDEX_W'(select_action_data >> index_lsb);
        end
        SF_INDEX_HASH: begin
          stateful_request = 1'b1;
          stateful_index   = select_hash[index_hash][SF_INDEX_W-1:0];
        end
        default: ;
      endcase
    end
  end

  if (FEATURES.stateful) begin : g_stateful
    logic token_valid;

    assign token_valid = (slot_kind_q[POS_SELECT-1] == SLOT_TOKEN) &&
        (select_slot.token.stage == stage_i);

    dtx_stateful u_stateful (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .stage_i      (stage_i),
        .req_valid_i  (stateful_request),
        .req_index_i  (stateful_index),
        .pkt_len_i    (select_slot.meta.pkt_len),
        .timestamp_i  (select_slot.meta.timestamp),
        .op_i         (stateful_op),
        .operand_i    (stateful_operand),
        .result_o     (stateful_result),
        .token_valid_i(token_valid),
        .token_i      (select_slot.token),
        .read_valid_o (stateful_read_valid),
        .read_data_o  (stateful_read_data),
        .init_done_o  (stateful_init_done)
    );
  end else begin : g_no_stateful
    logic unused_stateful;

    assign unused_stateful = ^{stateful_request, stateful_index, stateful_op, stateful_operand};
    assign stateful_result = '0;
    assign stateful_read_valid = 1'b0;
    assign stateful_read_data = '0;
    assign stateful_init_done = 1'b1;
  end

  // Run the action, with the read data of a table token in the slot
  always_comb begin
    engine_slot = select_slot;
    engine_slot.kind = slot_kind_q[POS_SELECT-1];
    if (select_result.read_valid) begin
      engine_slot.token.data = select_result.read_data;
    end
  end

  dtx_action_engine u_action_engine (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .stage_i           (stage_i),
      .cfg_write_i       (cfg_write_i),
      .slot_i            (engine_slot),
      .apply_i           (apply_q[POS_SELECT-1]),
      .action_id_i       (select_action_id),
      .action_data_i     (select_action_data),
      .hash_i            (select_hash),
      .stateful_i        (stateful_result[CONTAINER_MAX_W-1:0]),
      .read_valid_i      (stateful_read_valid),
      .read_data_i       (stateful_read_data),
      .stateful_op_o     (stateful_op),
      .stateful_operand_o(stateful_operand),
      .slot_o            (slot_o)
  );

  // Containers take the low bits of the stateful result
  logic unused_stateful_high;

  assign unused_stateful_high = ^stateful_result[SF_RESULT_W-1:CONTAINER_MAX_W];

  assign init_done_o = hash_init_done && exact_init_done && ternary_init_done && lpm_init_done &&
      stateful_init_done;

  if (POS_OUTPUT != LATENCY - 1) begin : g_bad_positions
    $error("stage positions do not add up to the stage latency");
  end
  if (FEATURES.lpm && (POS_TABLE + LPM_RESULT_DELAY != POS_SELECT)) begin : g_bad_lpm_position
    $error("the LPM result does not arrive at result select");
  end
  if (TERNARY_LATENCY != TABLE_LATENCY) begin : g_bad_ternary_latency
    $error("the ternary result does not arrive with the exact result");
  end

  `DTX_ASSERT_KNOWN(SlotKindKnown, slot_i.kind)
  `DTX_ASSERT_KNOWN(SlotOutKindKnown, slot_o.kind)
  // Check the package latency of the LPM stage against the LPM unit
  `DTX_ASSERT(LpmLatencyMatchesPackage, !FEATURES.lpm || (LPM_LATENCY == LPM_STAGE_LATENCY))
  `DTX_ASSERT(
      NearResultAligned,
      near_result.result_valid == (apply_q[POS_RESULT-1] && (lane_q[POS_RESULT-1].kind inside {TABLE_EXACT, TABLE_TERNARY})))
  `DTX_ASSERT(
      LpmResultAligned,
      lpm_result.result_valid == (FEATURES.lpm && apply_q[POS_SELECT-1] && (lane_q[POS_SELECT-1].kind inside {TABLE_LPM4, TABLE_LPM6})))
  `DTX_ASSERT(
      NearReadAligned,
      near_result.read_valid |-> (slot_kind_q[POS_RESULT-1] == SLOT_TOKEN) && (lane_q[POS_RESULT-1].slot.token.op inside {TOK_EXACT_READ, TOK_TERNARY_READ}) && (lane_q[POS_RESULT-1].slot.token.stage == stage_i))
  `DTX_ASSERT(
      LpmReadAligned,
      lpm_result.read_valid |-> (slot_kind_q[POS_SELECT-1] == SLOT_TOKEN) && (lane_q[POS_SELECT-1].slot.token.op == TOK_LPM_READ))
  `DTX_ASSERT(OneResultAtSelect, !(lpm_result.result_valid && far_result.result_valid))
  `DTX_ASSERT(OneReadAtSelect, !(lpm_result.read_valid && far_result.read_valid))
  `DTX_ASSERT(StatefulOnlyForPackets,
              stateful_request |-> (slot_kind_q[POS_SELECT-1] == SLOT_PACKET))
  `DTX_ASSERT_KNOWN(StatefulRequestKnown, stateful_request)

endmodule
