// Flip-flop FIFO with first-word fall-through

`include "dtx_assert.svh"

module dtx_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_i,
    input  logic [  WIDTH-1:0] data_i,
    input  logic               pop_i,
    output logic [  WIDTH-1:0] data_o,
    output logic               empty_o,
    output logic               full_o,
    output logic [COUNT_W-1:0] count_o
);

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;

  assign empty_o = (count_q == '0);
  assign full_o = (count_q == COUNT_W'(DEPTH));
  assign count_o = count_q;
  assign data_o = mem_q[read_ptr_q];

  // Store on push
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[write_ptr_q] <= data_i;
    end
  end

  // Advance pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= (write_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop_i) begin
        read_ptr_q <= (read_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(push_i) - COUNT_W'(pop_i);
    end
  end

  `DTX_ASSERT(fifo_no_overflow_a, push_i |-> (!full_o || pop_i))
  `DTX_ASSERT(fifo_no_underflow_a, pop_i |-> !empty_o)

endmodule
