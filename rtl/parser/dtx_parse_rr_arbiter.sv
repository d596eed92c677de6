// Round-robin arbiter

`include "dtx_assert.svh"

module dtx_parse_rr_arbiter #(
    parameter  int unsigned N       = 4,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [      N-1:0] request_i,
    input  logic               advance_i,
    output logic               grant_valid_o,
    output logic [INDEX_W-1:0] grant_index_o
);

  logic [INDEX_W-1:0] pointer_q;
  logic [      N-1:0] upper_request;

  // Prefer requests at or above the pointer, then wrap
  always_comb begin
    for (int i = 0; i < N; i++) begin
      upper_request[i] = request_i[i] && (INDEX_W'(i) >= pointer_q);
    end
  end

  always_comb begin
    grant_valid_o = |request_i;
    grant_index_o = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (request_i[i]) begin
        grant_index_o = INDEX_W'(i);
      end
    end
    if (|upper_request) begin
      for (int i = N - 1; i >= 0; i--) begin
        if (upper_request[i]) begin
          grant_index_o = INDEX_W'(i);
        end
      end
    end
  end

  // Move past the granted requester
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else if (advance_i && grant_valid_o) begin
      pointer_q <= (grant_index_o == INDEX_W'(N - 1)) ? '0 : grant_index_o + 1'b1;
    end
  end

  `DTX_ASSERT(rr_grant_requested_a, grant_valid_o |-> request_i[grant_index_o])
  if ((N & (N - 1)) != 0) begin : g_range_check
    `DTX_ASSERT(rr_pointer_range_a, pointer_q < INDEX_W'(N))
  end

endmodule
