// Packet parser

`include "dtx_assert.svh"

module dtx_parser
  import dtx_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    output logic          [NUM_SOURCES-1:0] context_ready_o,
    output context_t      [NUM_SOURCES-1:0] context_id_o,
    input  context_take_t [NUM_SOURCES-1:0] context_take_i,
    input  hdr_beat_t     [NUM_SOURCES-1:0] hdr_beat_i,
    input  cfg_write_t                      cfg_write_i,
    input  parse_start_t  [            1:0] parse_start_i,
    output parse_result_t [NUM_SOURCES-1:0] result_o,
    output logic                            init_done_o
);

  localparam int unsigned CONTEXTS = ENGINES * CONTEXTS_PER_ENGINE;

  parse_key_t    [    ENGINES-1:0]                          search_key;
  epoch_t        [    ENGINES-1:0]                          search_epoch;
  logic          [    ENGINES-1:0]                          search_hit;
  logic          [    ENGINES-1:0][      PARSE_INDEX_W-1:0] search_index;
  logic          [    ENGINES-1:0][CONTEXTS_PER_ENGINE-1:0] engine_free;
  src_e          [    ENGINES-1:0]                          candidate_src;
  parse_result_t [    ENGINES-1:0]                          candidate;
  logic          [    ENGINES-1:0]                          grant;
  logic                                                     init_done_q;
  hdr_beat_t     [NUM_SOURCES-1:0]                          beat;

  // Zero the bytes past the end of a short beat, the window reads them past the packet end
  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      beat[s] = hdr_beat_i[s];
      for (int k = 0; k < BEAT_BYTES; k++) begin
        if (BEAT_BYTES_W'(k) >= hdr_beat_i[s].bytes) begin
          beat[s].data[8*k+:8] = 8'h00;
        end
      end
    end
  end

  // Ternary side shared by the engines
  dtx_parse_state_table #(
      .PORTS(ENGINES)
  ) u_state_table (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_write_i   (cfg_write_i),
      .search_key_i  (search_key),
      .search_epoch_i(search_epoch),
      .hit_o         (search_hit),
      .index_o       (search_index)
  );

  // Engines
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    dtx_parse_engine u_engine (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .engine_id_i    (dtx_parser_pkg::engine_id_t'(e)),
        .cfg_write_i    (cfg_write_i),
        .parse_start_i  (parse_start_i),
        .take_i         (context_take_i),
        .beat_i         (beat),
        .search_key_o   (search_key[e]),
        .search_epoch_o (search_epoch[e]),
        .search_hit_i   (search_hit[e]),
        .search_index_i (search_index[e]),
        .free_o         (engine_free[e]),
        .candidate_src_o(candidate_src[e]),
        .candidate_o    (candidate[e]),
        .grant_i        (grant[e])
    );
  end

  // Allocate contexts by engine load
  dtx_parse_alloc #(
      .ENGINES(ENGINES)
  ) u_alloc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .free_i      (CONTEXTS'(engine_free)),
      .take_i      (context_take_i),
      .ready_o     (context_ready_o),
      .context_id_o(context_id_o)
  );

  // Return finished parses
  dtx_parse_complete #(
      .ENGINES(ENGINES)
  ) u_complete (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .candidate_src_i(candidate_src),
      .candidate_i    (candidate),
      .grant_o        (grant),
      .result_o       (result_o)
  );

  // Report init done once out of reset, only the TCAM valid bits need clearing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_check
    `DTX_ASSERT(parser_take_after_init_a, context_take_i[s].valid |-> init_done_q)
    `DTX_ASSERT(parser_beat_source_a, hdr_beat_i[s].valid |-> (hdr_beat_i[s].src == src_e'(s)))
    `DTX_ASSERT(parser_result_known_a,
                result_o[s].valid |-> !$isunknown({result_o[s].seq, result_o[s].fail}))
  end

endmodule
