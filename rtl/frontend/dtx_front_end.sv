// Front end of one source

`include "dtx_assert.svh"

module dtx_front_end
  import dtx_pkg::*;
#(
    parameter src_e SRC = SRC_CH0,
    parameter int unsigned BUFFER_ROWS = CH_BUFFER_ROWS,
    localparam int unsigned ROW_W = $clog2(BUFFER_ROWS),
    localparam int unsigned USED_W = $clog2(BUFFER_ROWS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Input stream
    input  logic     [AXIS_DATA_W-1:0] s_tdata_i,
    input  logic     [ BEAT_BYTES-1:0] s_tkeep_i,
    input  logic                       s_tlast_i,
    input  fe_user_t                   s_tuser_i,
    input  logic                       s_tvalid_i,
    output logic                       s_tready_o,

    // Admission
    input  logic          enable_i,
    input  epoch_t        epoch_i,
    input  pkt_len_t      frame_limit_i,
    input  logic          context_ready_i,
    input  context_t      context_id_i,
    output context_take_t context_take_o,
    input  logic          reorder_ready_i,
    input  logic          credit_ready_i,
    output logic          admit_o,
    output epoch_t        admit_epoch_o,

    // Parser and reorder
    output hdr_beat_t hdr_beat_o,
    output pkt_tail_t tail_o,

    // Packet buffer read port
    input  logic                          buf_read_i,
    input  buffer_row_t                   buf_read_row_i,
    output logic        [AXIS_DATA_W-1:0] buf_read_data_o,
    input  logic                          buf_free_i,
    output logic        [ BUFFER_ROW_W:0] buf_rows_used_o
);

  localparam int unsigned BEAT_W = $clog2(HDR_REGION_BEATS);
  localparam int unsigned BEAT_COUNT_W = BEAT_W + 1;
  localparam int unsigned SUM_W = PKT_LEN_W + 1;
  localparam int unsigned MIN_LIMIT = BEAT_BYTES;

  // Packet state
  logic live_q;
  logic in_packet_q;
  logic discard_q;
  pkt_len_t byte_count_q;
  pkt_len_t limit_q;
  logic [BEAT_COUNT_W-1:0] beat_count_q;
  seq_t next_seq_q;
  seq_t packet_seq_q;
  context_t context_q;
  fe_user_t user_q;

  // Buffer state
  logic [ROW_W-1:0] write_row_q;
  logic [USED_W-1:0] rows_used_q;
  logic buffer_full;

  // Beat decode
  logic accept;
  logic start;
  logic store;
  logic [BEAT_BYTES_W-1:0] beat_bytes;
  pkt_len_t limit;
  pkt_len_t count_before;
  logic [SUM_W-1:0] count_after;
  logic cut;
  logic packet_end;
  pkt_len_t packet_length;
  logic [BEAT_BYTES_W-1:0] stored_bytes;
  // The error bit of the first beat is not used, since it is sampled on the last beat
  /* verilator lint_off UNUSEDSIGNAL */
  fe_user_t user;
  /* verilator lint_on UNUSEDSIGNAL */
  seq_t packet_seq;
  context_t packet_context;
  logic admit_ok;

  hdr_beat_t hdr_beat_q;
  pkt_tail_t tail_q;

  // Clamp the programmed limit to one beat and the maximum frame
  function automatic pkt_len_t clamp_limit(pkt_len_t value);
    if (value < pkt_len_t'(MIN_LIMIT)) return pkt_len_t'(MIN_LIMIT);
    if (value > pkt_len_t'(MAX_FRAME_BYTES)) return pkt_len_t'(MAX_FRAME_BYTES);
    return value;
  endfunction

  // Count the bytes of a beat with contiguous tkeep
  function automatic logic [BEAT_BYTES_W-1:0] keep_count(logic [BEAT_BYTES-1:0] keep);
    logic [BEAT_BYTES_W-1:0] count;
    count = '0;
    for (int i = 0; i < BEAT_BYTES; i++) begin
      count = count + BEAT_BYTES_W'(keep[i]);
    end
    return count;
  endfunction

  // Decide tready
  assign buffer_full = (rows_used_q == USED_W'(BUFFER_ROWS));
  assign admit_ok = enable_i && context_ready_i && reorder_ready_i && credit_ready_i && !buffer_full;

  always_comb begin
    if (!live_q) begin
      s_tready_o = 1'b0;
    end else if (discard_q) begin
      s_tready_o = 1'b1;
    end else if (in_packet_q) begin
      s_tready_o = !buffer_full;
    end else begin
      s_tready_o = admit_ok;
    end
  end

  assign accept = s_tvalid_i && s_tready_o;
  assign start = accept && !in_packet_q && !discard_q;
  assign store = accept && !discard_q;

  // Measure the beat against the frame limit
  assign beat_bytes = keep_count(s_tkeep_i);
  assign limit = start ? clamp_limit(frame_limit_i) : limit_q;
  assign count_before = start ? '0 : byte_count_q;
  assign count_after = SUM_W'(count_before) + SUM_W'(beat_bytes);

  always_comb begin
    cut = 1'b0;
    if (count_after > SUM_W'(limit)) begin
      cut = 1'b1;
    end else if (count_after == SUM_W'(limit) && !s_tlast_i) begin
      cut = 1'b1;
    end
  end

  assign packet_end = store && (s_tlast_i || cut);
  assign packet_length = cut ? limit : pkt_len_t'(count_after);
  assign stored_bytes = cut ? BEAT_BYTES_W'(limit - count_before) : beat_bytes;
  assign user = start ? s_tuser_i : user_q;
  assign packet_seq = start ? next_seq_q : packet_seq_q;
  assign packet_context = start ? context_id_i : context_q;

  // Track the packet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q       <= 1'b0;
      in_packet_q  <= 1'b0;
      discard_q    <= 1'b0;
      byte_count_q <= '0;
      limit_q      <= pkt_len_t'(MAX_FRAME_BYTES);
      beat_count_q <= '0;
      next_seq_q   <= '0;
      packet_seq_q <= '0;
      context_q    <= '0;
      user_q       <= '0;
    end else begin
      live_q <= 1'b1;
      if (start) begin
        next_seq_q   <= next_seq_q + 1'b1;
        packet_seq_q <= next_seq_q;
        context_q    <= context_id_i;
        user_q       <= s_tuser_i;
        limit_q      <= limit;
      end
      if (store) begin
        byte_count_q <= pkt_len_t'(count_after);
        if (beat_count_q != BEAT_COUNT_W'(HDR_REGION_BEATS) || start) begin
          beat_count_q <= start ? BEAT_COUNT_W'(1) : beat_count_q + 1'b1;
        end
        in_packet_q <= !packet_end;
        discard_q   <= cut && !s_tlast_i;
      end else if (accept && s_tlast_i) begin
        discard_q <= 1'b0;
      end
    end
  end

  // Write beats into the packet buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_row_q <= '0;
      rows_used_q <= '0;
    end else begin
      if (store) begin
        write_row_q <= write_row_q + 1'b1;
      end
      rows_used_q <= rows_used_q + USED_W'(store) - USED_W'(buf_free_i);
    end
  end

  dtx_ram_1r1w #(
      .WIDTH(AXIS_DATA_W),
      .DEPTH(BUFFER_ROWS)
  ) u_buffer (
      .clk_i  (clk_i),
      .write_i(store),
      .waddr_i(write_row_q),
      .wdata_i(s_tdata_i),
      .read_i (buf_read_i),
      .raddr_i(buf_read_row_i[ROW_W-1:0]),
      .rdata_o(buf_read_data_o)
  );

  assign buf_rows_used_o = (BUFFER_ROW_W + 1)'(rows_used_q);

  // Take a context at admission
  always_comb begin
    context_take_o            = '0;
    context_take_o.valid      = start;
    context_take_o.context_id = context_id_i;
    context_take_o.seq        = next_seq_q;
    context_take_o.epoch      = epoch_i;
  end

  assign admit_o = start;
  assign admit_epoch_o = epoch_i;

  // Copy header beats and send the tail
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_beat_q <= '0;
      tail_q     <= '0;
    end else begin
      hdr_beat_q.valid <= 1'b0;
      if (store && (start || beat_count_q < BEAT_COUNT_W'(HDR_REGION_BEATS))) begin
        hdr_beat_q.valid      <= 1'b1;
        hdr_beat_q.context_id <= packet_context;
        hdr_beat_q.src        <= SRC;
        hdr_beat_q.seq        <= packet_seq;
        hdr_beat_q.beat       <= start ? '0 : beat_count_q[BEAT_W-1:0];
        hdr_beat_q.bytes      <= stored_bytes;
        hdr_beat_q.last       <= packet_end;
        hdr_beat_q.data       <= s_tdata_i;
      end

      tail_q.valid <= packet_end;
      if (packet_end) begin
        tail_q.seq            <= packet_seq;
        tail_q.length         <= packet_length;
        tail_q.runt           <= packet_length < pkt_len_t'(RUNT_BYTES);
        tail_q.oversize       <= cut;
        tail_q.rx_error       <= cut || s_tuser_i.error;
        tail_q.out_channel    <= (SRC == SRC_CPU) ? user.out_channel : SRC[0];
        tail_q.egress_port    <= user.egress_port;
        tail_q.egress_queue   <= user.egress_queue;
        tail_q.mirror_session <= user.mirror_session;
      end
    end
  end

  assign hdr_beat_o = hdr_beat_q;
  assign tail_o = tail_q;

  // Check parameters
  if ((BUFFER_ROWS & (BUFFER_ROWS - 1)) != 0) begin : gen_rows_check
    $error("BUFFER_ROWS must be a power of two");
  end

  // Input stream protocol
  `DTX_ASSERT_STABLE(input_stable_a, s_tvalid_i, s_tready_o, {s_tdata_i, s_tkeep_i, s_tlast_i,
                                                              s_tuser_i})
  `DTX_ASSERT(input_keep_from_zero_a, accept |-> s_tkeep_i[0])
  `DTX_ASSERT(input_keep_contiguous_a, accept |-> ((s_tkeep_i & (s_tkeep_i + 1'b1)) == '0))
  `DTX_ASSERT(input_full_beats_a, (accept && !s_tlast_i) |-> (&s_tkeep_i))
  `DTX_ASSERT_KNOWN(tready_known_a, s_tready_o)

  // Admission rule
  `DTX_ASSERT(admit_rule_a,
              start |-> (enable_i && context_ready_i && reorder_ready_i && credit_ready_i))
  `DTX_ASSERT(stall_only_on_full_a, (in_packet_q && !s_tready_o) |-> buffer_full)

  // Buffer accounting
  `DTX_ASSERT(buffer_no_overflow_a, store |-> !buffer_full)
  `DTX_ASSERT(buffer_no_underflow_a, buf_free_i |-> (rows_used_q != '0))
  `DTX_ASSERT(buffer_used_bound_a, rows_used_q <= USED_W'(BUFFER_ROWS))
  `DTX_ASSERT(buffer_read_in_range_a, buf_read_i |-> (32'(buf_read_row_i) < BUFFER_ROWS))
  `DTX_ASSERT(length_within_limit_a, packet_end |-> (packet_length <= limit))

endmodule
