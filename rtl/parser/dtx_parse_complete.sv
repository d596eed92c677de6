// Completion arbiter

`include "dtx_assert.svh"

module dtx_parse_complete
  import dtx_pkg::*;
#(
    parameter  int unsigned ENGINES  = NUM_ENGINES,
    localparam int unsigned ENGINE_W = (ENGINES > 1) ? $clog2(ENGINES) : 1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  src_e          [    ENGINES-1:0] candidate_src_i,
    input  parse_result_t [    ENGINES-1:0] candidate_i,
    output logic          [    ENGINES-1:0] grant_o,
    output parse_result_t [NUM_SOURCES-1:0] result_o
);

  logic          [NUM_SOURCES-1:0][ ENGINES-1:0] request;
  logic          [NUM_SOURCES-1:0]               source_valid;
  logic          [NUM_SOURCES-1:0][ENGINE_W-1:0] source_engine;
  parse_result_t [NUM_SOURCES-1:0]               result_d;
  parse_result_t [NUM_SOURCES-1:0]               result_q;

  // Serve at most one engine per source and cycle
  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    for (genvar e = 0; e < ENGINES; e++) begin : g_request
      assign request[s][e] = candidate_i[e].valid && (candidate_src_i[e] == src_e'(s));
    end

    dtx_parse_rr_arbiter #(
        .N(ENGINES)
    ) u_arbiter (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .request_i    (request[s]),
        .advance_i    (1'b1),
        .grant_valid_o(source_valid[s]),
        .grant_index_o(source_engine[s])
    );

    always_comb begin
      result_d[s]       = candidate_i[source_engine[s]];
      result_d[s].valid = source_valid[s];
    end
  end

  always_comb begin
    grant_o = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (source_valid[s]) begin
        grant_o[source_engine[s]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else begin
      result_q <= result_d;
    end
  end

  assign result_o = result_q;

  for (genvar e = 0; e < ENGINES; e++) begin : g_check
    `DTX_ASSERT(complete_one_source_a, $countones({request[2][e], request[1][e], request[0][e]}
                ) <= 1)
    `DTX_ASSERT(complete_grant_valid_a, grant_o[e] |-> candidate_i[e].valid)
  end

endmodule
