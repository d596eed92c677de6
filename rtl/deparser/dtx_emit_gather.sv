// Emit gather

`include "dtx_assert.svh"

module dtx_emit_gather
  import dtx_pkg::*;
#(
    parameter int unsigned LANES = 4,
    parameter int unsigned WIDTH_W = 3,
    parameter int unsigned OFFSET_W = 9
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          enable_i,
    input  phv_data_t                                     phv_data_i,
    input  logic       [NUM_CSUM_UNITS-1:0]               patch_i,
    input  container_t [NUM_CSUM_UNITS-1:0]               patch_field_i,
    input  logic       [NUM_CSUM_UNITS-1:0][        15:0] patch_value_i,
    input  container_t [    EMIT_SLOTS-1:0]               container_i,
    input  logic       [    EMIT_SLOTS-1:0][ WIDTH_W-1:0] width_i,
    input  logic       [    EMIT_SLOTS-1:0][OFFSET_W-1:0] offset_i,
    output logic       [    EMIT_SLOTS-1:0][   LANES-1:0] lane_valid_o,
    output logic       [    EMIT_SLOTS-1:0][ 8*LANES-1:0] data_o,
    output logic       [    EMIT_SLOTS-1:0][OFFSET_W-1:0] shift_o
);

  localparam int unsigned WORD_W = 8 * LANES;
  localparam int unsigned NUM_WORDS = 2 ** CONTAINER_W;

  phv_data_t patched;
  logic [NUM_WORDS-1:0][WORD_W-1:0] word;
  logic [EMIT_SLOTS-1:0][LANES-1:0] lane_valid_d;
  logic [EMIT_SLOTS-1:0][WORD_W-1:0] data_d;
  logic [EMIT_SLOTS-1:0][OFFSET_W-1:0] shift_d;
  logic [EMIT_SLOTS-1:0][LANES-1:0] lane_valid_q;
  logic [EMIT_SLOTS-1:0][WORD_W-1:0] data_q;
  logic [EMIT_SLOTS-1:0][OFFSET_W-1:0] shift_q;

  // Write the checksum results, the lowest unit winning on a shared field
  always_comb begin
    patched = phv_data_i;
    for (int k = 0; k < NUM_C16; k++) begin
      for (int u = NUM_CSUM_UNITS - 1; u >= 0; u--) begin
        if (patch_i[u] && (patch_field_i[u] == container_t'(C16_BASE + k))) begin
          patched.c16[k] = patch_value_i[u];
        end
      end
    end
  end

  // Align every container to the first lane
  always_comb begin
    word = '0;
    for (int c = 0; c < NUM_C8; c++) begin
      word[c] = {patched.c8[c], {(WORD_W - 8) {1'b0}}};
    end
    for (int c = 0; c < NUM_C16; c++) begin
      word[C16_BASE+c] = {patched.c16[c], {(WORD_W - 16) {1'b0}}};
    end
    for (int c = 0; c < NUM_C32; c++) begin
      word[C32_BASE+c] = patched.c32[c];
    end
  end

  // Select each listed container and its distance to the packed position
  always_comb begin
    for (int i = 0; i < EMIT_SLOTS; i++) begin
      data_d[i]  = word[container_i[i]];
      shift_d[i] = OFFSET_W'(LANES * i) - offset_i[i];
      for (int l = 0; l < LANES; l++) begin
        lane_valid_d[i][l] = enable_i && (WIDTH_W'(l) < width_i[i]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
    end else begin
      lane_valid_q <= lane_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q  <= data_d;
    shift_q <= shift_d;
  end

  assign lane_valid_o = lane_valid_q;
  assign data_o = data_q;
  assign shift_o = shift_q;

  `DTX_ASSERT_KNOWN(GatherLaneValidKnown, lane_valid_o)
  `DTX_ASSERT(GatherWordFits, WORD_W == 32)

endmodule
