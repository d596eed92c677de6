// Output unit

`include "dtx_assert.svh"

module dtx_output
  import dtx_pkg::*;
  import dtx_output_pkg::*;
#(
    parameter build_e BUILD = BUILD_INGRESS,
    parameter int unsigned HDR_BUFFER_ROWS = 256,
    parameter int unsigned CH_ROWS = CH_BUFFER_ROWS,
    parameter int unsigned CPU_ROWS = CPU_BUFFER_ROWS,
    localparam int unsigned HDR_ROW_W = $clog2(HDR_BUFFER_ROWS),
    localparam int unsigned HDR_BANK_ADDR_W = $clog2(HDR_BUFFER_ROWS / HDR_BANKS),
    localparam int unsigned CREDIT_W = $clog2(HDR_BUFFER_ROWS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Credits
    input  logic           [NUM_SOURCES-1:0] admit_i,
    input  parse_result_t  [NUM_SOURCES-1:0] result_i,
    input  bank_regs_t     [            1:0] bank_regs_i,
    input  deparsed_t                        deparsed_i,
    input  credit_return_t                   credit_return_i,
    output logic           [NUM_SOURCES-1:0] credit_ready_o,

    // Packet buffers
    output logic        [NUM_SOURCES-1:0]                  buf_read_o,
    output buffer_row_t [NUM_SOURCES-1:0]                  buf_read_row_o,
    input  logic        [NUM_SOURCES-1:0][AXIS_DATA_W-1:0] buf_read_data_i,
    output logic        [NUM_SOURCES-1:0]                  buf_free_o,
    input  logic        [NUM_SOURCES-1:0][ BUFFER_ROW_W:0] buf_rows_used_i,

    // Traffic manager or MAC streams
    output logic     [NUM_CHANNELS-1:0][AXIS_DATA_W-1:0] m_tdata_o,
    output logic     [NUM_CHANNELS-1:0][ BEAT_BYTES-1:0] m_tkeep_o,
    output logic     [NUM_CHANNELS-1:0]                  m_tlast_o,
    output tm_user_t [NUM_CHANNELS-1:0]                  m_tuser_o,
    output logic     [NUM_CHANNELS-1:0]                  m_tvalid_o,
    input  logic     [NUM_CHANNELS-1:0]                  m_tready_i,

    // CPU punt stream
    output logic       [AXIS_DATA_W-1:0] m_punt_tdata_o,
    output logic       [ BEAT_BYTES-1:0] m_punt_tkeep_o,
    output logic                         m_punt_tlast_o,
    output punt_user_t                   m_punt_tuser_o,
    output logic                         m_punt_tvalid_o,
    input  logic                         m_punt_tready_i
);

  localparam int unsigned BEAT_W = $bits(out_beat_t);
  localparam int unsigned FULL_LEN_W = OUT_LEN_W;

  // Input register
  deparsed_t deparsed_q;
  logic [1:0] write_src;
  logic [HDR_ROWS_W-1:0] write_rows;
  logic [NUM_SOURCES-1:0][HDR_ROW_W-1:0] hdr_write_row_q;
  logic [NUM_SOURCES-1:0][CREDIT_W-1:0] hdr_used_q;
  logic [HDR_ROW_W-1:0] write_row;
  logic [8*HDR_MAX_BYTES-1:0] write_data;
  logic [HDR_BANKS-1:0] bank_write;
  logic [HDR_BANKS-1:0][HDR_BANK_ADDR_W-1:0] bank_waddr;
  logic [HDR_BANKS-1:0][AXIS_DATA_W-1:0] bank_wdata;

  // First plan stage
  logic plan_a_valid_q;
  desc_t plan_a_q;
  logic [PKT_LEN_W:0] plan_a_payload_q;
  logic plan_a_trunc_q;
  logic [PKT_LEN_W:0] payload;
  logic [FULL_LEN_W-1:0] full_len;
  logic trunc_hit;
  dest_e dest;

  // Second plan stage
  desc_t plan_b;
  logic [PKT_LEN_W:0] payload_used;
  logic plan_b_valid_q;
  desc_t plan_b_q;

  // Per source
  logic [NUM_SOURCES-1:0] desc_valid;
  desc_t [NUM_SOURCES-1:0] desc;
  logic [NUM_SOURCES-1:0] desc_pop;
  logic [NUM_SOURCES-1:0] desc_full;
  logic [NUM_SOURCES-1:0] plan_valid;
  desc_t [NUM_SOURCES-1:0] plan;
  logic [NUM_SOURCES-1:0] plan_pop;
  logic [NUM_SOURCES-1:0] word_valid;
  logic [NUM_SOURCES-1:0][AXIS_DATA_W-1:0] word;
  logic [NUM_SOURCES-1:0] word_pop;
  logic [NUM_SOURCES-1:0] hdr_read;
  logic [NUM_SOURCES-1:0] hdr_start;
  logic [NUM_SOURCES-1:0][HDR_ROW_W-1:0] hdr_start_row;
  logic [NUM_SOURCES-1:0][AXIS_DATA_W-1:0] hdr_read_data;
  logic [NUM_SOURCES-1:0][HDR_ROWS_W:0] hdr_sent_rows;
  logic [NUM_SOURCES-1:0] beat_valid;
  out_beat_t [NUM_SOURCES-1:0] beat;
  logic [NUM_SOURCES-1:0] beat_pop;
  logic [NUM_SOURCES-1:0][HDR_ROWS_W-1:0] result_rows;
  logic [NUM_SOURCES-1:0][CREDIT_W-1:0] credit_free;

  // Merge
  logic [NUM_CHANNELS-1:0][1:0] stream_pop;
  logic [NUM_SOURCES-1:0] punt_pop;
  // Routing fields of a beat are spent before the stream
  /* verilator lint_off UNUSEDSIGNAL */
  out_beat_t punt_beat;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register the deparsed header
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deparsed_q <= '0;
    end else begin
      deparsed_q.valid <= deparsed_i.valid;
      if (deparsed_i.valid) begin
        deparsed_q <= deparsed_i;
      end
    end
  end

  assign write_src = deparsed_q.meta.flags.src;
  assign write_rows = HDR_ROWS_W'((deparsed_q.length + (HDR_OFFSET_W + 1)'(BEAT_BYTES - 1)) >>
                                  $clog2(
      BEAT_BYTES
  ));

  // Spread the header rows over the banks once, because only one source writes per cycle
  assign write_row = hdr_write_row_q[write_src];
  assign write_data = deparsed_q.bytes;

  always_comb begin
    for (int bank = 0; bank < HDR_BANKS; bank++) begin
      logic [HDR_BANK_W-1:0] slot;
      slot = HDR_BANK_W'(bank) - write_row[HDR_BANK_W-1:0];
      bank_write[bank] = (HDR_ROWS_W'(slot) < write_rows);
      bank_waddr[bank] = HDR_BANK_ADDR_W'((write_row + HDR_ROW_W'(slot)) >> HDR_BANK_W);
      bank_wdata[bank] = '0;
      for (int i = 0; i < HDR_ROWS; i++) begin
        if (slot == HDR_BANK_W'(i)) begin
          bank_wdata[bank] = write_data[i*AXIS_DATA_W+:AXIS_DATA_W];
        end
      end
    end
  end

  // Advance the header write pointer and occupancy of each source
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_write_row_q <= '0;
      hdr_used_q      <= '0;
    end else begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        logic [CREDIT_W+1:0] used;
        used = (CREDIT_W + 2)'(hdr_used_q[s]) - (CREDIT_W + 2)'(hdr_sent_rows[s]);
        if (deparsed_q.valid && write_src == 2'(s)) begin
          hdr_write_row_q[s] <= hdr_write_row_q[s] + HDR_ROW_W'(write_rows);
          used = used + (CREDIT_W + 2)'(write_rows);
        end
        hdr_used_q[s] <= CREDIT_W'(used);
      end
    end
  end

  // Place each source's packet in order
  always_comb begin
    payload = '0;
    if (deparsed_q.meta.pkt_len[PKT_LEN_W-1:0] > PKT_LEN_W'(deparsed_q.meta.parse_end)) begin
      payload = (PKT_LEN_W + 1)'(deparsed_q.meta.pkt_len[PKT_LEN_W-1:0]) -
          (PKT_LEN_W + 1)'(deparsed_q.meta.parse_end[HDR_OFFSET_W-1:0]);
    end
    full_len = FULL_LEN_W'(deparsed_q.length) + FULL_LEN_W'(payload);

    if (deparsed_q.meta.flags.punt) begin
      dest = DEST_PUNT;
    end else if (deparsed_q.meta.flags.drop && BUILD == BUILD_EGRESS) begin
      dest = DEST_NONE;
    end else begin
      dest = DEST_STREAM;
    end

    // Cut punted packets too, so that the punt stream shows the egress bytes
    trunc_hit = (BUILD == BUILD_EGRESS) && (dest != DEST_NONE) &&
        (deparsed_q.meta.trunc_len != '0) && (deparsed_q.meta.trunc_len < full_len);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_a_valid_q   <= 1'b0;
      plan_a_q         <= '0;
      plan_a_payload_q <= '0;
      plan_a_trunc_q   <= 1'b0;
    end else begin
      plan_a_valid_q <= deparsed_q.valid;
      if (deparsed_q.valid) begin
        plan_a_q <= '0;
        plan_a_q.dest <= dest;
        plan_a_q.out_channel <= deparsed_q.meta.out_channel;
        plan_a_q.hdr_start <= HDR_PTR_W'(hdr_write_row_q[write_src]);
        plan_a_q.hdr_len <= deparsed_q.length;
        plan_a_q.hdr_rows <= write_rows;
        plan_a_q.row_offset <= deparsed_q.meta.parse_end[5:0];
        plan_a_q.skip_rows <= deparsed_q.meta.parse_end[HDR_OFFSET_W-1:6];
        plan_a_q.pkt_rows       <= row_count_t'(
            (32'(deparsed_q.meta.pkt_len[PKT_LEN_W-1:0]) + BEAT_BYTES - 1) >> $clog2(
            BEAT_BYTES
        ));
        plan_a_q.out_len        <= (dest == DEST_NONE) ? '0 :
            (trunc_hit ? deparsed_q.meta.trunc_len : full_len);
        plan_a_q.timestamp <= deparsed_q.meta.timestamp;
        plan_a_q.seq <= deparsed_q.meta.seq;
        plan_a_q.epoch <= deparsed_q.meta.flags.epoch;
        plan_a_q.mirror_session <= deparsed_q.meta.mirror_session;
        plan_a_q.egress_queue <= deparsed_q.meta.egress_queue;
        plan_a_q.egress_port <= deparsed_q.meta.egress_port;
        plan_a_q.reason <= deparsed_q.meta.reason;
        plan_a_q.drop <= deparsed_q.meta.flags.drop;
        plan_a_q.rx_error <= deparsed_q.meta.flags.rx_error;
        plan_a_q.src <= write_src;
        plan_a_payload_q <= payload;
        plan_a_trunc_q <= trunc_hit;
      end
    end
  end

  // Count the rows to read and the words they give
  always_comb begin
    plan_b = plan_a_q;
    payload_used = plan_a_payload_q;
    if (plan_a_q.dest == DEST_NONE) begin
      payload_used = '0;
    end else if (plan_a_trunc_q) begin
      payload_used = '0;
      if (plan_a_q.out_len > out_len_t'(plan_a_q.hdr_len)) begin
        payload_used = (PKT_LEN_W + 1)'(plan_a_q.out_len - out_len_t'(plan_a_q.hdr_len));
      end
    end
    plan_b.words = row_count_t'((32'(payload_used) + BEAT_BYTES - 1) >> $clog2(BEAT_BYTES));
    plan_b.read_rows = '0;
    if (payload_used != '0) begin
      plan_b.read_rows = row_count_t'(
          (32'(plan_a_q.row_offset) + 32'(payload_used) + BEAT_BYTES - 1) >> $clog2(BEAT_BYTES));
    end
    plan_b.flush = (plan_a_q.row_offset != '0) && (payload_used != '0) &&
        (plan_b.words == plan_b.read_rows);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_b_valid_q <= 1'b0;
      plan_b_q       <= '0;
    end else begin
      plan_b_valid_q <= plan_a_valid_q;
      if (plan_a_valid_q) begin
        plan_b_q <= plan_b;
      end
    end
  end

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : gen_source
    localparam int unsigned ROWS = (s == SRC_CPU) ? CPU_ROWS : CH_ROWS;
    localparam bit STORE_FORWARD = (s == SRC_CPU);

    // Shrink the reservation at parse end
    always_comb begin
      logic [HDR_OFFSET_W:0] span;
      logic [HDR_OFFSET_W:0] rows;
      span = (HDR_OFFSET_W + 1)'(result_i[s].parse_end) +
          (HDR_OFFSET_W + 1)'(bank_regs_i[result_i[s].epoch].hdr_growth);
      rows = (span + (HDR_OFFSET_W + 1)'(BEAT_BYTES - 1)) >> $clog2(BEAT_BYTES);
      if (result_i[s].fail) begin
        result_rows[s] = '0;
      end else if (rows > (HDR_OFFSET_W + 1)'(HDR_ROWS)) begin
        result_rows[s] = HDR_ROWS_W'(HDR_ROWS);
      end else begin
        result_rows[s] = HDR_ROWS_W'(rows);
      end
    end

    dtx_output_credit #(
        .CAPACITY(HDR_BUFFER_ROWS)
    ) u_credit (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .admit_i      (admit_i[s]),
        .result_i     (result_i[s].valid),
        .result_rows_i(result_rows[s]),
        .return_i     (credit_return_i.valid && credit_return_i.src == src_e'(s)),
        .return_rows_i(credit_return_i.rows),
        .sent_rows_i  (hdr_sent_rows[s]),
        .ready_o      (credit_ready_o[s]),
        .free_o       (credit_free[s])
    );

    dtx_output_hdr_buffer #(
        .ROWS(HDR_BUFFER_ROWS)
    ) u_hdr_buffer (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .write_i         (deparsed_q.valid && write_src == 2'(s)),
        .bank_write_i    (bank_write),
        .bank_waddr_i    (bank_waddr),
        .bank_wdata_i    (bank_wdata),
        .read_start_i    (hdr_start[s]),
        .read_start_row_i(hdr_start_row[s]),
        .read_i          (hdr_read[s]),
        .read_data_o     (hdr_read_data[s])
    );

    dtx_output_queue #(
        .WIDTH($bits(desc_t)),
        .DEPTH(ROWS)
    ) u_desc_queue (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (plan_b_valid_q && plan_b_q.src == 2'(s)),
        .data_i (plan_b_q),
        .valid_o(desc_valid[s]),
        .data_o (desc[s]),
        .pop_i  (desc_pop[s]),
        .full_o (desc_full[s])
    );

    dtx_output_fetch #(
        .BUFFER_ROWS  (ROWS),
        .STORE_FORWARD(STORE_FORWARD)
    ) u_fetch (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .desc_valid_i   (desc_valid[s]),
        .desc_i         (desc[s]),
        .desc_pop_o     (desc_pop[s]),
        .plan_valid_o   (plan_valid[s]),
        .plan_o         (plan[s]),
        .plan_pop_i     (plan_pop[s]),
        .word_valid_o   (word_valid[s]),
        .word_o         (word[s]),
        .word_pop_i     (word_pop[s]),
        .buf_read_o     (buf_read_o[s]),
        .buf_read_row_o (buf_read_row_o[s]),
        .buf_read_data_i(buf_read_data_i[s]),
        .buf_free_o     (buf_free_o[s]),
        .buf_rows_used_i(buf_rows_used_i[s])
    );

    dtx_output_rejoin #(
        .HDR_BUFFER_ROWS(HDR_BUFFER_ROWS)
    ) u_rejoin (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .plan_valid_i   (plan_valid[s]),
        .plan_i         (plan[s]),
        .plan_pop_o     (plan_pop[s]),
        .word_valid_i   (word_valid[s]),
        .word_i         (word[s]),
        .word_pop_o     (word_pop[s]),
        .hdr_start_o    (hdr_start[s]),
        .hdr_start_row_o(hdr_start_row[s]),
        .hdr_read_o     (hdr_read[s]),
        .hdr_read_data_i(hdr_read_data[s]),
        .hdr_sent_rows_o(hdr_sent_rows[s]),
        .beat_valid_o   (beat_valid[s]),
        .beat_o         (beat[s]),
        .beat_pop_i     (beat_pop[s])
    );

    `DTX_ASSERT(hdr_within_credit_a,
                (CREDIT_W + 1)'(hdr_used_q[s]) + (CREDIT_W + 1)'(credit_free[s]) <=
                (CREDIT_W + 1)'(HDR_BUFFER_ROWS))
    `DTX_ASSERT(desc_no_overflow_a, !(plan_b_valid_q && plan_b_q.src == 2'(s) && desc_full[s]))
    `DTX_ASSERT(buffer_read_in_range_a, buf_read_o[s] |-> (32'(buf_read_row_o[s]) < ROWS))
  end

  // Merge CPU packets into their channel at packet boundaries
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : gen_stream
    logic [1:0] valid;
    logic [1:0] last;
    out_beat_t [1:0] candidate;
    /* verilator lint_off UNUSEDSIGNAL */
    out_beat_t chosen;
    /* verilator lint_on UNUSEDSIGNAL */
    logic chosen_last;

    assign valid[0] = beat_valid[c] && beat[c].dest == DEST_STREAM;
    assign valid[1] = beat_valid[SRC_CPU] && beat[SRC_CPU].dest == DEST_STREAM &&
        beat[SRC_CPU].out_channel == 1'(c);
    assign last = {beat[SRC_CPU].last, beat[c].last};
    assign candidate = {beat[SRC_CPU], beat[c]};

    dtx_output_arbiter #(
        .INPUTS(2),
        .WIDTH (BEAT_W)
    ) u_arbiter (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid),
        .last_i (last),
        .data_i (candidate),
        .pop_o  (stream_pop[c]),
        .valid_o(m_tvalid_o[c]),
        .data_o (chosen),
        .last_o (chosen_last),
        .ready_i(m_tready_i[c])
    );

    assign m_tdata_o[c] = chosen.data;
    assign m_tkeep_o[c] = chosen.keep;
    assign m_tlast_o[c] = chosen_last;

    always_comb begin
      m_tuser_o[c] = chosen.user;
      if (BUILD == BUILD_EGRESS) begin
        m_tuser_o[c] = '0;
        m_tuser_o[c].error = chosen.user.error;
      end
    end

    `DTX_ASSERT_STABLE(stream_stable_a, m_tvalid_o[c], m_tready_i[c], {
                       m_tdata_o[c], m_tkeep_o[c], m_tlast_o[c], m_tuser_o[c]})
    `DTX_ASSERT(stream_keep_a, m_tvalid_o[c] |-> (!m_tlast_o[c] -> (&m_tkeep_o[c])))
  end

  // Send punts of every source to the CPU
  logic [NUM_SOURCES-1:0] punt_valid;
  logic [NUM_SOURCES-1:0] punt_last;
  logic punt_chosen_last;

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : gen_punt
    assign punt_valid[s] = beat_valid[s] && beat[s].dest == DEST_PUNT;
    assign punt_last[s]  = beat[s].last;
  end

  dtx_output_arbiter #(
      .INPUTS(NUM_SOURCES),
      .WIDTH (BEAT_W)
  ) u_punt_arbiter (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(punt_valid),
      .last_i (punt_last),
      .data_i (beat),
      .pop_o  (punt_pop),
      .valid_o(m_punt_tvalid_o),
      .data_o (punt_beat),
      .last_o (punt_chosen_last),
      .ready_i(m_punt_tready_i)
  );

  assign m_punt_tdata_o = punt_beat.data;
  assign m_punt_tkeep_o = punt_beat.keep;
  assign m_punt_tlast_o = punt_chosen_last;

  always_comb begin
    m_punt_tuser_o        = '0;
    m_punt_tuser_o.length = punt_beat.user.length;
    m_punt_tuser_o.seq    = punt_beat.user.seq;
    m_punt_tuser_o.src    = punt_beat.src;
    m_punt_tuser_o.reason = punt_beat.user.reason;
    m_punt_tuser_o.error  = punt_beat.user.error;
  end

  // Pop each source for the stream it went to
  always_comb begin
    beat_pop = punt_pop;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      beat_pop[c] = beat_pop[c] || stream_pop[c][0];
      beat_pop[SRC_CPU] = beat_pop[SRC_CPU] || stream_pop[c][1];
    end
  end

  `DTX_ASSERT(deparsed_src_a, deparsed_q.valid |-> (write_src != 2'd3))
  `DTX_ASSERT(deparsed_fits_a,
              deparsed_q.valid |-> (deparsed_q.length <= (HDR_OFFSET_W + 1)'(HDR_MAX_BYTES)))
  `DTX_ASSERT(deparsed_within_reservation_a,
              deparsed_q.valid |-> (write_rows <= deparsed_q.reserved_rows))
  `DTX_ASSERT(one_pop_per_source_a, (stream_pop[0][1] && stream_pop[1][1]) == 1'b0)
  `DTX_ASSERT_STABLE(punt_stable_a, m_punt_tvalid_o, m_punt_tready_i, {
                     m_punt_tdata_o, m_punt_tkeep_o, m_punt_tlast_o, m_punt_tuser_o})

  `DTX_ASSERT(write_rows_bound_a, deparsed_q.valid |-> (write_rows <= HDR_ROWS_W'(HDR_ROWS)))

endmodule
