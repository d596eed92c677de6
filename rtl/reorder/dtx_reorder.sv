// Reorder queues of all sources

`include "dtx_assert.svh"

module dtx_reorder
  import dtx_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic          [NUM_SOURCES-1:0] admit_i,
    input  pkt_tail_t     [NUM_SOURCES-1:0] tail_i,
    input  parse_result_t [NUM_SOURCES-1:0] result_i,
    input  logic          [NUM_REASONS-1:0] punt_mask_i,
    output logic          [NUM_SOURCES-1:0] ready_o,
    output logic          [NUM_SOURCES-1:0] head_valid_o,
    output slot_t         [NUM_SOURCES-1:0] head_o,
    input  logic          [NUM_SOURCES-1:0] head_pop_i
);

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_queue
    dtx_reorder_queue #(
        .SRC(src_e'(s))
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .admit_i     (admit_i[s]),
        .tail_i      (tail_i[s]),
        .result_i    (result_i[s]),
        .punt_mask_i (punt_mask_i),
        .ready_o     (ready_o[s]),
        .head_valid_o(head_valid_o[s]),
        .head_o      (head_o[s]),
        .head_pop_i  (head_pop_i[s])
    );
  end

  `DTX_ASSERT_KNOWN(pop_known_a, head_pop_i)

endmodule
