// Exact-match table

`include "dtx_assert.svh"

module dtx_exact_match
  import dtx_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  stage_t                                      stage_i,
    input  logic                                        lookup_valid_i,
    input  logic         [ EXACT_KEY_W-1:0]             lookup_key_i,
    input  epoch_t                                      lookup_epoch_i,
    input  logic         [  NUM_HASHES-1:0][HASH_W-1:0] lookup_hash_i,
    output logic                                        result_valid_o,
    output logic                                        hit_o,
    output action_id_t                                  action_id_o,
    output action_data_t                                action_data_o,
    input  logic                                        token_valid_i,
    input  token_t                                      token_i,
    output logic                                        read_valid_o,
    output logic         [TOKEN_DATA_W-1:0]             read_data_o,
    output logic                                        engine_valid_o,
    output key_t                                        engine_key_o,
    output epoch_t                                      engine_epoch_o,
    input  logic         [  NUM_HASHES-1:0][HASH_W-1:0] engine_hash_i,
    input  logic                                        banks_differ_i,
    output logic                                        maint_req_o,
    output logic                                        command_done_o,
    output response_t                                   response_o,
    input  logic                                        response_ready_i,
    output logic         [             1:0]             live_o,
    output logic                                        busy_o,
    output logic                                        init_done_o
);

  localparam int unsigned STASH_W = $clog2(EXACT_STASH);
  localparam int unsigned READ_WAY_W = 3;
  localparam logic [READ_WAY_W-1:0] READ_STASH = READ_WAY_W'(EXACT_WAYS);

  typedef struct packed {
    action_id_t   action_id;
    action_data_t action_data;
  } result_t;

  // Token decode
  logic                  exact_token;
  logic                  token_read;
  logic                  token_command;
  logic [READ_WAY_W-1:0] token_way;

  assign exact_token = token_valid_i && (token_i.stage == stage_i) && (token_is_command(
      token_i.op
  ) || token_i.op == TOK_EXACT_READ);
  assign token_read = exact_token && (token_i.op == TOK_EXACT_READ);
  assign token_command = exact_token && token_is_command(token_i.op);
  assign token_way = token_i.addr[EXACT_INDEX_W+:READ_WAY_W];

  // Clear the ways after reset
  logic                     init_active_q;
  logic [EXACT_INDEX_W-1:0] init_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_active_q <= 1'b1;
      init_index_q  <= '0;
    end else if (init_active_q) begin
      init_index_q <= init_index_q + 1'b1;
      if (init_index_q == EXACT_INDEX_W'(EXACT_WAY_DEPTH - 1)) begin
        init_active_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_active_q;

  // Insertion engine
  logic         [ EXACT_WAYS-1:0]                    engine_request;
  logic                                              engine_write;
  logic         [ EXACT_WAYS-1:0][EXACT_INDEX_W-1:0] engine_index;
  exact_entry_t                                      engine_wdata;
  logic                                              engine_grant;
  exact_entry_t [ EXACT_WAYS-1:0]                    way_rdata;
  exact_entry_t [EXACT_STASH-1:0]                    stash_q;
  logic                                              stash_write;
  logic         [    STASH_W-1:0]                    stash_index;
  exact_entry_t                                      stash_wdata;

  // The engine owns a way slot only when neither a lookup nor an exact token is at this position
  assign engine_grant = !init_active_q && !lookup_valid_i && !exact_token;

  dtx_exact_insert u_insert (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .stage_i         (stage_i),
      .init_done_i     (!init_active_q),
      .command_valid_i (token_command),
      .command_i       (token_i),
      .way_request_o   (engine_request),
      .way_write_o     (engine_write),
      .way_index_o     (engine_index),
      .way_wdata_o     (engine_wdata),
      .way_grant_i     (engine_grant),
      .way_rdata_i     (way_rdata),
      .stash_i         (stash_q),
      .stash_write_o   (stash_write),
      .stash_index_o   (stash_index),
      .stash_wdata_o   (stash_wdata),
      .engine_valid_o  (engine_valid_o),
      .engine_key_o    (engine_key_o),
      .engine_epoch_o  (engine_epoch_o),
      .engine_hash_i   (engine_hash_i),
      .banks_differ_i  (banks_differ_i),
      .maint_req_o     (maint_req_o),
      .command_done_o  (command_done_o),
      .response_o      (response_o),
      .response_ready_i(response_ready_i),
      .live_o          (live_o),
      .busy_o          (busy_o)
  );

  // Ways
  for (genvar w = 0; w < EXACT_WAYS; w++) begin : g_way
    logic                             request;
    logic                             write;
    logic         [EXACT_INDEX_W-1:0] index;
    exact_entry_t                     wdata;

    always_comb begin
      request = 1'b0;
      write   = 1'b0;
      index   = engine_index[w];
      wdata   = engine_wdata;
      if (init_active_q) begin
        request = 1'b1;
        write   = 1'b1;
        index   = init_index_q;
        wdata   = '0;
      end else if (lookup_valid_i) begin
        request = 1'b1;
        index   = lookup_hash_i[w][EXACT_INDEX_W-1:0];
      end else if (token_read) begin
        request = (token_way == READ_WAY_W'(w));
        index   = token_i.addr[EXACT_INDEX_W-1:0];
      end else if (engine_grant) begin
        request = engine_request[w];
        write   = engine_write;
      end
    end

    dtx_ram_1p #(
        .WIDTH($bits(exact_entry_t)),
        .DEPTH(EXACT_WAY_DEPTH)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (request),
        .write_i(write),
        .addr_i (index),
        .wdata_i(wdata),
        .rdata_o(way_rdata[w])
    );
  end

  // Stash
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stash_q <= '0;
    end else if (stash_write) begin
      stash_q[stash_index] <= stash_wdata;
    end
  end

  // Compare the stash in the lookup slot
  logic                      stash_hit;
  result_t                   stash_result;
  logic    [EXACT_STASH-1:0] stash_hits;

  always_comb begin
    stash_result = '0;
    for (int s = 0; s < EXACT_STASH; s++) begin
      stash_hits[s] = (stash_q[s].key == lookup_key_i) && stash_q[s].epoch_mask[lookup_epoch_i];
      if (stash_hits[s]) begin
        stash_result = stash_result | {stash_q[s].action_id, stash_q[s].action_data};
      end
    end
    stash_hit = |stash_hits;
  end

  // Position 4: way data arrives
  logic                           lookup_q;
  logic         [EXACT_KEY_W-1:0] key_q;
  epoch_t                         epoch_q;
  logic                           stash_hit_q;
  result_t                        stash_result_q;
  logic                           read_q;
  logic         [ READ_WAY_W-1:0] read_way_q;
  exact_entry_t                   read_stash_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q       <= 1'b0;
      key_q          <= '0;
      epoch_q        <= 1'b0;
      stash_hit_q    <= 1'b0;
      stash_result_q <= '0;
      read_q         <= 1'b0;
      read_way_q     <= '0;
      read_stash_q   <= '0;
    end else begin
      lookup_q <= lookup_valid_i && !init_active_q;
      read_q   <= token_read && !lookup_valid_i;
      if (lookup_valid_i) begin
        key_q          <= lookup_key_i;
        epoch_q        <= lookup_epoch_i;
        stash_hit_q    <= stash_hit;
        stash_result_q <= stash_result;
      end
      if (token_read) begin
        read_way_q   <= token_way;
        read_stash_q <= stash_q[token_i.addr[STASH_W-1:0]];
      end
    end
  end

  // Compare the ways and merge the hits
  logic         [EXACT_WAYS-1:0] way_hits;
  logic                          hit;
  result_t                       result;
  exact_entry_t                  read_entry;

  always_comb begin
    result = stash_result_q;
    for (int w = 0; w < EXACT_WAYS; w++) begin
      way_hits[w] = (way_rdata[w].key == key_q) && way_rdata[w].epoch_mask[epoch_q];
      if (way_hits[w]) begin
        result = result | {way_rdata[w].action_id, way_rdata[w].action_data};
      end
    end
    hit = (|way_hits) || stash_hit_q;
    if (!hit) begin
      result = '0;
    end
    read_entry = '0;
    if (read_way_q < READ_STASH) begin
      read_entry = way_rdata[read_way_q[1:0]];
    end else if (read_way_q == READ_STASH) begin
      read_entry = read_stash_q;
    end
  end

  // Positions 5 and 6
  logic         result_valid_q;
  logic         hit_q;
  result_t      result_q;
  logic         read_valid_q;
  exact_entry_t read_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      hit_q          <= 1'b0;
      result_q       <= '0;
      read_valid_q   <= 1'b0;
      read_entry_q   <= '0;
      result_valid_o <= 1'b0;
      hit_o          <= 1'b0;
      action_id_o    <= '0;
      action_data_o  <= '0;
      read_valid_o   <= 1'b0;
      read_data_o    <= '0;
    end else begin
      result_valid_q <= lookup_q;
      read_valid_q   <= read_q;
      if (lookup_q) begin
        hit_q    <= hit;
        result_q <= result;
      end
      if (read_q) begin
        read_entry_q <= read_entry;
      end
      result_valid_o <= result_valid_q;
      read_valid_o   <= read_valid_q;
      if (result_valid_q) begin
        hit_o         <= hit_q;
        action_id_o   <= result_q.action_id;
        action_data_o <= result_q.action_data;
      end
      if (read_valid_q) begin
        read_data_o <= TOKEN_DATA_W'(read_entry_q);
      end
    end
  end

  // Hits on one key carry one result
  for (genvar w = 0; w < EXACT_WAYS; w++) begin : g_hit_check
    `DTX_ASSERT(exact_same_result_a,
                (lookup_q && way_hits[w]) |->
                (result == {way_rdata[w].action_id, way_rdata[w].action_data}))
  end
  `DTX_ASSERT(exact_stash_same_result_a, (lookup_q && stash_hit_q) |-> (result == stash_result_q))
  `DTX_ASSERT(exact_no_lookup_in_init_a, init_active_q |-> (!lookup_valid_i && !exact_token))
  `DTX_ASSERT(exact_one_slot_user_a, !(lookup_valid_i && exact_token))
  `DTX_ASSERT_KNOWN(exact_result_valid_known_a, result_valid_o)

endmodule
