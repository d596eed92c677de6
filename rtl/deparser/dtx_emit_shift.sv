// Emit compaction steps

`include "dtx_assert.svh"

module dtx_emit_shift #(
    parameter int unsigned GRID_BYTES = 448,
    parameter int unsigned SHIFT_W = 9,
    parameter int unsigned FIRST_STEP = 0,
    parameter int unsigned LAST_STEP = 2
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic [GRID_BYTES-1:0]              valid_i,
    input  logic [GRID_BYTES-1:0][        7:0] data_i,
    input  logic [GRID_BYTES-1:0][SHIFT_W-1:0] shift_i,
    output logic [GRID_BYTES-1:0]              valid_o,
    output logic [GRID_BYTES-1:0][        7:0] data_o,
    output logic [GRID_BYTES-1:0][SHIFT_W-1:0] shift_o
);

  logic [GRID_BYTES-1:0] valid;
  logic [GRID_BYTES-1:0][7:0] data;
  logic [GRID_BYTES-1:0][SHIFT_W-1:0] shift;
  logic [GRID_BYTES-1:0] valid_next;
  logic [GRID_BYTES-1:0][7:0] data_next;
  logic [GRID_BYTES-1:0][SHIFT_W-1:0] shift_next;
  logic collision;

  // Move each byte down by 2^k where bit k of its distance is set. Going from the lowest
  // bit up keeps bytes in order, so no two bytes meet in a step.
  always_comb begin
    valid = valid_i;
    data = data_i;
    shift = shift_i;
    valid_next = '0;
    data_next = '0;
    shift_next = '0;
    collision = 1'b0;
    for (int unsigned k = FIRST_STEP; k <= LAST_STEP; k++) begin
      for (int unsigned p = 0; p < GRID_BYTES; p++) begin
        valid_next[p] = valid[p] && !shift[p][k];
        data_next[p]  = data[p];
        shift_next[p] = shift[p];
        if (p + (1 << k) < GRID_BYTES) begin
          if (valid[p+(1<<k)] && shift[p+(1<<k)][k]) begin
            collision     = collision || valid_next[p];
            valid_next[p] = 1'b1;
            data_next[p]  = data[p+(1<<k)];
            shift_next[p] = shift[p+(1<<k)];
          end
        end
      end
      valid = valid_next;
      data  = data_next;
      shift = shift_next;
    end
  end

  assign valid_o = valid;
  assign data_o  = data;
  assign shift_o = shift;

  `DTX_ASSERT(ShiftNoCollision, !collision)
  `DTX_ASSERT(ShiftStepsInRange, (FIRST_STEP <= LAST_STEP) && (LAST_STEP < SHIFT_W))

endmodule
