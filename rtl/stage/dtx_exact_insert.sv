// Exact-match insertion engine

`include "dtx_assert.svh"

module dtx_exact_insert
  import dtx_pkg::*;
(
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  stage_t                                                    stage_i,
    input  logic                                                      init_done_i,
    input  logic                                                      command_valid_i,
    // The queue keeps only the operation, tag and entry of a command token
    /* verilator lint_off UNUSEDSIGNAL */
    input  token_t                                                    command_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [         EXACT_WAYS-1:0]                    way_request_o,
    output logic                                                      way_write_o,
    output logic         [         EXACT_WAYS-1:0][EXACT_INDEX_W-1:0] way_index_o,
    output exact_entry_t                                              way_wdata_o,
    input  logic                                                      way_grant_i,
    input  exact_entry_t [         EXACT_WAYS-1:0]                    way_rdata_i,
    input  exact_entry_t [        EXACT_STASH-1:0]                    stash_i,
    output logic                                                      stash_write_o,
    output logic         [$clog2(EXACT_STASH)-1:0]                    stash_index_o,
    output exact_entry_t                                              stash_wdata_o,
    output logic                                                      engine_valid_o,
    output key_t                                                      engine_key_o,
    output epoch_t                                                    engine_epoch_o,
    input  logic         [         NUM_HASHES-1:0][       HASH_W-1:0] engine_hash_i,
    input  logic                                                      banks_differ_i,
    output logic                                                      maint_req_o,
    output logic                                                      command_done_o,
    output response_t                                                 response_o,
    input  logic                                                      response_ready_i,
    output logic         [                    1:0]                    live_o,
    output logic                                                      busy_o
);

  // Nodes of a breadth-first search of EXACT_MAX_MOVES levels, four roots and three children each
  function automatic int unsigned node_count_max();
    int unsigned total;
    int unsigned level_nodes;
    total = 0;
    level_nodes = EXACT_WAYS;
    for (int l = 0; l < EXACT_MAX_MOVES; l++) begin
      total += level_nodes;
      level_nodes *= EXACT_WAYS - 1;
    end
    return total;
  endfunction

  localparam int unsigned NODE_DEPTH = node_count_max();
  localparam int unsigned NODE_W = $clog2(NODE_DEPTH + 1);
  localparam int unsigned LEVEL_W = $clog2(EXACT_MAX_MOVES + 1);
  localparam int unsigned WAY_W = $clog2(EXACT_WAYS);
  localparam int unsigned STASH_W = $clog2(EXACT_STASH);
  localparam int unsigned COUNT_W = $clog2(EXACT_WAYS * EXACT_WAY_DEPTH + EXACT_STASH + 1);
  localparam int unsigned MATCH_W = EXACT_WAYS + EXACT_STASH;

  typedef logic [WAY_W-1:0] way_t;
  typedef logic [EXACT_INDEX_W-1:0] index_t;

  // A search node: the occupied slots from the new key's position to this one, and the
  // positions of this slot's occupant in every way
  typedef struct packed {
    logic [LEVEL_W-1:0]           level;
    way_t [EXACT_MAX_MOVES-1:0]   chain_way;
    index_t [EXACT_MAX_MOVES-1:0] chain_index;
    index_t [EXACT_WAYS-1:0]      child;
  } node_t;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_KEY_HASH,
    ST_READ,
    ST_READ_WAIT,
    ST_EVAL,
    ST_EXPAND,
    ST_NEXT,
    ST_NODE_WAIT,
    ST_STASH,
    ST_MOVE_READ,
    ST_MOVE_WAIT,
    ST_MOVE_WRITE,
    ST_WRITE_KEY,
    ST_CLEAR,
    ST_UPDATE,
    ST_DONE
  } state_e;

  typedef struct packed {
    logic valid;
    logic root;
    way_t way;
  } hash_tag_t;

  state_e state_q;
  state_e state_d;

  typedef struct packed {
    token_op_e        op;
    logic [TAG_W-1:0] tag;
    exact_entry_t     entry;
  } command_t;

  // Command queue
  command_t                                     command_in;
  exact_entry_t                                 subject;
  command_t                                     command;
  logic                                         queue_empty;
  logic                                         queue_full;
  logic                                         queue_pop;
  logic         [$clog2(EXACT_CMD_DEPTH+1)-1:0] queue_count;
  exact_entry_t                                 entry;
  logic         [                          1:0] mask;
  logic                                         is_insert;
  logic                                         is_modify;

  assign command_in.op = command_i.op;
  assign command_in.tag = command_i.tag;
  assign command_in.entry = exact_entry_t'(command_i.data[$bits(exact_entry_t)-1:0]);

  dtx_fifo #(
      .WIDTH($bits(command_t)),
      .DEPTH(EXACT_CMD_DEPTH)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (command_valid_i),
      .data_i (command_in),
      .pop_i  (queue_pop),
      .data_o (command),
      .empty_o(queue_empty),
      .full_o (queue_full),
      .count_o(queue_count)
  );

  assign entry = subject;
  assign mask = entry.epoch_mask;
  assign is_insert = (command.op == TOK_EXACT_INSERT);
  assign is_modify = (command.op == TOK_EXACT_MODIFY);

  // Stash refills: the engine's own job of moving a stash entry into the ways
  logic                                     refill_q;
  logic                                     refill_d;
  logic   [    STASH_W-1:0]                 refill_index_q;
  logic   [    STASH_W-1:0]                 refill_index_d;
  logic                                     sweep_q;
  logic                                     sweep_d;
  logic                                     dirty_q;
  logic                                     searching;
  logic                                     abandon;
  logic                                     refill_end;
  logic                                     stash_any;

  // Buckets kept with each stash entry, computed with the bank that its mask names
  index_t [EXACT_STASH-1:0][EXACT_WAYS-1:0] home_q;
  index_t [ EXACT_WAYS-1:0]                 root_q;
  logic                                     home_write;

  // Stash entry returning into a freed bucket
  logic   [    STASH_W-1:0]                 return_index_q;
  logic   [    STASH_W-1:0]                 return_index_d;
  logic                                     return_hit;
  logic                                     stash_return;
  logic   [    STASH_W-1:0]                 return_pick;
  way_t                                     update_way;

  assign subject   = refill_q ? stash_i[refill_index_q] : command.entry;
  assign searching = refill_q || is_insert;

  // Search state
  node_t                         node_q;
  node_t                         node_d;
  exact_entry_t [EXACT_WAYS-1:0] read_q;
  logic         [EXACT_WAYS-1:0] read_ways_q;
  logic         [EXACT_WAYS-1:0] read_ways_d;
  logic         [EXACT_WAYS-1:0] expand_q;
  logic         [EXACT_WAYS-1:0] expand_d;
  logic         [    NODE_W-1:0] node_count_q;
  logic         [    NODE_W-1:0] node_count_d;
  logic         [    NODE_W-1:0] node_read_q;
  logic         [    NODE_W-1:0] node_read_d;
  way_t                          free_way_q;
  way_t                          free_way_d;
  logic         [   LEVEL_W-1:0] move_q;
  logic         [   LEVEL_W-1:0] move_d;
  exact_entry_t                  move_entry_q;
  exact_entry_t                  move_entry_d;
  logic         [   MATCH_W-1:0] match_q;
  logic         [   MATCH_W-1:0] match_d;
  status_e                       status_q;
  status_e                       status_d;

  // Hash requests in flight
  hash_tag_t                     request_q;
  hash_tag_t                     request_d;
  key_t                          engine_key_q;
  key_t                          engine_key_d;
  epoch_t                        engine_epoch_q;
  epoch_t                        engine_epoch_d;
  hash_tag_t    [           1:0] in_flight_q;
  logic                          hashes_idle;

  // Node store
  logic                          node_write;
  node_t                         node_wdata;
  logic                          node_read;
  node_t                         node_rdata;

  dtx_ram_1r1w #(
      .WIDTH($bits(node_t)),
      .DEPTH(NODE_DEPTH)
  ) u_nodes (
      .clk_i  (clk_i),
      .write_i(node_write),
      .waddr_i(node_count_q[$clog2(NODE_DEPTH)-1:0]),
      .wdata_i(node_wdata),
      .read_i (node_read),
      .raddr_i(node_read_q[$clog2(NODE_DEPTH)-1:0]),
      .rdata_o(node_rdata)
  );

  // Response and live counters
  response_t                                response_q;
  logic      [            1:0][COUNT_W-1:0] live_count_q;
  logic      [            1:0]              live_increment;
  logic      [            1:0]              live_decrement;

  // Classify the slots read for the current node
  logic      [ EXACT_WAYS-1:0]              candidate;
  logic      [ EXACT_WAYS-1:0]              free_slot;
  logic      [ EXACT_WAYS-1:0]              way_match;
  logic      [EXACT_STASH-1:0]              stash_match;
  logic      [EXACT_STASH-1:0]              stash_free;
  way_t                                     first_free_way;
  logic      [    STASH_W-1:0]              first_free_stash;
  logic      [    MATCH_W-1:0]              lowest_match;
  way_t                                     source_way;
  index_t                                   source_index;
  way_t                                     target_way;
  index_t                                   target_index;
  logic                                     response_free;

  function automatic epoch_t position_bank(logic [1:0] epoch_mask);
    return epoch_mask == 2'b10;
  endfunction

  always_comb begin
    for (int w = 0; w < EXACT_WAYS; w++) begin
      logic in_chain;
      in_chain = 1'b0;
      for (int j = 0; j < EXACT_MAX_MOVES; j++) begin
        if (LEVEL_W'(j) < node_q.level && node_q.chain_way[j] == way_t'(w) &&
            node_q.chain_index[j] == node_q.child[w]) begin
          in_chain = 1'b1;
        end
      end
      candidate[w] = read_ways_q[w] && !in_chain;
      free_slot[w] = candidate[w] && (read_q[w].epoch_mask == '0);
      way_match[w] = read_ways_q[w] && (read_q[w].key == entry.key) &&
          ((read_q[w].epoch_mask & mask) != '0);
    end
    for (int s = 0; s < EXACT_STASH; s++) begin
      stash_match[s] = (stash_i[s].key == entry.key) && ((stash_i[s].epoch_mask & mask) != '0);
      stash_free[s]  = (stash_i[s].epoch_mask == '0);
    end
    first_free_way = '0;
    for (int w = EXACT_WAYS - 1; w >= 0; w--) begin
      if (free_slot[w]) first_free_way = way_t'(w);
    end
    first_free_stash = '0;
    for (int s = EXACT_STASH - 1; s >= 0; s--) begin
      if (stash_free[s]) first_free_stash = STASH_W'(s);
    end
    lowest_match = match_q & (~match_q + 1'b1);
    stash_any = 1'b0;
    for (int s = 0; s < EXACT_STASH; s++) begin
      if (stash_i[s].epoch_mask != '0) stash_any = 1'b1;
    end
  end

  // Compare the bucket that a delete frees with the buckets kept in the stash
  always_comb begin
    update_way = '0;
    for (int w = EXACT_WAYS - 1; w >= 0; w--) begin
      if (lowest_match[w]) update_way = way_t'(w);
    end
    return_hit  = 1'b0;
    return_pick = '0;
    for (int s = EXACT_STASH - 1; s >= 0; s--) begin
      if (stash_i[s].epoch_mask != '0 && home_q[s][update_way] == node_q.child[update_way]) begin
        return_hit  = 1'b1;
        return_pick = STASH_W'(s);
      end
    end
  end

  // Select the slot a move reads from and the slot it writes to
  always_comb begin
    source_way   = node_q.chain_way[move_q];
    source_index = node_q.chain_index[move_q];
    if (move_q == node_q.level - 1'b1) begin
      target_way   = free_way_q;
      target_index = node_q.child[free_way_q];
    end else begin
      target_way   = node_q.chain_way[move_q+1'b1];
      target_index = node_q.chain_index[move_q+1'b1];
    end
  end

  assign response_free = !response_q.valid || response_ready_i;

  assign hashes_idle   = !request_q.valid && !in_flight_q[0].valid && !in_flight_q[1].valid;

  // Sequence one command
  always_comb begin
    state_d        = state_q;
    node_d         = node_q;
    read_ways_d    = read_ways_q;
    expand_d       = expand_q;
    node_count_d   = node_count_q;
    node_read_d    = node_read_q;
    free_way_d     = free_way_q;
    move_d         = move_q;
    move_entry_d   = move_entry_q;
    match_d        = match_q;
    status_d       = status_q;
    request_d      = '0;
    engine_key_d   = engine_key_q;
    engine_epoch_d = engine_epoch_q;
    way_request_o  = '0;
    way_write_o    = 1'b0;
    way_index_o    = node_q.child;
    way_wdata_o    = '0;
    stash_write_o  = 1'b0;
    stash_index_o  = '0;
    stash_wdata_o  = '0;
    node_read      = 1'b0;
    queue_pop      = 1'b0;
    live_increment = '0;
    live_decrement = '0;
    refill_d       = refill_q;
    refill_index_d = refill_index_q;
    sweep_d        = sweep_q;
    return_index_d = return_index_q;
    home_write     = 1'b0;
    refill_end     = 1'b0;

    unique case (state_q)
      ST_IDLE: begin
        if (!queue_empty && init_done_i) begin
          refill_d     = 1'b0;
          node_d       = '0;
          read_ways_d  = '1;
          node_count_d = '0;
          node_read_d  = '0;
          if (is_insert && mask == 2'b00) begin
            status_d = STATUS_BAD_COMMAND;
            state_d  = ST_DONE;
          end else if (!is_insert && mask == 2'b00) begin
            status_d = STATUS_NOT_FOUND;
            state_d  = ST_DONE;
          end else if (mask == 2'b11 && banks_differ_i) begin
            status_d = STATUS_HASH_MISMATCH;
            state_d  = ST_DONE;
          end else begin
            request_d.valid = 1'b1;
            request_d.root  = 1'b1;
            engine_key_d    = {entry.key, {(KEY_W - EXACT_KEY_W) {1'b0}}};
            engine_epoch_d  = position_bank(mask);
            state_d         = ST_KEY_HASH;
          end
        end else if (init_done_i && sweep_q) begin
          if (stash_i[refill_index_q].epoch_mask != '0) begin
            // Start the search of a refill from its kept buckets
            refill_d     = 1'b1;
            node_d       = '0;
            node_d.child = home_q[refill_index_q];
            read_ways_d  = '1;
            node_count_d = '0;
            node_read_d  = '0;
            state_d      = ST_READ;
          end else begin
            refill_end = 1'b1;
          end
        end else if (init_done_i && dirty_q && stash_any) begin
          sweep_d        = 1'b1;
          refill_index_d = '0;
        end
      end

      // Wait for the key's positions
      ST_KEY_HASH: begin
        if (in_flight_q[1].valid) begin
          for (int w = 0; w < EXACT_WAYS; w++) begin
            node_d.child[w] = engine_hash_i[w][EXACT_INDEX_W-1:0];
          end
          state_d = ST_READ;
        end
      end

      // Read the node's children in every way at once
      ST_READ: begin
        way_request_o = read_ways_q;
        if (way_grant_i) begin
          state_d = ST_READ_WAIT;
        end
      end

      ST_READ_WAIT: begin
        state_d = ST_EVAL;
      end

      ST_EVAL: begin
        if (node_q.level == '0 && !searching) begin
          match_d = {stash_match, way_match};
          if ({stash_match, way_match} == '0) begin
            status_d = STATUS_NOT_FOUND;
            state_d  = ST_DONE;
          end else begin
            state_d = ST_UPDATE;
          end
        end else if (node_q.level == '0 && !refill_q && ((|way_match) || (|stash_match))) begin
          status_d = STATUS_EXISTS;
          state_d  = ST_DONE;
        end else if (|free_slot) begin
          free_way_d = first_free_way;
          if (node_q.level == '0) begin
            state_d = ST_WRITE_KEY;
          end else begin
            move_d  = node_q.level - 1'b1;
            state_d = ST_MOVE_READ;
          end
        end else if (node_q.level < LEVEL_W'(EXACT_MAX_MOVES)) begin
          expand_d = candidate;
          state_d  = ST_EXPAND;
        end else begin
          state_d = ST_NEXT;
        end
      end

      // Hash the occupants of the children, one per cycle
      ST_EXPAND: begin
        if (expand_q != '0) begin
          for (int w = EXACT_WAYS - 1; w >= 0; w--) begin
            if (expand_q[w]) begin
              request_d.way  = way_t'(w);
              engine_key_d   = {read_q[w].key, {(KEY_W - EXACT_KEY_W) {1'b0}}};
              engine_epoch_d = position_bank(read_q[w].epoch_mask);
            end
          end
          request_d.valid = 1'b1;
          expand_d[request_d.way] = 1'b0;
        end else if (hashes_idle) begin
          state_d = ST_NEXT;
        end
      end

      // Take the next node in breadth-first order
      ST_NEXT: begin
        if (node_read_q < node_count_q) begin
          node_read   = 1'b1;
          node_read_d = node_read_q + 1'b1;
          state_d     = ST_NODE_WAIT;
        end else begin
          state_d = ST_STASH;
        end
      end

      ST_NODE_WAIT: begin
        node_d = node_rdata;
        read_ways_d = '1;
        read_ways_d[node_rdata.chain_way[node_rdata.level-1'b1]] = 1'b0;
        state_d = ST_READ;
      end

      // Fall back to the stash
      ST_STASH: begin
        if (refill_q) begin
          refill_end = 1'b1;
          state_d    = ST_IDLE;
        end else begin
          if (|stash_free) begin
            stash_write_o  = 1'b1;
            stash_index_o  = first_free_stash;
            stash_wdata_o  = entry;
            home_write     = 1'b1;
            live_increment = mask;
            status_d       = STATUS_STASHED;
          end else begin
            status_d = STATUS_FULL;
          end
          state_d = ST_DONE;
        end
      end

      // Copy each entry along the path, free end first
      ST_MOVE_READ: begin
        way_request_o[source_way] = 1'b1;
        way_index_o[source_way]   = source_index;
        if (way_grant_i) begin
          state_d = ST_MOVE_WAIT;
        end
      end

      ST_MOVE_WAIT: begin
        move_entry_d = way_rdata_i[source_way];
        state_d      = ST_MOVE_WRITE;
      end

      ST_MOVE_WRITE: begin
        way_request_o[target_way] = 1'b1;
        way_write_o               = 1'b1;
        way_index_o[target_way]   = target_index;
        way_wdata_o               = move_entry_q;
        if (way_grant_i) begin
          if (move_q == '0) begin
            state_d = ST_WRITE_KEY;
          end else begin
            move_d  = move_q - 1'b1;
            state_d = ST_MOVE_READ;
          end
        end
      end

      // Write the new key where the first entry of the path was
      ST_WRITE_KEY: begin
        way_write_o = 1'b1;
        way_wdata_o = entry;
        if (node_q.level == '0) begin
          way_request_o[free_way_q] = 1'b1;
        end else begin
          way_request_o[node_q.chain_way[0]] = 1'b1;
          way_index_o[node_q.chain_way[0]]   = node_q.chain_index[0];
        end
        if (way_grant_i) begin
          if (refill_q) begin
            return_index_d = refill_index_q;
            state_d        = ST_CLEAR;
          end else begin
            live_increment = mask;
            status_d       = STATUS_OK;
            state_d        = ST_DONE;
          end
        end
      end

      // Clear the stash copy once its way copy is written
      ST_CLEAR: begin
        stash_write_o = 1'b1;
        stash_index_o = return_index_q;
        if (refill_q) begin
          refill_end = 1'b1;
          state_d    = ST_IDLE;
        end else begin
          state_d = ST_UPDATE;
        end
      end

      // Delete or modify every matching entry in place, stash first
      ST_UPDATE: begin
        if (match_q == '0) begin
          status_d = STATUS_OK;
          state_d  = ST_DONE;
        end else if (match_q[MATCH_W-1:EXACT_WAYS] != '0) begin
          for (int s = 0; s < EXACT_STASH; s++) begin
            if (lowest_match[EXACT_WAYS+s]) begin
              stash_index_o  = STASH_W'(s);
              live_decrement = stash_i[s].epoch_mask;
            end
          end
          stash_write_o = 1'b1;
          if (is_modify) begin
            stash_wdata_o  = entry;
            live_increment = mask;
          end
          match_d = match_q & ~lowest_match;
        end else begin
          way_write_o = 1'b1;
          for (int w = 0; w < EXACT_WAYS; w++) begin
            if (lowest_match[w]) begin
              way_request_o[w] = 1'b1;
            end
          end
          // A delete writes a returning stash entry over the deleted one
          if (is_modify) begin
            way_wdata_o = entry;
          end else if (return_hit) begin
            way_wdata_o = stash_i[return_pick];
          end
          if (way_grant_i) begin
            for (int w = 0; w < EXACT_WAYS; w++) begin
              if (lowest_match[w]) begin
                live_decrement = read_q[w].epoch_mask;
              end
            end
            if (is_modify) begin
              live_increment = mask;
            end else if (return_hit) begin
              return_index_d = return_pick;
              state_d        = ST_CLEAR;
            end
            match_d = match_q & ~lowest_match;
          end
        end
      end

      // Hand back the status and the credit
      ST_DONE: begin
        if (response_free) begin
          queue_pop = 1'b1;
          state_d   = ST_IDLE;
        end
      end

      default: state_d = ST_IDLE;
    endcase

    // Step to the next stash entry of the sweep
    if (refill_end) begin
      refill_d       = 1'b0;
      refill_index_d = refill_index_q + 1'b1;
      if (refill_index_q == STASH_W'(EXACT_STASH - 1)) begin
        sweep_d = 1'b0;
      end
    end

    // A new command abandons a refill search before its first write. The search waits for its
    // hashes in flight, so that none of them is taken for the command's own.
    if (abandon) begin
      state_d       = ST_IDLE;
      refill_d      = 1'b0;
      request_d     = '0;
      way_request_o = '0;
      node_read     = 1'b0;
    end
  end

  assign abandon = refill_q && !queue_empty && hashes_idle &&
      (state_q inside {ST_READ, ST_READ_WAIT, ST_EVAL, ST_EXPAND, ST_NEXT, ST_NODE_WAIT});
  assign stash_return = (state_q == ST_CLEAR);

  // Record expanded nodes as their hashes return
  always_comb begin
    node_write = in_flight_q[1].valid && !in_flight_q[1].root &&
        (node_count_q < NODE_W'(NODE_DEPTH));
    node_wdata = node_q;
    node_wdata.level = node_q.level + 1'b1;
    node_wdata.chain_way[node_q.level] = in_flight_q[1].way;
    node_wdata.chain_index[node_q.level] = node_q.child[in_flight_q[1].way];
    for (int w = 0; w < EXACT_WAYS; w++) begin
      node_wdata.child[w] = engine_hash_i[w][EXACT_INDEX_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= ST_IDLE;
      node_q         <= '0;
      read_q         <= '0;
      read_ways_q    <= '0;
      expand_q       <= '0;
      node_count_q   <= '0;
      node_read_q    <= '0;
      free_way_q     <= '0;
      move_q         <= '0;
      move_entry_q   <= '0;
      match_q        <= '0;
      status_q       <= STATUS_OK;
      request_q      <= '0;
      engine_key_q   <= '0;
      engine_epoch_q <= 1'b0;
      in_flight_q    <= '0;
      refill_q       <= 1'b0;
      refill_index_q <= '0;
      sweep_q        <= 1'b0;
      return_index_q <= '0;
      root_q         <= '0;
    end else begin
      state_q        <= state_d;
      node_q         <= node_d;
      read_ways_q    <= read_ways_d;
      expand_q       <= expand_d;
      node_count_q   <= node_write ? node_count_q + 1'b1 : node_count_d;
      node_read_q    <= node_read_d;
      free_way_q     <= free_way_d;
      move_q         <= move_d;
      move_entry_q   <= move_entry_d;
      match_q        <= match_d;
      status_q       <= status_d;
      request_q      <= request_d;
      engine_key_q   <= engine_key_d;
      engine_epoch_q <= engine_epoch_d;
      in_flight_q    <= {in_flight_q[0], request_q};
      refill_q       <= refill_d;
      refill_index_q <= refill_index_d;
      sweep_q        <= sweep_d;
      return_index_q <= return_index_d;
      if (state_q == ST_KEY_HASH) begin
        root_q <= node_d.child;
      end
      if (state_q == ST_READ_WAIT) begin
        read_q <= way_rdata_i;
      end
    end
  end

  // Keep the buckets of each new stash entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      home_q <= '0;
    end else if (home_write) begin
      home_q[first_free_stash] <= root_q;
    end
  end

  // Mark the table changed by any way write, so that a new sweep tries the stash again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_q <= 1'b0;
    end else if (way_write_o && (|way_request_o) && way_grant_i) begin
      dirty_q <= 1'b1;
    end else if (state_q == ST_IDLE && queue_empty && !sweep_q && init_done_i) begin
      dirty_q <= 1'b0;
    end
  end

  assign engine_valid_o = request_q.valid;
  assign engine_key_o   = engine_key_q;
  assign engine_epoch_o = engine_epoch_q;

  // Hold the response until it is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_q <= '0;
    end else if (state_q == ST_DONE && response_free) begin
      response_q.valid  <= 1'b1;
      response_q.stage  <= stage_i;
      response_q.tag    <= command.tag;
      response_q.status <= status_q;
      response_q.data   <= '0;
    end else if (response_ready_i) begin
      response_q.valid <= 1'b0;
    end
  end

  assign response_o = response_q;
  assign command_done_o = queue_pop;

  // Count live entries per epoch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_count_q <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        live_count_q[e] <= live_count_q[e] + COUNT_W'(live_increment[e]) -
            COUNT_W'(live_decrement[e]);
      end
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_live
    assign live_o[e] = (live_count_q[e] != '0);
  end

  // Refills are background work that holds back neither bank writes nor commits
  assign busy_o = !queue_empty || (state_q != ST_IDLE && !refill_q);
  assign maint_req_o = busy_o && (state_q != ST_DONE);

  `DTX_ASSERT(insert_queue_credit_a, command_valid_i |-> !queue_full)
  `DTX_ASSERT(insert_queue_count_a, queue_count <= ($clog2(EXACT_CMD_DEPTH + 1))'(EXACT_CMD_DEPTH))
  `DTX_ASSERT_STABLE(insert_response_stable_a, response_o.valid, response_ready_i, response_o)
  `DTX_ASSERT(insert_write_granted_a, (way_write_o && (|way_request_o)) |-> ($onehot(way_request_o)
                                      ))
  `DTX_ASSERT(insert_node_bound_a, node_write |-> (node_count_q < NODE_W'(NODE_DEPTH)))
  `DTX_ASSERT(
      insert_live_underflow_a,
      (!live_decrement[0] || live_count_q[0] != '0) && (!live_decrement[1] || live_count_q[1] != '0))
  `DTX_ASSERT(insert_hash_tag_a,
              in_flight_q[1].valid |-> (state_q == ST_KEY_HASH || state_q == ST_EXPAND))
  `DTX_ASSERT(insert_clear_after_copy_a, stash_return |-> $past
                                         (way_write_o && (|way_request_o) && way_grant_i))
  `DTX_ASSERT(insert_refill_silent_a,
              refill_q |-> (state_q != ST_DONE && live_increment == '0 && live_decrement == '0))
  `DTX_ASSERT(insert_abandon_before_write_a, abandon |-> !way_write_o && !stash_write_o)
  `DTX_ASSERT_KNOWN(insert_state_known_a, state_q)

endmodule
