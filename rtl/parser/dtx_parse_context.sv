// Parser context

`include "dtx_assert.svh"

module dtx_parse_context
  import dtx_pkg::*;
  import dtx_parser_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  context_t                          context_id_i,
    input  parse_start_t    [            1:0] parse_start_i,
    input  context_take_t   [NUM_SOURCES-1:0] take_i,
    input  hdr_beat_t       [NUM_SOURCES-1:0] beat_i,
    input  logic                              insert_i,
    input  logic                              wait_i,
    input  resume_t                           wait_resume_i,
    input  hdr_offset_t                       wait_need_i,
    input  logic                              finish_i,
    input  phv_write_t                        phv_write_i,
    input  complete_t                         complete_i,
    input  logic                              release_i,
    output context_status_e                   status_o,
    output logic                              eligible_o,
    output resume_t                           resume_o,
    output src_e                              src_o,
    output seq_t                              seq_o,
    output epoch_t                            epoch_o,
    output region_t                           region_o,
    output hdr_offset_t                       received_o,
    output logic                              ended_o,
    output outcome_t                          outcome_o,
    output phv_t                              phv_o
);

  localparam int unsigned BEAT_INDEX_W = $clog2(HDR_REGION_BEATS);

  context_status_e status_d, status_q;
  src_e           src_q;
  seq_t           seq_q;
  epoch_t         epoch_q;
  resume_t        resume_q;
  hdr_offset_t    need_q;
  hdr_offset_t    received_q;
  logic           ended_q;
  outcome_t       outcome_q;
  region_t        region_q;
  phv_data_t      phv_data_q;
  phv_valid_t     phv_valid_q;

  logic           take;
  src_e           take_src;
  seq_t           take_seq;
  epoch_t         take_epoch;
  logic           owned;
  src_e           owner_src;
  seq_t           owner_seq;
  hdr_beat_t      beat;
  logic           beat_accept;
  logic           local_write;
  local_context_t local_id;
  logic           local_complete;

  // Number the context within its engine from the low bits of its own number
  if (CONTEXTS_PER_ENGINE != (1 << LOCAL_CONTEXT_W)) begin : g_local_id_check
    $error("CONTEXTS_PER_ENGINE must be a power of two");
  end

  assign local_id = context_id_i[LOCAL_CONTEXT_W-1:0];
  assign local_complete = complete_i.valid && (complete_i.context_id == local_id);

  // Find a take aimed at this context
  always_comb begin
    take       = 1'b0;
    take_src   = SRC_CH0;
    take_seq   = '0;
    take_epoch = 1'b0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (take_i[s].valid && (take_i[s].context_id == context_id_i)) begin
        take       = 1'b1;
        take_src   = src_e'(s);
        take_seq   = take_i[s].seq;
        take_epoch = take_i[s].epoch;
      end
    end
  end

  // Accept only beats of the owning packet, which may be taken in this cycle
  assign owned = take || (status_q != CTX_FREE);
  assign owner_src = take ? take_src : src_q;
  assign owner_seq = take ? take_seq : seq_q;
  assign beat = beat_i[owner_src];
  assign beat_accept = owned && beat.valid && (beat.context_id == context_id_i) &&
      (beat.src == owner_src) && (beat.seq == owner_seq);

  // Store header beats, and clear the region at take so that bytes not yet received read zero
  always_ff @(posedge clk_i) begin
    for (int row = 0; row < HDR_REGION_BEATS; row++) begin
      if (beat_accept && (beat.beat == BEAT_INDEX_W'(row))) begin
        region_q[BEAT_BYTES*row+:BEAT_BYTES] <= beat.data;
      end else if (take) begin
        region_q[BEAT_BYTES*row+:BEAT_BYTES] <= '0;
      end
    end
  end

  // Track owner and arrival
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_q      <= SRC_CH0;
      seq_q      <= '0;
      epoch_q    <= 1'b0;
      received_q <= '0;
      ended_q    <= 1'b0;
    end else begin
      if (take) begin
        src_q      <= take_src;
        seq_q      <= take_seq;
        epoch_q    <= take_epoch;
        received_q <= '0;
        ended_q    <= 1'b0;
      end
      if (beat_accept) begin
        received_q <= hdr_offset_t'(BEAT_BYTES * beat.beat) + hdr_offset_t'(beat.bytes);
        ended_q    <= beat.last;
      end
    end
  end

  // Advance the life cycle
  always_comb begin
    status_d = status_q;
    unique case (status_q)
      CTX_FREE:  if (take) status_d = CTX_READY;
      CTX_READY: if (insert_i) status_d = CTX_LOOP;
      CTX_LOOP: begin
        if (wait_i) begin
          status_d = CTX_READY;
        end else if (finish_i) begin
          status_d = CTX_DRAIN;
        end
      end
      CTX_DRAIN: if (local_complete) status_d = CTX_DONE;
      CTX_DONE:  if (release_i) status_d = CTX_FREE;
      default:   status_d = CTX_FREE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q  <= CTX_FREE;
      resume_q  <= '0;
      need_q    <= '0;
      outcome_q <= '0;
    end else begin
      status_q <= status_d;
      if (take) begin
        resume_q.state <= parse_start_i[take_epoch].state;
        resume_q.match <= parse_start_i[take_epoch].match;
        resume_q.base  <= '0;
        resume_q.count <= '0;
        need_q         <= '0;
      end else if (wait_i) begin
        resume_q <= wait_resume_i;
        need_q   <= wait_need_i;
      end
      if (local_complete) begin
        outcome_q <= complete_i.outcome;
      end
    end
  end

  // Build the header vector, cleared when the context is taken
  assign local_write = phv_write_i.valid && (phv_write_i.context_id == local_id);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phv_valid_q <= '0;
    end else if (take) begin
      phv_valid_q <= '0;
    end else if (local_write) begin
      phv_valid_q <= phv_valid_q | phv_write_i.enable;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      phv_data_q <= '0;
    end else if (local_write) begin
      for (int c = 0; c < NUM_C8; c++) begin
        if (phv_write_i.enable[c]) begin
          phv_data_q.c8[c] <= phv_write_i.data.c8[c];
        end
      end
      for (int c = 0; c < NUM_C16; c++) begin
        if (phv_write_i.enable[C16_BASE+c]) begin
          phv_data_q.c16[c] <= phv_write_i.data.c16[c];
        end
      end
      for (int c = 0; c < NUM_C32; c++) begin
        if (phv_write_i.enable[C32_BASE+c]) begin
          phv_data_q.c32[c] <= phv_write_i.data.c32[c];
        end
      end
    end
  end

  // Drive outputs
  assign status_o   = status_q;
  assign eligible_o = (status_q == CTX_READY) && (ended_q || (received_q >= need_q));
  assign resume_o   = resume_q;
  assign src_o      = src_q;
  assign seq_o      = seq_q;
  assign epoch_o    = epoch_q;
  assign region_o   = region_q;
  assign received_o = received_q;
  assign ended_o    = ended_q;
  assign outcome_o  = outcome_q;
  assign phv_o      = '{data: phv_data_q, valid: phv_valid_q};

  // Check the life cycle and beat order
  `DTX_ASSERT(context_id_constant_a, $stable(context_id_i))
  `DTX_ASSERT(context_take_free_a, take |-> (status_q == CTX_FREE))
  `DTX_ASSERT(
      context_take_once_a, $countones
      ({take_i[2].valid && (take_i[2].context_id == context_id_i), take_i[1].valid && (take_i[1].context_id == context_id_i), take_i[0].valid && (take_i[0].context_id == context_id_i)}
          ) <= 1)
  `DTX_ASSERT(context_insert_ready_a, insert_i |-> eligible_o)
  `DTX_ASSERT(context_loop_events_a, (wait_i || finish_i) |-> (status_q == CTX_LOOP))
  `DTX_ASSERT(context_wait_finish_a, !(wait_i && finish_i))
  `DTX_ASSERT(context_write_owned_a, local_write |-> (status_q inside {CTX_LOOP, CTX_DRAIN}))
  `DTX_ASSERT(context_complete_drain_a, local_complete |-> (status_q == CTX_DRAIN))
  `DTX_ASSERT(context_release_done_a, release_i |-> (status_q == CTX_DONE))
  `DTX_ASSERT(
      context_beat_order_a,
      beat_accept |-> ((take ? hdr_offset_t'(0) : received_q) == hdr_offset_t'(BEAT_BYTES * beat.beat)) && !(ended_q && !take))
  `DTX_ASSERT(
      context_beat_bytes_a,
      beat_accept |-> ((beat.bytes != '0) && (beat.bytes <= BEAT_BYTES_W'(BEAT_BYTES)) && (beat.last || (beat.bytes == BEAT_BYTES_W'(BEAT_BYTES)))))
  `DTX_ASSERT_KNOWN(context_status_known_a, status_q)

endmodule
