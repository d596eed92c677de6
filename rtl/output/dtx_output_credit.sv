// Header row credits of one source

`include "dtx_assert.svh"

module dtx_output_credit
  import dtx_pkg::*;
#(
    parameter  int unsigned CAPACITY = 256,
    localparam int unsigned COUNT_W  = $clog2(CAPACITY + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  admit_i,
    input logic                  result_i,
    input logic [HDR_ROWS_W-1:0] result_rows_i,
    input logic                  return_i,
    input logic [HDR_ROWS_W-1:0] return_rows_i,
    input logic [  HDR_ROWS_W:0] sent_rows_i,

    output logic               ready_o,
    output logic [COUNT_W-1:0] free_o
);

  localparam int unsigned SUM_W = COUNT_W + 2;

  logic [COUNT_W-1:0] free_q;
  logic [HDR_ROWS_W-1:0] shrink_q;
  logic [HDR_ROWS_W-1:0] return_q;
  logic [HDR_ROWS_W:0] sent_q;
  logic signed [SUM_W-1:0] free_next;

  // Register the returns, which only delays credit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shrink_q <= '0;
      return_q <= '0;
      sent_q   <= '0;
    end else begin
      shrink_q <= result_i ? HDR_ROWS_W'(HDR_ROWS) - result_rows_i : '0;
      return_q <= return_i ? return_rows_i : '0;
      sent_q   <= sent_rows_i;
    end
  end

  // Reserve at admission and take rows back
  always_comb begin
    free_next = SUM_W'(free_q) + SUM_W'(shrink_q) + SUM_W'(return_q) + SUM_W'(sent_q);
    if (admit_i) begin
      free_next = free_next - SUM_W'(HDR_ROWS);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= COUNT_W'(CAPACITY);
    end else begin
      free_q <= COUNT_W'(free_next);
    end
  end

  assign ready_o = (free_q >= COUNT_W'(HDR_ROWS));
  assign free_o  = free_q;

  `DTX_ASSERT(admit_needs_credit_a, admit_i |-> ready_o)
  `DTX_ASSERT(credit_never_negative_a, free_next >= 0)
  `DTX_ASSERT(credit_within_capacity_a, free_next <= SUM_W'(CAPACITY))
  `DTX_ASSERT(shrink_within_reservation_a, result_i |-> (result_rows_i <= HDR_ROWS_W'(HDR_ROWS)))
  `DTX_ASSERT(return_within_reservation_a, return_i |-> (return_rows_i <= HDR_ROWS_W'(HDR_ROWS)))

endmodule
