// Emit width prefix sums

`include "dtx_assert.svh"

module dtx_emit_prefix
  import dtx_pkg::*;
#(
    parameter int unsigned NUM_ITEMS = EMIT_SLOTS,
    parameter int unsigned WIDTH_W = 3,
    parameter int unsigned SUM_W = 9
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic [NUM_ITEMS-1:0][WIDTH_W-1:0] width_i,
    output logic [NUM_ITEMS-1:0][WIDTH_W-1:0] width_o,
    output logic [NUM_ITEMS-1:0][  SUM_W-1:0] offset_o,
    output logic [    SUM_W-1:0]              total_o
);

  localparam int unsigned LEVELS = $clog2(NUM_ITEMS);
  localparam int unsigned FIRST_LEVELS = (LEVELS + 1) / 2;

  // Inclusive sums after each Kogge-Stone level; the register sits after FIRST_LEVELS
  logic [LEVELS:0][NUM_ITEMS-1:0][SUM_W-1:0] level_in;
  logic [LEVELS-1:0][NUM_ITEMS-1:0][SUM_W-1:0] level_out;
  logic [NUM_ITEMS-1:0][SUM_W-1:0] middle_q;
  logic [NUM_ITEMS-1:0][SUM_W-1:0] inclusive_q;
  logic [NUM_ITEMS-1:0][WIDTH_W-1:0] width_middle_q;
  logic [NUM_ITEMS-1:0][WIDTH_W-1:0] width_q;

  for (genvar i = 0; i < NUM_ITEMS; i++) begin : g_width
    assign level_in[0][i] = SUM_W'(width_i[i]);
  end

  for (genvar k = 0; k < LEVELS; k++) begin : g_level
    for (genvar i = 0; i < NUM_ITEMS; i++) begin : g_item
      if (i >= (1 << k)) begin : g_add
        assign level_out[k][i] = level_in[k][i] + level_in[k][i-(1<<k)];
      end else begin : g_pass
        assign level_out[k][i] = level_in[k][i];
      end
    end
    if (k + 1 == FIRST_LEVELS) begin : g_cut
      assign level_in[k+1] = middle_q;
    end else begin : g_chain
      assign level_in[k+1] = level_out[k];
    end
  end

  always_ff @(posedge clk_i) begin
    middle_q <= level_out[FIRST_LEVELS-1];
    inclusive_q <= level_out[LEVELS-1];
    width_middle_q <= width_i;
    width_q <= width_middle_q;
  end

  // Shift the inclusive sums by one item
  for (genvar i = 0; i < NUM_ITEMS; i++) begin : g_offset
    if (i == 0) begin : g_first
      assign offset_o[i] = '0;
    end else begin : g_rest
      assign offset_o[i] = inclusive_q[i-1];
    end
  end

  assign total_o = inclusive_q[NUM_ITEMS-1];
  assign width_o = width_q;

  // Last level input only feeds the final sum
  logic unused_level;
  assign unused_level = ^level_in[LEVELS];

  `DTX_ASSERT(PrefixSumWide, SUM_W >= $clog2(NUM_ITEMS * 4 + 1))

endmodule
