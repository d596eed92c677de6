// Payload fetch of one source

`include "dtx_assert.svh"

module dtx_output_fetch
  import dtx_pkg::*;
  import dtx_output_pkg::*;
#(
    parameter int unsigned BUFFER_ROWS = CH_BUFFER_ROWS,
    parameter bit STORE_FORWARD = 1'b0,
    localparam int unsigned ROW_W = $clog2(BUFFER_ROWS),
    localparam int unsigned USED_W = BUFFER_ROW_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Packets in order
    input  logic  desc_valid_i,
    input  desc_t desc_i,
    output logic  desc_pop_o,

    // Plans and payload words for the rejoin step
    output logic                    plan_valid_o,
    output desc_t                   plan_o,
    input  logic                    plan_pop_i,
    output logic                    word_valid_o,
    output logic  [AXIS_DATA_W-1:0] word_o,
    input  logic                    word_pop_i,

    // Packet buffer
    output logic                          buf_read_o,
    output buffer_row_t                   buf_read_row_o,
    input  logic        [AXIS_DATA_W-1:0] buf_read_data_i,
    output logic                          buf_free_o,
    input  logic        [     USED_W-1:0] buf_rows_used_i
);

  localparam int unsigned PLAN_DEPTH = 4;
  localparam int unsigned WORD_DEPTH = 4;
  localparam int unsigned WORD_COUNT_W = $clog2(WORD_DEPTH + 1);
  localparam int unsigned WIDE_W = USED_W + 2;

  // Current packet
  logic active_q;
  logic first_q;
  row_count_t reads_left_q;
  logic flush_q;
  logic [5:0] offset_q;
  row_count_t trail_q;
  logic [ROW_W-1:0] read_row_q;
  logic [ROW_W-1:0] base_row_q;
  logic [USED_W-1:0] unfreed_q;

  // Row data stage
  logic data_valid_q;
  logic data_read_q;
  logic data_word_q;
  logic [5:0] data_offset_q;
  logic [AXIS_DATA_W-1:0] prev_row_q;
  logic [AXIS_DATA_W-1:0] cur_row;
  logic [AXIS_DATA_W-1:0] word;

  logic plan_full;
  logic plan_push;
  desc_t plan_data;
  desc_t held_q;
  logic plan_empty;
  logic [$clog2(PLAN_DEPTH + 1)-1:0] plan_count;
  logic word_full;
  logic word_empty;
  logic [WORD_COUNT_W-1:0] word_count;
  logic step_read;
  logic step_word;
  logic step_last;
  logic row_ready;
  logic packet_ready;
  logic word_room;
  logic step;
  logic load;
  row_count_t load_skip;
  logic free;
  logic [WIDE_W-1:0] unfreed_next;

  // Choose the next step of the packet
  assign step_read = (reads_left_q != '0);
  assign step_word = step_read ? (offset_q == '0 || !first_q) : 1'b1;
  assign step_last = step_read ? (reads_left_q == row_count_t'(1) && !flush_q) : 1'b1;

  // Read only rows already written, since done rows are always the oldest
  assign row_ready = (unfreed_q < buf_rows_used_i);
  assign packet_ready = !STORE_FORWARD || !first_q ||
      (WIDE_W'(unfreed_q) + WIDE_W'(reads_left_q) + WIDE_W'(trail_q) <= WIDE_W'(buf_rows_used_i));
  assign word_room = (32'(word_count) + 32'(data_word_q) < WORD_DEPTH);

  assign step = active_q && (!step_read || row_ready) && packet_ready && (!step_word || word_room);
  assign load = desc_valid_i && !plan_full && (!active_q || (!STORE_FORWARD && step && step_last));
  assign desc_pop_o = load;

  // Release a stored packet to the rejoin step only once all its rows are in, so its header
  // beats cannot go out ahead of a payload that is still arriving
  always_comb begin
    plan_push = load;
    plan_data = desc_i;
    if (STORE_FORWARD) begin
      plan_push = (load && desc_i.read_rows == '0) || (step && first_q);
      plan_data = load ? desc_i : held_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      held_q <= desc_i;
    end
  end
  assign load_skip = (desc_i.read_rows != '0) ? row_count_t'(desc_i.skip_rows) : desc_i.pkt_rows;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      first_q      <= 1'b0;
      reads_left_q <= '0;
      flush_q      <= 1'b0;
      offset_q     <= '0;
      trail_q      <= '0;
      read_row_q   <= '0;
      base_row_q   <= '0;
    end else begin
      if (step) begin
        first_q <= 1'b0;
        if (step_read) begin
          reads_left_q <= reads_left_q - 1'b1;
          read_row_q   <= read_row_q + 1'b1;
        end else begin
          flush_q <= 1'b0;
        end
        if (step_last) begin
          active_q <= 1'b0;
        end
      end
      if (load) begin
        active_q <= (desc_i.read_rows != '0);
        first_q <= 1'b1;
        reads_left_q <= desc_i.read_rows;
        flush_q <= desc_i.flush;
        offset_q <= desc_i.row_offset;
        trail_q      <= (desc_i.read_rows != '0) ?
            desc_i.pkt_rows - row_count_t'(desc_i.skip_rows) - desc_i.read_rows : '0;
        read_row_q <= base_row_q + ROW_W'(desc_i.skip_rows);
        base_row_q <= base_row_q + ROW_W'(desc_i.pkt_rows);
      end
    end
  end

  // Free done rows once the front end holds them
  assign free = (unfreed_q != '0) && (buf_rows_used_i != '0);
  assign buf_free_o = free;

  always_comb begin
    unfreed_next = WIDE_W'(unfreed_q) - WIDE_W'(free);
    if (load) begin
      unfreed_next = unfreed_next + WIDE_W'(load_skip);
    end
    if (step && step_read) begin
      unfreed_next = unfreed_next + 1'b1;
    end
    if (step && step_last) begin
      unfreed_next = unfreed_next + WIDE_W'(trail_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unfreed_q <= '0;
    end else begin
      unfreed_q <= USED_W'(unfreed_next);
    end
  end

  assign buf_read_o = step && step_read;
  assign buf_read_row_o = buffer_row_t'(read_row_q);

  // Realign rows to the parse end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q  <= 1'b0;
      data_read_q   <= 1'b0;
      data_word_q   <= 1'b0;
      data_offset_q <= '0;
    end else begin
      data_valid_q <= step;
      data_read_q  <= step && step_read;
      data_word_q  <= step && step_word;
      if (step) begin
        data_offset_q <= offset_q;
      end
    end
  end

  assign cur_row = data_read_q ? buf_read_data_i : '0;
  assign word = (data_offset_q == '0) ? cur_row : byte_window({cur_row, prev_row_q}, data_offset_q);

  always_ff @(posedge clk_i) begin
    if (data_read_q) begin
      prev_row_q <= cur_row;
    end
  end

  dtx_fifo #(
      .WIDTH($bits(desc_t)),
      .DEPTH(PLAN_DEPTH)
  ) u_plan_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (plan_push),
      .data_i (plan_data),
      .pop_i  (plan_pop_i),
      .data_o (plan_o),
      .empty_o(plan_empty),
      .full_o (plan_full),
      .count_o(plan_count)
  );

  assign plan_valid_o = !plan_empty;

  dtx_fifo #(
      .WIDTH(AXIS_DATA_W),
      .DEPTH(WORD_DEPTH)
  ) u_word_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (data_word_q),
      .data_i (word),
      .pop_i  (word_pop_i),
      .data_o (word_o),
      .empty_o(word_empty),
      .full_o (word_full),
      .count_o(word_count)
  );

  assign word_valid_o = !word_empty;

  `DTX_ASSERT(plan_count_bound_a, 32'(plan_count) <= PLAN_DEPTH)
  `DTX_ASSERT(word_room_kept_a, data_word_q |-> (!word_full || word_pop_i))
  if (STORE_FORWARD) begin : gen_store_forward_checks
    `DTX_ASSERT(store_forward_whole_a, (step && first_q) |-> packet_ready)
    `DTX_ASSERT(one_plan_push_a, load |-> !step)
  end

  `DTX_ASSERT(unfreed_bound_a, unfreed_next <= WIDE_W'(BUFFER_ROWS))
  `DTX_ASSERT(read_written_row_a, buf_read_o |-> (unfreed_q < buf_rows_used_i))
  `DTX_ASSERT(flush_after_read_a, (data_valid_q && !data_read_q) |-> data_word_q)
  `DTX_ASSERT(
      desc_rows_consistent_a,
      (desc_valid_i && desc_i.read_rows != '0) |-> (row_count_t'(desc_i.skip_rows) + desc_i.read_rows <= desc_i.pkt_rows))

endmodule
