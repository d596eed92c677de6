// Behavioural stand-in for the exact-match table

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

  // Ways indexed by hash, plus a stash; commands take effect two cycles after their token
  exact_entry_t way_q  [ EXACT_WAYS] [EXACT_WAY_DEPTH];
  exact_entry_t stash_q[EXACT_STASH];

  typedef struct packed {
    logic                    valid;
    logic                    hit;
    action_id_t              action_id;
    action_data_t            action_data;
    logic                    read_valid;
    logic [TOKEN_DATA_W-1:0] read_data;
  } result_t;

  result_t result_q[3];
  token_t  command_q[2];
  logic    command_valid_q[2];

  always_comb begin
    engine_valid_o = token_valid_i && token_is_command(token_i.op);
    engine_key_o = '0;
    engine_key_o[KEY_W-1-:EXACT_KEY_W] = token_i.data[EXACT_KEY_W-1:0];
    engine_epoch_o = token_i.data[$bits(exact_entry_t)-1] ? 1'b1 : 1'b0;
    if (token_i.data[$bits(exact_entry_t)-2]) engine_epoch_o = 1'b0;
  end

  function automatic logic entry_matches(exact_entry_t entry, logic [EXACT_KEY_W-1:0] key,
                                         logic [1:0] mask);
    return (entry.epoch_mask & mask) != 0 && entry.key == key;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int w = 0; w < EXACT_WAYS; w++)
      for (int i = 0; i < EXACT_WAY_DEPTH; i++) way_q[w][i] <= '0;
      for (int s = 0; s < EXACT_STASH; s++) stash_q[s] <= '0;
      for (int i = 0; i < 3; i++) result_q[i] <= '0;
      command_valid_q[0] <= 1'b0;
      command_valid_q[1] <= 1'b0;
      command_done_o <= 1'b0;
      response_o <= '0;
    end else begin
      result_t now;
      now = '0;
      now.valid = lookup_valid_i;
      if (lookup_valid_i) begin
        for (int w = 0; w < EXACT_WAYS; w++) begin
          exact_entry_t e;
          e = way_q[w][lookup_hash_i[w][EXACT_INDEX_W-1:0]];
          if (entry_matches(e, lookup_key_i, 2'(1) << lookup_epoch_i)) begin
            now.hit = 1'b1;
            now.action_id = e.action_id;
            now.action_data = e.action_data;
          end
        end
        for (int s = 0; s < EXACT_STASH; s++) begin
          if (entry_matches(stash_q[s], lookup_key_i, 2'(1) << lookup_epoch_i)) begin
            now.hit = 1'b1;
            now.action_id = stash_q[s].action_id;
            now.action_data = stash_q[s].action_data;
          end
        end
      end
      if (token_valid_i && token_i.op == TOK_EXACT_READ) begin
        now.read_valid = 1'b1;
        if (token_i.addr[13:11] < 4)
          now.read_data = TOKEN_DATA_W'(way_q[token_i.addr[12:11]][token_i.addr[10:0]]);
        else now.read_data = TOKEN_DATA_W'(stash_q[token_i.addr[2:0]]);
      end
      result_q[0] <= now;
      result_q[1] <= result_q[0];
      result_q[2] <= result_q[1];

      command_valid_q[0] <= token_valid_i && token_is_command(token_i.op);
      command_q[0] <= token_i;
      command_valid_q[1] <= command_valid_q[0];
      command_q[1] <= command_q[0];

      // Execute a command once its hashes are back
      command_done_o <= 1'b0;
      if (response_ready_i) response_o.valid <= 1'b0;
      if (command_valid_q[1]) begin
        exact_entry_t entry;
        status_e status;
        logic found;
        logic placed;
        entry  = command_q[1].data[$bits(exact_entry_t)-1:0];
        status = STATUS_NOT_FOUND;
        found  = 1'b0;
        placed = 1'b0;
        for (int w = 0; w < EXACT_WAYS; w++) begin
          logic [EXACT_INDEX_W-1:0] index;
          index = engine_hash_i[w][EXACT_INDEX_W-1:0];
          if (entry_matches(way_q[w][index], entry.key, entry.epoch_mask)) begin
            found = 1'b1;
            if (command_q[1].op == TOK_EXACT_DELETE) way_q[w][index] <= '0;
            if (command_q[1].op == TOK_EXACT_MODIFY) way_q[w][index] <= entry;
          end
        end
        for (int s = 0; s < EXACT_STASH; s++) begin
          if (entry_matches(stash_q[s], entry.key, entry.epoch_mask)) begin
            found = 1'b1;
            if (command_q[1].op == TOK_EXACT_DELETE) stash_q[s] <= '0;
            if (command_q[1].op == TOK_EXACT_MODIFY) stash_q[s] <= entry;
          end
        end
        if (command_q[1].op == TOK_EXACT_INSERT) begin
          if (entry.epoch_mask == 2'b00) status = STATUS_BAD_COMMAND;
          else if (found) status = STATUS_EXISTS;
          else begin
            status = STATUS_FULL;
            for (int w = 0; w < EXACT_WAYS; w++) begin
              logic [EXACT_INDEX_W-1:0] index;
              index = engine_hash_i[w][EXACT_INDEX_W-1:0];
              if (!placed && way_q[w][index].epoch_mask == 2'b00) begin
                way_q[w][index] <= entry;
                placed = 1'b1;
                status = STATUS_OK;
              end
            end
            for (int s = 0; s < EXACT_STASH; s++) begin
              if (!placed && stash_q[s].epoch_mask == 2'b00) begin
                stash_q[s] <= entry;
                placed = 1'b1;
                status = STATUS_STASHED;
              end
            end
          end
        end else if (found) begin
          status = STATUS_OK;
        end
        command_done_o <= 1'b1;
        response_o.valid <= 1'b1;
        response_o.stage <= stage_i;
        response_o.tag <= command_q[1].tag;
        response_o.status <= status;
        response_o.data <= '0;
      end
    end
  end

  assign result_valid_o = result_q[2].valid;
  assign hit_o = result_q[2].hit;
  assign action_id_o = result_q[2].action_id;
  assign action_data_o = result_q[2].action_data;
  assign read_valid_o = result_q[2].read_valid;
  assign read_data_o = result_q[2].read_data;
  assign maint_req_o = 1'b0;
  assign live_o = 2'b11;
  assign busy_o = command_valid_q[0] || command_valid_q[1];
  assign init_done_o = 1'b1;

  logic unused;
  assign unused = banks_differ_i;

endmodule
