// Parse engine with four contexts and two loop slots

`include "dtx_assert.svh"

module dtx_parse_engine
  import dtx_pkg::*;
  import dtx_parser_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  engine_id_t                              engine_id_i,
    input  cfg_write_t                              cfg_write_i,
    input  parse_start_t  [                    1:0] parse_start_i,
    input  context_take_t [        NUM_SOURCES-1:0] take_i,
    input  hdr_beat_t     [        NUM_SOURCES-1:0] beat_i,
    output parse_key_t                              search_key_o,
    output epoch_t                                  search_epoch_o,
    input  logic                                    search_hit_i,
    input  logic          [      PARSE_INDEX_W-1:0] search_index_i,
    output logic          [CONTEXTS_PER_ENGINE-1:0] free_o,
    output src_e                                    candidate_src_o,
    output parse_result_t                           candidate_o,
    input  logic                                    grant_i
);

  localparam int unsigned CONTEXTS = CONTEXTS_PER_ENGINE;

  // Context signals
  context_status_e                status         [CONTEXTS];
  logic                           eligible       [CONTEXTS];
  resume_t                        resume         [CONTEXTS];
  src_e                           context_src    [CONTEXTS];
  seq_t                           context_seq    [CONTEXTS];
  epoch_t                         context_epoch  [CONTEXTS];
  region_t                        region         [CONTEXTS];
  hdr_offset_t                    received       [CONTEXTS];
  logic                           ended          [CONTEXTS];
  outcome_t                       context_outcome[CONTEXTS];
  phv_t                           context_phv    [CONTEXTS];

  logic            [CONTEXTS-1:0] insert;
  logic            [CONTEXTS-1:0] wait_event;
  logic            [CONTEXTS-1:0] finish_event;
  logic            [CONTEXTS-1:0] release_event;
  logic            [CONTEXTS-1:0] eligible_mask;
  logic            [CONTEXTS-1:0] done_mask;

  // Loop slots
  loop_slot_t slot_s_d, slot_s_q;
  loop_slot_t                        slot_r_q;
  logic                              hit_r_q;
  logic                              match_used_r_q;
  logic           [MATCH_SPAN_W-1:0] match_last_r_q;
  window_t                           window_next;
  logic                              match_used;
  logic           [MATCH_SPAN_W-1:0] match_last;
  parse_action_t                     action;
  step_e                             step;
  outcome_t                          outcome;
  hdr_offset_t                       length;
  hdr_offset_t                       next_base;
  hdr_offset_t                       need;
  logic                              step_continue;
  window_t                           continue_window;
  window_t                           insert_window;
  logic                              insert_valid;
  local_context_t                    insert_index;
  logic                              insert_fire;

  // Extraction and completion
  extract_req_t                      extract_req;
  local_context_t                    span_context;
  phv_write_t                        phv_write;
  complete_t                         complete;
  logic                              done_valid;
  local_context_t                    done_index;

  // Contexts
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_context
    dtx_parse_context u_context (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .context_id_i (context_t'(engine_id_i) * context_t'(CONTEXTS) + context_t'(c)),
        .parse_start_i(parse_start_i),
        .take_i       (take_i),
        .beat_i       (beat_i),
        .insert_i     (insert[c]),
        .wait_i       (wait_event[c]),
        .wait_resume_i(slot_r_q.resume),
        .wait_need_i  (need),
        .finish_i     (finish_event[c]),
        .phv_write_i  (phv_write),
        .complete_i   (complete),
        .release_i    (release_event[c]),
        .status_o     (status[c]),
        .eligible_o   (eligible[c]),
        .resume_o     (resume[c]),
        .src_o        (context_src[c]),
        .seq_o        (context_seq[c]),
        .epoch_o      (context_epoch[c]),
        .region_o     (region[c]),
        .received_o   (received[c]),
        .ended_o      (ended[c]),
        .outcome_o    (context_outcome[c]),
        .phv_o        (context_phv[c])
    );

    assign free_o[c]        = (status[c] == CTX_FREE);
    assign eligible_mask[c] = eligible[c];
    assign done_mask[c]     = (status[c] == CTX_DONE);
  end

  // Pick a ready context for a free loop slot
  dtx_parse_rr_arbiter #(
      .N(CONTEXTS)
  ) u_insert_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (eligible_mask),
      .advance_i    (insert_fire),
      .grant_valid_o(insert_valid),
      .grant_index_o(insert_index)
  );

  // Search the ternary side with fields from the registered window, the low bytes from a copy
  // moved down one byte
  assign window_next = {8'h00, slot_s_q.window[WINDOW_BYTES-1:1]};

  always_comb begin
    search_key_o.state = slot_s_q.resume.state;
    search_key_o.fields = '0;
    match_used = 1'b0;
    match_last = '0;
    for (int f = 0; f < NUM_MATCH_FIELDS; f++) begin
      if (slot_s_q.resume.match[f].enable) begin
        search_key_o.fields[f] = {
          slot_s_q.window[slot_s_q.resume.match[f].offset],
          window_next[slot_s_q.resume.match[f].offset]
        };
        match_used = 1'b1;
        if (MATCH_SPAN_W'(slot_s_q.resume.match[f].offset) + 1'b1 > match_last) begin
          match_last = MATCH_SPAN_W'(slot_s_q.resume.match[f].offset) + 1'b1;
        end
      end
    end
  end

  assign search_epoch_o = slot_s_q.epoch;

  // Read the RAM side of the matching entry
  dtx_parse_action_table u_action_table (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_write_i (cfg_write_i),
      .read_i      (slot_s_q.valid && search_hit_i),
      .read_bank_i (slot_s_q.epoch),
      .read_index_i(search_index_i),
      .action_o    (action)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_r_q       <= '0;
      hit_r_q        <= 1'b0;
      match_used_r_q <= 1'b0;
      match_last_r_q <= '0;
    end else begin
      slot_r_q       <= slot_s_q;
      hit_r_q        <= slot_s_q.valid && search_hit_i;
      match_used_r_q <= match_used;
      match_last_r_q <= match_last;
    end
  end

  // Check the transition and compute the header length
  dtx_parse_transition u_transition (
      .window_i       (slot_r_q.window),
      .base_i         (slot_r_q.resume.base),
      .count_i        (slot_r_q.resume.count),
      .received_i     (slot_r_q.received),
      .ended_i        (slot_r_q.ended),
      .hit_i          (hit_r_q),
      .length_i       (action.length),
      .min_length_i   (action.min_length),
      .end_code_i     (action.end_code),
      .reject_reason_i(action.reject_reason),
      .match_used_i   (match_used_r_q),
      .match_last_i   (match_last_r_q),
      .step_o         (step),
      .outcome_o      (outcome),
      .length_o       (length),
      .next_base_o    (next_base),
      .need_o         (need)
  );

  assign step_continue = slot_r_q.valid && (step == STEP_CONTINUE);

  // Form the next windows from the header regions
  dtx_parse_window #(
      .OUT_BYTES(WINDOW_BYTES)
  ) u_continue_window (
      .region_i(region[slot_r_q.context_id]),
      .base_i  (next_base),
      .window_o(continue_window)
  );

  dtx_parse_window #(
      .OUT_BYTES(WINDOW_BYTES)
  ) u_insert_window (
      .region_i(region[insert_index]),
      .base_i  (resume[insert_index].base),
      .window_o(insert_window)
  );

  // Keep a continuing packet in its slot, else fill the slot from the ready contexts
  assign insert_fire = insert_valid && !step_continue;

  always_comb begin
    slot_s_d = '0;
    if (step_continue) begin
      slot_s_d.valid        = 1'b1;
      slot_s_d.context_id   = slot_r_q.context_id;
      slot_s_d.epoch        = slot_r_q.epoch;
      slot_s_d.resume.state = action.next_state;
      slot_s_d.resume.match = action.next_match;
      slot_s_d.resume.base  = next_base;
      slot_s_d.resume.count = slot_r_q.resume.count + 1'b1;
      slot_s_d.window       = continue_window;
      slot_s_d.received     = received[slot_r_q.context_id];
      slot_s_d.ended        = ended[slot_r_q.context_id];
    end else if (insert_valid) begin
      slot_s_d.valid      = 1'b1;
      slot_s_d.context_id = insert_index;
      slot_s_d.epoch      = context_epoch[insert_index];
      slot_s_d.resume     = resume[insert_index];
      slot_s_d.window     = insert_window;
      slot_s_d.received   = received[insert_index];
      slot_s_d.ended      = ended[insert_index];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_s_q <= '0;
    end else begin
      slot_s_q <= slot_s_d;
    end
  end

  // Tell the contexts what happened
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      insert[c] = insert_fire && (insert_index == local_context_t'(c));
      wait_event[c] = slot_r_q.valid && (step == STEP_WAIT) &&
          (slot_r_q.context_id == local_context_t'(c));
      finish_event[c] = slot_r_q.valid && (step == STEP_FINISH) &&
          (slot_r_q.context_id == local_context_t'(c));
      release_event[c] = grant_i && (done_index == local_context_t'(c));
    end
  end

  // Extract behind the loop
  always_comb begin
    extract_req.valid      = slot_r_q.valid && (step != STEP_WAIT);
    extract_req.context_id = slot_r_q.context_id;
    extract_req.apply      = slot_r_q.valid && (step != STEP_WAIT) && !outcome.fail;
    extract_req.finish     = (step == STEP_FINISH);
    extract_req.outcome    = outcome;
    extract_req.base       = slot_r_q.resume.base;
    extract_req.length     = length;
    extract_req.ops        = action.extract;
  end

  dtx_parse_extract u_extract (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_i         (extract_req),
      .span_context_o(span_context),
      .span_region_i (region[span_context]),
      .phv_write_o   (phv_write),
      .complete_o    (complete)
  );

  // Offer one finished parse to the completion arbiter
  dtx_parse_rr_arbiter #(
      .N(CONTEXTS)
  ) u_done_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (done_mask),
      .advance_i    (grant_i),
      .grant_valid_o(done_valid),
      .grant_index_o(done_index)
  );

  always_comb begin
    candidate_src_o         = context_src[done_index];
    candidate_o.valid       = done_valid;
    candidate_o.seq         = context_seq[done_index];
    candidate_o.epoch       = context_epoch[done_index];
    candidate_o.phv         = context_outcome[done_index].fail ? '0 : context_phv[done_index];
    candidate_o.parse_end   = context_outcome[done_index].parse_end;
    candidate_o.transitions = 8'(context_outcome[done_index].transitions);
    candidate_o.fail        = context_outcome[done_index].fail;
    candidate_o.reason      = context_outcome[done_index].reason;
  end

  logic unused_match_pad;
  assign unused_match_pad = ^action.match_pad;

  // Check the loop
  `DTX_ASSERT(engine_id_constant_a, $stable(engine_id_i))
  `DTX_ASSERT(engine_slots_distinct_a,
              (slot_s_q.valid && slot_r_q.valid) |-> (slot_s_q.context_id != slot_r_q.context_id))
  `DTX_ASSERT(engine_slot_in_loop_a, slot_s_q.valid |-> (status[slot_s_q.context_id] == CTX_LOOP))
  `DTX_ASSERT(engine_count_bound_a,
              slot_s_q.valid |-> (slot_s_q.resume.count < count_t'(MAX_TRANSITIONS)))
  `DTX_ASSERT(engine_base_bound_a,
              slot_s_q.valid |-> (slot_s_q.resume.base <= hdr_offset_t'(HDR_REGION_BYTES)))
  `DTX_ASSERT(engine_grant_valid_a, grant_i |-> done_valid)
  `DTX_ASSERT(engine_candidate_stable_a, (done_valid && !grant_i) |=> done_valid)
  `DTX_ASSERT_KNOWN(engine_step_known_a, slot_r_q.valid)

endmodule
