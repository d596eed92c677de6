// Emit compaction network

`include "dtx_assert.svh"

module dtx_emit_compact
  import dtx_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = EMIT_SLOTS,
    parameter int unsigned LANES = 4,
    parameter int unsigned SHIFT_W = 9,
    parameter int unsigned OUT_BYTES = HDR_MAX_BYTES
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic [NUM_SLOTS-1:0][  LANES-1:0] lane_valid_i,
    input  logic [NUM_SLOTS-1:0][8*LANES-1:0] data_i,
    input  logic [NUM_SLOTS-1:0][SHIFT_W-1:0] shift_i,
    output logic [OUT_BYTES-1:0][        7:0] bytes_o
);

  localparam int unsigned GRID_BYTES = NUM_SLOTS * LANES;
  localparam int unsigned CUT_A = SHIFT_W / 3;
  localparam int unsigned CUT_B = 2 * SHIFT_W / 3;

  logic [GRID_BYTES-1:0] valid_a_in;
  logic [GRID_BYTES-1:0][7:0] data_a_in;
  logic [GRID_BYTES-1:0][SHIFT_W-1:0] shift_a_in;
  logic [GRID_BYTES-1:0] valid_a_d;
  logic [GRID_BYTES-1:0][7:0] data_a_d;
  logic [GRID_BYTES-1:0][SHIFT_W-1:0] shift_a_d;
  logic [GRID_BYTES-1:0] valid_a_q;
  logic [GRID_BYTES-1:0][7:0] data_a_q;
  logic [GRID_BYTES-1:0][SHIFT_W-1:CUT_A] shift_a_q;

  logic [GRID_BYTES-1:0][SHIFT_W-1:0] shift_b_in;
  logic [GRID_BYTES-1:0] valid_b_d;
  logic [GRID_BYTES-1:0][7:0] data_b_d;
  logic [GRID_BYTES-1:0][SHIFT_W-1:0] shift_b_d;
  logic [GRID_BYTES-1:0] valid_b_q;
  logic [GRID_BYTES-1:0][7:0] data_b_q;
  logic [GRID_BYTES-1:0][SHIFT_W-1:CUT_B] shift_b_q;

  logic [GRID_BYTES-1:0][SHIFT_W-1:0] shift_c_in;
  logic [GRID_BYTES-1:0] valid_c_d;
  logic [GRID_BYTES-1:0][7:0] data_c_d;
  logic [GRID_BYTES-1:0][SHIFT_W-1:0] shift_c_d;
  logic [OUT_BYTES-1:0][7:0] bytes_q;

  // Spread each slot over its lanes, first byte in lane 0
  always_comb begin
    for (int unsigned i = 0; i < NUM_SLOTS; i++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        valid_a_in[LANES*i+l] = lane_valid_i[i][l];
        data_a_in[LANES*i+l]  = data_i[i][8*(LANES-1-l)+:8];
        shift_a_in[LANES*i+l] = shift_i[i];
      end
    end
  end

  // Run the low steps
  dtx_emit_shift #(
      .GRID_BYTES(GRID_BYTES),
      .SHIFT_W   (SHIFT_W),
      .FIRST_STEP(0),
      .LAST_STEP (CUT_A - 1)
  ) u_shift_low (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_a_in),
      .data_i (data_a_in),
      .shift_i(shift_a_in),
      .valid_o(valid_a_d),
      .data_o (data_a_d),
      .shift_o(shift_a_d)
  );

  // Run the middle steps from the registered grid
  always_comb begin
    for (int unsigned p = 0; p < GRID_BYTES; p++) begin
      shift_b_in[p] = {shift_a_q[p], {CUT_A{1'b0}}};
    end
  end

  dtx_emit_shift #(
      .GRID_BYTES(GRID_BYTES),
      .SHIFT_W   (SHIFT_W),
      .FIRST_STEP(CUT_A),
      .LAST_STEP (CUT_B - 1)
  ) u_shift_middle (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_a_q),
      .data_i (data_a_q),
      .shift_i(shift_b_in),
      .valid_o(valid_b_d),
      .data_o (data_b_d),
      .shift_o(shift_b_d)
  );

  // Run the high steps
  always_comb begin
    for (int unsigned p = 0; p < GRID_BYTES; p++) begin
      shift_c_in[p] = {shift_b_q[p], {CUT_B{1'b0}}};
    end
  end

  dtx_emit_shift #(
      .GRID_BYTES(GRID_BYTES),
      .SHIFT_W   (SHIFT_W),
      .FIRST_STEP(CUT_B),
      .LAST_STEP (SHIFT_W - 1)
  ) u_shift_high (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_b_q),
      .data_i (data_b_q),
      .shift_i(shift_c_in),
      .valid_o(valid_c_d),
      .data_o (data_c_d),
      .shift_o(shift_c_d)
  );

  // Register the grid between groups of steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_a_q <= '0;
      valid_b_q <= '0;
    end else begin
      valid_a_q <= valid_a_d;
      valid_b_q <= valid_b_d;
    end
  end

  always_ff @(posedge clk_i) begin
    data_a_q <= data_a_d;
    data_b_q <= data_b_d;
    for (int unsigned p = 0; p < GRID_BYTES; p++) begin
      shift_a_q[p] <= shift_a_d[p][SHIFT_W-1:CUT_A];
      shift_b_q[p] <= shift_b_d[p][SHIFT_W-1:CUT_B];
    end
  end

  // Clear every output position that holds no byte
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bytes_q <= '0;
    end else begin
      for (int unsigned p = 0; p < OUT_BYTES; p++) begin
        bytes_q[p] <= valid_c_d[p] ? data_c_d[p] : 8'h00;
      end
    end
  end

  assign bytes_o = bytes_q;

  // Low distance bits are spent, and positions past the header limit hold nothing emitted
  logic unused_tail;
  always_comb begin
    unused_tail = 1'b0;
    for (int unsigned p = 0; p < GRID_BYTES; p++) begin
      unused_tail = unused_tail ^ (^shift_c_d[p]) ^ (^shift_a_d[p][CUT_A-1:0]) ^
          (^shift_b_d[p][CUT_B-1:0]);
      if (p >= OUT_BYTES) begin
        unused_tail = unused_tail ^ valid_c_d[p] ^ (^data_c_d[p]);
      end
    end
  end

  `DTX_ASSERT(CompactCuts, (CUT_A > 0) && (CUT_B > CUT_A) && (SHIFT_W > CUT_B))

endmodule
