// TCAM storage wrapper

`include "dtx_assert.svh"

module dtx_tcam #(
    parameter int unsigned KEY_W = 72,
    parameter int unsigned DEPTH = 256,
    parameter int unsigned PORTS = 1,
    localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Entry write
    input  logic                        write_i,
    input  logic [         INDEX_W-1:0] write_index_i,
    input  logic                        write_valid_i,
    input  logic [           KEY_W-1:0] write_value_i,
    input  logic [           KEY_W-1:0] write_care_i,
    // Search ports, match vector in the same cycle
    input  logic [PORTS-1:0][KEY_W-1:0] search_key_i,
    output logic [PORTS-1:0][DEPTH-1:0] match_o
);

  logic [DEPTH-1:0] valid_q;
  logic [KEY_W-1:0] value_q[DEPTH];
  logic [KEY_W-1:0] care_q[DEPTH];

  // Clear valid bits at reset, store entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (write_i) begin
      valid_q[write_index_i] <= write_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      value_q[write_index_i] <= write_value_i & write_care_i;
      care_q[write_index_i]  <= write_care_i;
    end
  end

  // Compare every entry on every port
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        match_o[port][entry] = valid_q[entry] &&
            ((search_key_i[port] & care_q[entry]) == value_q[entry]);
      end
    end
  end

  `DTX_ASSERT_KNOWN(tcam_write_known_a, write_i)

endmodule
