// Token queue and response buffer

`include "dtx_assert.svh"

module dtx_config_tokens
  import dtx_pkg::*;
#(
    parameter int unsigned NUM_STAGES = INGRESS_STAGES,
    localparam int unsigned TOKEN_COUNT_W = $clog2(TOKEN_QUEUE_DEPTH + 1),
    localparam int unsigned RESP_COUNT_W = $clog2(RESPONSE_DEPTH + 1)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          init_done_i,
    // Register side
    input  logic                          push_i,
    input  token_t                        push_token_i,
    output logic                          full_o,
    output logic      [TOKEN_COUNT_W-1:0] token_count_o,
    input  logic                          resp_pop_i,
    output logic                          resp_valid_o,
    output response_t                     resp_head_o,
    output logic      [ RESP_COUNT_W-1:0] resp_count_o,
    output logic      [ RESP_COUNT_W-1:0] resp_reserved_o,
    output logic      [   NUM_STAGES-1:0] commands_pending_o,
    input  logic                          commit_request_i,
    output logic                          commit_pending_o,
    output logic                          commit_fire_o,
    // Pipe side
    output logic                          token_valid_o,
    output token_t                        token_o,
    input  logic                          token_pop_i,
    input  logic      [   NUM_STAGES-1:0] command_done_i,
    input  response_t [   NUM_STAGES-1:0] response_i,
    output logic      [   NUM_STAGES-1:0] response_ready_o,
    input  response_t                     pipe_response_i
);

  localparam int unsigned CREDIT_W = $clog2(EXACT_CMD_DEPTH + 1);
  localparam int unsigned STAGE_INDEX_W = (NUM_STAGES > 1) ? $clog2(NUM_STAGES) : 1;
  localparam int unsigned TOTAL_W = RESP_COUNT_W + 2;
  localparam int unsigned ENTRY_W = $clog2(TOKEN_QUEUE_DEPTH);

  // Two spare bits keep every queued token and the barrier within half the sequence range
  localparam int unsigned TOKEN_SEQ_W = ENTRY_W + 2;

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [TOKEN_SEQ_W-1:0] token_seq_t;

  // Tell whether sequence a was queued before sequence b
  function automatic logic seq_before(token_seq_t a, token_seq_t b);
    token_seq_t difference;
    difference = a - b;
    return difference[TOKEN_SEQ_W-1];
  endfunction

  // Token entries, linked into one list per stage
  token_t entry_token_q[TOKEN_QUEUE_DEPTH];
  token_op_e [TOKEN_QUEUE_DEPTH-1:0] entry_op_q;
  token_seq_t [TOKEN_QUEUE_DEPTH-1:0] entry_seq_q;
  entry_t [TOKEN_QUEUE_DEPTH-1:0] entry_next_q;
  logic [TOKEN_QUEUE_DEPTH-1:0] entry_free_q;
  logic [TOKEN_COUNT_W-1:0] token_count_q;
  token_seq_t next_seq_q;
  entry_t [NUM_STAGES-1:0] stage_head_q;
  entry_t [NUM_STAGES-1:0] stage_tail_q;
  logic [NUM_STAGES-1:0][TOKEN_COUNT_W-1:0] stage_count_q;

  logic token_full;

  assign token_full = (token_count_q == TOKEN_COUNT_W'(TOKEN_QUEUE_DEPTH));
  assign full_o = token_full;
  assign token_count_o = token_count_q;

  // Pick the lowest free entry for a push
  entry_t alloc_entry;
  logic   alloc_found;

  always_comb begin
    alloc_entry = '0;
    alloc_found = 1'b0;
    for (int e = 0; e < TOKEN_QUEUE_DEPTH; e++) begin
      if (!alloc_found && entry_free_q[e]) begin
        alloc_entry = entry_t'(e);
        alloc_found = 1'b1;
      end
    end
  end

  // The offered token keeps its entry until the pipe takes it
  logic   offer_valid_q;
  entry_t offer_entry_q;
  token_t offer_token;
  logic   offer_command;
  logic   offer_read;

  assign offer_token = entry_token_q[offer_entry_q];
  assign offer_command = token_is_command(offer_token.op);
  assign offer_read = token_is_read(offer_token.op);
  assign token_valid_o = offer_valid_q;
  assign token_o = offer_token;

  // Command credits per stage
  logic [NUM_STAGES-1:0][CREDIT_W-1:0] credits_used_q;
  logic [NUM_STAGES-1:0] credit_free;

  always_comb begin
    for (int s = 0; s < NUM_STAGES; s++) begin
      credit_free[s] = credits_used_q[s] < CREDIT_W'(EXACT_CMD_DEPTH);
      commands_pending_o[s] = (credits_used_q[s] != '0);
    end
  end

  // Commit barrier
  logic commit_pending_q;
  token_seq_t barrier_q;
  token_seq_t barrier;

  assign barrier = commit_pending_q ? barrier_q : next_seq_q;

  // Response buffer accounting
  logic [RESP_COUNT_W-1:0] resp_count;
  logic [RESP_COUNT_W-1:0] reserved_q;
  logic pipe_held_q;
  response_t pipe_response_q;
  logic engine_held_q;
  response_t engine_response_q;
  logic [TOTAL_W-1:0] occupancy;
  logic read_room;
  logic hold_for_token;
  logic engine_room;

  assign occupancy = TOTAL_W'(resp_count) + TOTAL_W'(pipe_held_q) + TOTAL_W'(engine_held_q);
  assign read_room = (occupancy + TOTAL_W'(reserved_q)) < TOTAL_W'(RESPONSE_DEPTH);

  // Classify the head of each stage
  logic [NUM_STAGES-1:0] stage_nonempty;
  logic [NUM_STAGES-1:0] stage_head_command;
  logic [NUM_STAGES-1:0] stage_head_read;
  logic [NUM_STAGES-1:0] stage_head_earlier;
  logic [NUM_STAGES-1:0] stage_ready;
  token_seq_t [NUM_STAGES-1:0] stage_head_seq;

  always_comb begin
    for (int s = 0; s < NUM_STAGES; s++) begin
      token_op_e op;
      logic room;
      op = entry_op_q[stage_head_q[s]];
      stage_head_seq[s] = entry_seq_q[stage_head_q[s]];
      stage_nonempty[s] = (stage_count_q[s] != '0);
      stage_head_command[s] = token_is_command(op);
      stage_head_read[s] = token_is_read(op);
      stage_head_earlier[s] = seq_before(stage_head_seq[s], barrier);
      if (stage_head_command[s]) begin
        room = credit_free[s];
      end else if (stage_head_read[s]) begin
        room = read_room;
      end else begin
        room = 1'b1;
      end
      stage_ready[s] = stage_nonempty[s] && init_done_i && room &&
          (!commit_pending_q || stage_head_earlier[s]);
    end
  end

  // Offer the oldest ready head, one token at a time
  logic select;
  logic [STAGE_INDEX_W-1:0] select_stage;

  always_comb begin
    token_seq_t best_age;
    token_seq_t age;
    logic found;
    select_stage = '0;
    best_age = '0;
    found = 1'b0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      age = next_seq_q - stage_head_seq[s];
      if (stage_ready[s] && (!found || (age > best_age))) begin
        select_stage = STAGE_INDEX_W'(s);
        best_age = age;
        found = 1'b1;
      end
    end
    select = found && !offer_valid_q;
  end

  // Keep the last entry for a waiting read token, so its offer is never withdrawn
  assign hold_for_token = (offer_valid_q && offer_read) ||
      (init_done_i && (|(stage_nonempty & stage_head_read)));
  assign engine_room = (!engine_held_q || pipe_held_q == 1'b0) &&
      ((occupancy + TOTAL_W'(reserved_q) + TOTAL_W'(hold_for_token)) < TOTAL_W'(RESPONSE_DEPTH));

  // Pick one engine response round-robin
  logic [STAGE_INDEX_W-1:0] last_grant_q;
  logic [NUM_STAGES-1:0] grant;
  logic [STAGE_INDEX_W-1:0] grant_index;
  logic grant_any;

  always_comb begin
    grant = '0;
    grant_index = last_grant_q;
    grant_any = 1'b0;
    for (int k = 1; k <= NUM_STAGES; k++) begin
      int unsigned candidate;
      candidate = int'(last_grant_q) + k;
      if (candidate >= NUM_STAGES) begin
        candidate = candidate - NUM_STAGES;
      end
      if (!grant_any && response_i[candidate].valid) begin
        grant_any = 1'b1;
        grant[candidate] = 1'b1;
        grant_index = STAGE_INDEX_W'(candidate);
      end
    end
  end

  assign response_ready_o = engine_room ? grant : '0;

  logic engine_take;
  response_t engine_selected;

  assign engine_take = engine_room && grant_any;

  always_comb begin
    engine_selected = '0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (grant[s]) begin
        engine_selected = response_i[s];
      end
    end
  end

  // Move one held response per cycle into the buffer, pipe first
  logic resp_push;
  response_t resp_push_data;
  logic engine_moves;

  assign engine_moves = engine_held_q && !pipe_held_q;
  assign resp_push = pipe_held_q || engine_held_q;
  assign resp_push_data = pipe_held_q ? pipe_response_q : engine_response_q;

  logic resp_empty;
  logic resp_full;
  response_t resp_head;

  dtx_fifo #(
      .WIDTH($bits(response_t)),
      .DEPTH(RESPONSE_DEPTH)
  ) u_resp_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (resp_push),
      .data_i (resp_push_data),
      .pop_i  (resp_pop_i),
      .data_o (resp_head),
      .empty_o(resp_empty),
      .full_o (resp_full),
      .count_o(resp_count)
  );

  assign resp_valid_o = !resp_empty;
  assign resp_head_o = resp_head;
  assign resp_count_o = resp_count;
  assign resp_reserved_o = reserved_q;

  // Let a commit take effect once nothing queued before it waits
  logic earlier_waiting;
  logic commit_open;

  assign earlier_waiting = offer_valid_q || (|(stage_nonempty & stage_head_earlier)) ||
      (|commands_pending_o);
  assign commit_open = commit_request_i || commit_pending_q;
  assign commit_fire_o = commit_open && !earlier_waiting;
  assign commit_pending_o = commit_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_pending_q <= 1'b0;
      barrier_q <= '0;
    end else begin
      commit_pending_q <= commit_open && earlier_waiting;
      if (commit_request_i) begin
        barrier_q <= next_seq_q;
      end
    end
  end

  // Store a pushed token
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entry_token_q[alloc_entry] <= push_token_i;
    end
  end

  // Link pushes, move the selected head to the offer, free the entry when the pipe takes it
  logic [NUM_STAGES-1:0] push_hit;
  logic [NUM_STAGES-1:0] select_hit;

  always_comb begin
    for (int s = 0; s < NUM_STAGES; s++) begin
      push_hit[s]   = push_i && (push_token_i.stage == stage_t'(s));
      select_hit[s] = select && (select_stage == STAGE_INDEX_W'(s));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_free_q <= '1;
      entry_seq_q <= '0;
      entry_op_q <= {TOKEN_QUEUE_DEPTH{TOK_NOP}};
      entry_next_q <= '0;
      token_count_q <= '0;
      next_seq_q <= '0;
      stage_head_q <= '0;
      stage_tail_q <= '0;
      stage_count_q <= '0;
      offer_valid_q <= 1'b0;
      offer_entry_q <= '0;
    end else begin
      token_count_q <= token_count_q + TOKEN_COUNT_W'(push_i) - TOKEN_COUNT_W'(token_pop_i);
      if (push_i) begin
        entry_free_q[alloc_entry] <= 1'b0;
        entry_seq_q[alloc_entry] <= next_seq_q;
        entry_op_q[alloc_entry] <= push_token_i.op;
        next_seq_q <= next_seq_q + 1'b1;
      end
      if (token_pop_i) begin
        entry_free_q[offer_entry_q] <= 1'b1;
        offer_valid_q <= 1'b0;
      end
      if (select) begin
        offer_valid_q <= 1'b1;
        offer_entry_q <= stage_head_q[select_stage];
      end
      for (int s = 0; s < NUM_STAGES; s++) begin
        stage_count_q[s] <= stage_count_q[s] + TOKEN_COUNT_W'(push_hit[s]) -
            TOKEN_COUNT_W'(select_hit[s]);
        if (select_hit[s]) begin
          stage_head_q[s] <= entry_next_q[stage_head_q[s]];
        end
        if (push_hit[s]) begin
          stage_tail_q[s] <= alloc_entry;
          if (stage_count_q[s] == TOKEN_COUNT_W'(select_hit[s])) begin
            stage_head_q[s] <= alloc_entry;
          end else begin
            entry_next_q[stage_tail_q[s]] <= alloc_entry;
          end
        end
      end
    end
  end

  // Update credits, reservations and holding registers
  logic issue_command;
  logic issue_read;

  assign issue_command = token_pop_i && offer_command;
  assign issue_read = token_pop_i && offer_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_used_q <= '0;
      reserved_q <= '0;
      pipe_held_q <= 1'b0;
      pipe_response_q <= '0;
      engine_held_q <= 1'b0;
      engine_response_q <= '0;
      last_grant_q <= '0;
    end else begin
      for (int s = 0; s < NUM_STAGES; s++) begin
        credits_used_q[s] <= credits_used_q[s] +
            CREDIT_W'(issue_command && (offer_token.stage == stage_t'(s))) -
            CREDIT_W'(command_done_i[s]);
      end
      reserved_q  <= reserved_q + RESP_COUNT_W'(issue_read) - RESP_COUNT_W'(pipe_response_i.valid);
      pipe_held_q <= pipe_response_i.valid;
      if (pipe_response_i.valid) begin
        pipe_response_q <= pipe_response_i;
      end
      if (engine_take) begin
        engine_held_q <= 1'b1;
        engine_response_q <= engine_selected;
        last_grant_q <= grant_index;
      end else if (engine_moves) begin
        engine_held_q <= 1'b0;
      end
    end
  end

  // Handshakes
  `DTX_ASSERT_HOLD(token_valid_hold_a, token_valid_o, token_pop_i)
  `DTX_ASSERT_STABLE(token_stable_a, token_valid_o, token_pop_i, token_o)
  `DTX_ASSERT(token_pop_valid_a, token_pop_i |-> token_valid_o)
  `DTX_ASSERT(token_push_room_a, push_i |-> !token_full)
  `DTX_ASSERT(resp_pop_valid_a, resp_pop_i |-> !resp_empty)
  `DTX_ASSERT_KNOWN(token_valid_known_a, token_valid_o)
  `DTX_ASSERT_KNOWN(response_ready_known_a, response_ready_o)

  // Credits and reservations
  for (genvar s = 0; s < NUM_STAGES; s++) begin : g_credit_checks
    `DTX_ASSERT(credit_no_underflow_a, command_done_i[s] |-> (credits_used_q[s] != '0))
    `DTX_ASSERT(credit_no_overflow_a, credits_used_q[s] <= CREDIT_W'(EXACT_CMD_DEPTH))
    `DTX_ASSERT_STABLE(engine_response_stable_a, response_i[s].valid, response_ready_o[s],
                       response_i[s])
  end

  `DTX_ASSERT(pipe_response_reserved_a, pipe_response_i.valid |-> reserved_q != '0)
  `DTX_ASSERT(resp_total_bound_a, (occupancy + TOTAL_W'(reserved_q)) <= TOTAL_W'(RESPONSE_DEPTH))
  `DTX_ASSERT(resp_no_overflow_a, resp_push |-> !resp_full || resp_pop_i)
  `DTX_ASSERT(engine_ready_onehot_a, $onehot0(response_ready_o))

  // Queue bookkeeping
  `DTX_ASSERT(token_alloc_free_a, push_i |-> alloc_found)
  `DTX_ASSERT(token_push_stage_a, push_i |-> (push_token_i.stage < stage_t'(NUM_STAGES)))
  `DTX_ASSERT(token_pop_entry_used_a, token_pop_i |-> !entry_free_q[offer_entry_q])
  `DTX_ASSERT(token_count_free_a, TOKEN_COUNT_W'($countones(~entry_free_q)) == token_count_q)
  `DTX_ASSERT(token_select_ready_a, select |-> stage_ready[select_stage])

  // Commit barrier
  `DTX_ASSERT(commit_fire_clean_a, commit_fire_o |-> !offer_valid_q && !(|commands_pending_o))
  `DTX_ASSERT(commit_request_single_a, commit_request_i |-> !commit_pending_q)
  `DTX_ASSERT(token_behind_barrier_a, (token_pop_i && commit_pending_q) |-> seq_before(
                                      entry_seq_q[offer_entry_q], barrier_q))

  // Tokens of one stage leave in queue order
  for (genvar s = 0; s < NUM_STAGES; s++) begin : g_order_checks
    `DTX_ASSERT(stage_order_a,
                (token_pop_i && (offer_token.stage == stage_t'(s)) &&
                                stage_nonempty[s]) |->
                seq_before(
                    entry_seq_q[offer_entry_q], stage_head_seq[s]
                ))
  end

endmodule
