// Rejoin of header and payload for one source

`include "dtx_assert.svh"

module dtx_output_rejoin
  import dtx_pkg::*;
  import dtx_output_pkg::*;
#(
    parameter int unsigned HDR_BUFFER_ROWS = 256,
    localparam int unsigned HDR_ROW_W = $clog2(HDR_BUFFER_ROWS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Plans and payload words
    input  logic                    plan_valid_i,
    input  desc_t                   plan_i,
    output logic                    plan_pop_o,
    input  logic                    word_valid_i,
    input  logic  [AXIS_DATA_W-1:0] word_i,
    output logic                    word_pop_o,

    // Header buffer
    output logic                   hdr_start_o,
    output logic [  HDR_ROW_W-1:0] hdr_start_row_o,
    output logic                   hdr_read_o,
    input  logic [AXIS_DATA_W-1:0] hdr_read_data_i,
    output logic [   HDR_ROWS_W:0] hdr_sent_rows_o,

    // Output beats
    output logic      beat_valid_o,
    output out_beat_t beat_o,
    input  logic      beat_pop_i
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // Current packet
  logic active_q;
  // Fetch fields of the plan are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t plan_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic first_q;
  logic hdr_freed_q;
  logic [HDR_LEN_W-1:0] hdr_left_q;
  out_len_t out_left_q;
  row_count_t words_left_q;
  logic [AXIS_DATA_W-1:0] prev_word_q;

  // Merge stage
  logic merge_valid_q;
  logic [BEAT_BYTES_W-1:0] merge_hdr_bytes_q;
  logic [BEAT_BYTES_W-1:0] merge_keep_bytes_q;
  logic [AXIS_DATA_W-1:0] merge_payload_q;
  out_beat_t merge_beat_q;
  out_beat_t merged;

  logic need_word;
  logic hdr_beat;
  logic last;
  logic room;
  logic issue;
  logic load;
  logic free_now;
  logic [5:0] hdr_tail;
  logic [BEAT_BYTES_W-1:0] hdr_bytes;
  logic [BEAT_BYTES_W-1:0] keep_bytes;
  logic [AXIS_DATA_W-1:0] payload;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_empty;
  logic out_full;
  tm_user_t user;

  // Plan the beat
  assign hdr_tail = plan_q.hdr_len[5:0];
  assign need_word = (hdr_left_q < HDR_LEN_W'(BEAT_BYTES)) && (words_left_q != '0);
  assign hdr_beat = (hdr_left_q != '0);
  assign hdr_bytes = (hdr_left_q >= HDR_LEN_W'(BEAT_BYTES)) ?
      BEAT_BYTES_W'(BEAT_BYTES) : BEAT_BYTES_W'(hdr_left_q);
  assign keep_bytes = (out_left_q >= out_len_t'(BEAT_BYTES)) ?
      BEAT_BYTES_W'(BEAT_BYTES) : BEAT_BYTES_W'(out_left_q);
  assign last = (out_left_q <= out_len_t'(BEAT_BYTES));
  assign room = (32'(out_count) + 32'(merge_valid_q) < OUT_DEPTH);

  assign issue = active_q && room && (!need_word || word_valid_i);
  assign load = plan_valid_i && (!active_q || (issue && last));
  assign plan_pop_o = load;
  assign word_pop_o = issue && need_word;
  assign hdr_read_o = issue && hdr_beat;
  assign hdr_start_o = load;
  assign hdr_start_row_o = HDR_ROW_W'(plan_i.hdr_start);

  // Return header rows once the last one has been read
  assign free_now = issue && !hdr_freed_q && (last || hdr_left_q <= HDR_LEN_W'(BEAT_BYTES));

  always_comb begin
    hdr_sent_rows_o = '0;
    if (free_now) begin
      hdr_sent_rows_o = (HDR_ROWS_W + 1)'(plan_q.hdr_rows);
    end
    if (load && plan_i.dest == DEST_NONE) begin
      hdr_sent_rows_o = hdr_sent_rows_o + (HDR_ROWS_W + 1)'(plan_i.hdr_rows);
    end
  end

  // Shift the payload behind the header bytes of the beat
  assign payload = (hdr_tail == '0) ? word_i : byte_window(
      {word_i, prev_word_q}, 6'(BEAT_BYTES) - hdr_tail
  );

  always_comb begin
    user = '0;
    if (first_q) begin
      user.timestamp      = plan_q.timestamp;
      user.length         = plan_q.out_len;
      user.seq            = plan_q.seq;
      user.src            = plan_q.src;
      user.epoch          = plan_q.epoch;
      user.mirror_session = plan_q.mirror_session;
      user.egress_queue   = plan_q.egress_queue;
      user.egress_port    = plan_q.egress_port;
      user.reason         = plan_q.reason;
      user.drop           = plan_q.drop;
    end
    user.error = last && plan_q.rx_error;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      plan_q       <= '0;
      first_q      <= 1'b0;
      hdr_freed_q  <= 1'b0;
      hdr_left_q   <= '0;
      out_left_q   <= '0;
      words_left_q <= '0;
    end else begin
      if (issue) begin
        first_q    <= 1'b0;
        hdr_left_q <= hdr_left_q - HDR_LEN_W'(hdr_bytes);
        out_left_q <= out_left_q - out_len_t'(keep_bytes);
        if (need_word) begin
          words_left_q <= words_left_q - 1'b1;
        end
        if (free_now) begin
          hdr_freed_q <= 1'b1;
        end
        if (last) begin
          active_q <= 1'b0;
        end
      end
      if (load) begin
        active_q     <= (plan_i.dest != DEST_NONE);
        plan_q       <= plan_i;
        first_q      <= 1'b1;
        hdr_freed_q  <= 1'b0;
        hdr_left_q   <= plan_i.hdr_len;
        out_left_q   <= plan_i.out_len;
        words_left_q <= plan_i.words;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue && need_word) begin
      prev_word_q <= word_i;
    end
  end

  // Register the beat while the header row is read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_valid_q      <= 1'b0;
      merge_hdr_bytes_q  <= '0;
      merge_keep_bytes_q <= '0;
      merge_beat_q       <= '0;
    end else begin
      merge_valid_q <= issue;
      if (issue) begin
        merge_hdr_bytes_q        <= hdr_bytes;
        merge_keep_bytes_q       <= keep_bytes;
        merge_beat_q.dest        <= plan_q.dest;
        merge_beat_q.out_channel <= plan_q.out_channel;
        merge_beat_q.last        <= last;
        merge_beat_q.src         <= plan_q.src;
        merge_beat_q.user        <= user;
        merge_beat_q.keep        <= byte_mask(keep_bytes);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      merge_payload_q <= payload;
    end
  end

  // Put header bytes ahead of the payload
  always_comb begin
    logic [BEAT_BYTES-1:0] hdr_mask;
    hdr_mask = byte_mask(merge_hdr_bytes_q);
    merged   = merge_beat_q;
    for (int i = 0; i < BEAT_BYTES; i++) begin
      if (!merge_beat_q.keep[i]) begin
        merged.data[8*i+:8] = '0;
      end else if (hdr_mask[i]) begin
        merged.data[8*i+:8] = hdr_read_data_i[8*i+:8];
      end else begin
        merged.data[8*i+:8] = merge_payload_q[8*i+:8];
      end
    end
  end

  dtx_fifo #(
      .WIDTH($bits(out_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (merge_valid_q),
      .data_i (merged),
      .pop_i  (beat_pop_i),
      .data_o (beat_o),
      .empty_o(out_empty),
      .full_o (out_full),
      .count_o(out_count)
  );

  assign beat_valid_o = !out_empty;

  `DTX_ASSERT(out_room_kept_a, merge_valid_q |-> (!out_full || beat_pop_i))
  `DTX_ASSERT(
      plan_emits_a,
      (load && plan_i.dest != DEST_NONE) |-> (plan_i.hdr_rows == HDR_ROWS_W'((32'(plan_i.hdr_len) + 63) / 64)))
  `DTX_ASSERT(words_before_end_a, (issue && last) |-> (words_left_q == row_count_t'(need_word)))
  `DTX_ASSERT(merge_keep_known_a,
              merge_valid_q |-> (merge_keep_bytes_q <= BEAT_BYTES_W'(BEAT_BYTES)))

endmodule
