// RAM queue with a prefetched head

`include "dtx_assert.svh"

module dtx_output_queue #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 512,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             push_i,
    input logic [WIDTH-1:0] data_i,

    output logic             valid_o,
    output logic [WIDTH-1:0] data_o,
    input  logic             pop_i,

    output logic full_o
);

  localparam int unsigned AHEAD = 3;
  localparam int unsigned AHEAD_COUNT_W = $clog2(AHEAD + 1);

  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] stored_q;
  logic [COUNT_W-1:0] total_q;
  logic read;
  logic read_pending_q;
  logic [WIDTH-1:0] read_data;
  logic ahead_empty;
  logic [AHEAD_COUNT_W-1:0] ahead_count;
  logic ahead_full;

  dtx_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .write_i(push_i),
      .waddr_i(write_ptr_q),
      .wdata_i(data_i),
      .read_i (read),
      .raddr_i(read_ptr_q),
      .rdata_o(read_data)
  );

  // Read ahead while the head buffer has room
  assign read = (stored_q != '0) && (32'(ahead_count) + 32'(read_pending_q) < AHEAD);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q    <= '0;
      read_ptr_q     <= '0;
      stored_q       <= '0;
      total_q        <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (push_i) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      stored_q       <= stored_q + COUNT_W'(push_i) - COUNT_W'(read);
      total_q        <= total_q + COUNT_W'(push_i) - COUNT_W'(pop_i);
      read_pending_q <= read;
    end
  end

  dtx_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(AHEAD)
  ) u_ahead (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (read_pending_q),
      .data_i (read_data),
      .pop_i  (pop_i),
      .data_o (data_o),
      .empty_o(ahead_empty),
      .full_o (ahead_full),
      .count_o(ahead_count)
  );

  assign valid_o = !ahead_empty;
  assign full_o  = (total_q == COUNT_W'(DEPTH));

  `DTX_ASSERT(ahead_no_overflow_a, read_pending_q |-> (!ahead_full || pop_i))
  `DTX_ASSERT(queue_no_overflow_a, push_i |-> !full_o)
  `DTX_ASSERT(queue_no_underflow_a, pop_i |-> valid_o)

endmodule
