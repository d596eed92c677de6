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

  // Token queue
  logic   token_empty;
  logic   token_full;
  token_t token_head;

  dtx_fifo #(
      .WIDTH($bits(token_t)),
      .DEPTH(TOKEN_QUEUE_DEPTH)
  ) u_token_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .data_i (push_token_i),
      .pop_i  (token_pop_i),
      .data_o (token_head),
      .empty_o(token_empty),
      .full_o (token_full),
      .count_o(token_count_o)
  );

  assign full_o  = token_full;
  assign token_o = token_head;

  // Classify the head
  logic head_command;
  logic head_read;

  assign head_command = token_is_command(token_head.op);
  assign head_read = token_is_read(token_head.op);

  // Command credits per stage
  logic [NUM_STAGES-1:0][CREDIT_W-1:0] credits_used_q;
  logic [NUM_STAGES-1:0] credit_free;
  logic [NUM_STAGES-1:0] head_stage_hit;
  logic head_credit_free;

  always_comb begin
    head_credit_free = 1'b0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      credit_free[s] = credits_used_q[s] < CREDIT_W'(EXACT_CMD_DEPTH);
      head_stage_hit[s] = (token_head.stage == stage_t'(s));
      if (head_stage_hit[s]) begin
        head_credit_free = credit_free[s];
      end
      commands_pending_o[s] = (credits_used_q[s] != '0);
    end
  end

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

  // Offer the head only against room for it
  logic head_room;

  always_comb begin
    if (head_command) begin
      head_room = head_credit_free;
    end else if (head_read) begin
      head_room = read_room;
    end else begin
      head_room = 1'b1;
    end
  end

  assign token_valid_o = !token_empty && init_done_i && head_room;

  // Keep the last entry for a waiting read token, so its offer is never withdrawn
  assign hold_for_token = !token_empty && init_done_i && head_read;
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
      candidate = (int'(last_grant_q) + k) % NUM_STAGES;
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

  // Update credits, reservations and holding registers
  logic issue_command;
  logic issue_read;

  assign issue_command = token_pop_i && head_command;
  assign issue_read = token_pop_i && head_read;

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
        credits_used_q[s] <= credits_used_q[s] + CREDIT_W'(issue_command && head_stage_hit[s]) -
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
    `DTX_ASSERT(
        credit_no_underflow_a,
        command_done_i[s] |-> (credits_used_q[s] != '0) || (issue_command && head_stage_hit[s]))
    `DTX_ASSERT(credit_no_overflow_a, credits_used_q[s] <= CREDIT_W'(EXACT_CMD_DEPTH))
    `DTX_ASSERT_STABLE(engine_response_stable_a, response_i[s].valid, response_ready_o[s],
                       response_i[s])
  end

  `DTX_ASSERT(pipe_response_reserved_a, pipe_response_i.valid |-> reserved_q != '0)
  `DTX_ASSERT(resp_total_bound_a, (occupancy + TOTAL_W'(reserved_q)) <= TOTAL_W'(RESPONSE_DEPTH))
  `DTX_ASSERT(resp_no_overflow_a, resp_push |-> !resp_full || resp_pop_i)
  `DTX_ASSERT(engine_ready_onehot_a, $onehot0(response_ready_o))

endmodule
