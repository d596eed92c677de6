// Output unit testbench, with the front ends as packet buffers

module tb_output;

  import dtx_pkg::*;

`ifdef EGRESS
  localparam build_e BUILD = BUILD_EGRESS;
`else
  localparam build_e BUILD = BUILD_INGRESS;
`endif
  localparam int unsigned HDR_BUFFER_ROWS = 64;

  typedef byte unsigned bytes_t[$];

  // One packet through the whole path, decided when the frame is made
  typedef struct {
    int unsigned src;
    bytes_t frame;
    bit error;
    bit out_channel;
    bit fail;
    int unsigned parse_end;
    int unsigned hdr_len;
    bytes_t header;
    bit drop;
    bit punt;
    reason_t reason;
    logic [15:0] trunc_len;
    logic [7:0] egress_port;
    logic [7:0] egress_queue;
    logic [7:0] mirror_session;
    // Filled at admission
    int unsigned seq;
    bit epoch;
    int unsigned reserved;
    bit overflow;
    int unsigned admit_cycle;
    int unsigned result_cycle;
    int unsigned tail_cycle;
    int unsigned deparse_cycle;
    bit result_sent;
    bit tail_seen;
    // Expected output
    bytes_t out;
    int unsigned dest;
  } packet_t;

  localparam int unsigned DEST_STREAM = 0;
  localparam int unsigned DEST_PUNT = 1;
  localparam int unsigned DEST_NONE = 2;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = !clk_i;

  // Front end inputs
  logic [NUM_SOURCES-1:0][AXIS_DATA_W-1:0] s_tdata;
  logic [NUM_SOURCES-1:0][BEAT_BYTES-1:0] s_tkeep;
  logic [NUM_SOURCES-1:0] s_tlast;
  fe_user_t [NUM_SOURCES-1:0] s_tuser;
  logic [NUM_SOURCES-1:0] s_tvalid;
  logic [NUM_SOURCES-1:0] s_tready;
  epoch_t epoch;
  context_take_t [NUM_SOURCES-1:0] context_take;
  logic [NUM_SOURCES-1:0] reorder_ready;
  logic [NUM_SOURCES-1:0] admit;
  epoch_t [NUM_SOURCES-1:0] admit_epoch;
  hdr_beat_t [NUM_SOURCES-1:0] hdr_beat;
  pkt_tail_t [NUM_SOURCES-1:0] tail;

  // Between the front ends and the output
  logic [NUM_SOURCES-1:0] buf_read;
  buffer_row_t [NUM_SOURCES-1:0] buf_read_row;
  logic [NUM_SOURCES-1:0][AXIS_DATA_W-1:0] buf_read_data;
  logic [NUM_SOURCES-1:0] buf_free;
  logic [NUM_SOURCES-1:0][BUFFER_ROW_W:0] buf_rows_used;
  logic [NUM_SOURCES-1:0] credit_ready;

  // Output inputs
  parse_result_t [NUM_SOURCES-1:0] result;
  bank_regs_t [1:0] bank_regs;
  deparsed_t deparsed;
  credit_return_t credit_return;

  // Output streams
  logic [NUM_CHANNELS-1:0][AXIS_DATA_W-1:0] m_tdata;
  logic [NUM_CHANNELS-1:0][BEAT_BYTES-1:0] m_tkeep;
  logic [NUM_CHANNELS-1:0] m_tlast;
  tm_user_t [NUM_CHANNELS-1:0] m_tuser;
  logic [NUM_CHANNELS-1:0] m_tvalid;
  logic [NUM_CHANNELS-1:0] m_tready;
  logic [AXIS_DATA_W-1:0] p_tdata;
  logic [BEAT_BYTES-1:0] p_tkeep;
  logic p_tlast;
  punt_user_t p_tuser;
  logic p_tvalid;
  logic p_tready;

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : gen_front_end
    dtx_front_end #(
        .SRC        (src_e'(s)),
        .BUFFER_ROWS((s == SRC_CPU) ? CPU_BUFFER_ROWS : CH_BUFFER_ROWS)
    ) u_front_end (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .s_tdata_i      (s_tdata[s]),
        .s_tkeep_i      (s_tkeep[s]),
        .s_tlast_i      (s_tlast[s]),
        .s_tuser_i      (s_tuser[s]),
        .s_tvalid_i     (s_tvalid[s]),
        .s_tready_o     (s_tready[s]),
        .enable_i       (1'b1),
        .epoch_i        (epoch),
        .frame_limit_i  (pkt_len_t'(MAX_FRAME_BYTES)),
        .context_ready_i(1'b1),
        .context_id_i   (context_t'(s)),
        .context_take_o (context_take[s]),
        .reorder_ready_i(reorder_ready[s]),
        .credit_ready_i (credit_ready[s]),
        .admit_o        (admit[s]),
        .admit_epoch_o  (admit_epoch[s]),
        .hdr_beat_o     (hdr_beat[s]),
        .tail_o         (tail[s]),
        .buf_read_i     (buf_read[s]),
        .buf_read_row_i (buf_read_row[s]),
        .buf_read_data_o(buf_read_data[s]),
        .buf_free_i     (buf_free[s]),
        .buf_rows_used_o(buf_rows_used[s])
    );
  end

  dtx_output #(
      .BUILD          (BUILD),
      .HDR_BUFFER_ROWS(HDR_BUFFER_ROWS)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .admit_i        (admit),
      .result_i       (result),
      .bank_regs_i    (bank_regs),
      .deparsed_i     (deparsed),
      .credit_return_i(credit_return),
      .credit_ready_o (credit_ready),
      .buf_read_o     (buf_read),
      .buf_read_row_o (buf_read_row),
      .buf_read_data_i(buf_read_data),
      .buf_free_o     (buf_free),
      .buf_rows_used_i(buf_rows_used),
      .m_tdata_o      (m_tdata),
      .m_tkeep_o      (m_tkeep),
      .m_tlast_o      (m_tlast),
      .m_tuser_o      (m_tuser),
      .m_tvalid_o     (m_tvalid),
      .m_tready_i     (m_tready),
      .m_punt_tdata_o (p_tdata),
      .m_punt_tkeep_o (p_tkeep),
      .m_punt_tlast_o (p_tlast),
      .m_punt_tuser_o (p_tuser),
      .m_punt_tvalid_o(p_tvalid),
      .m_punt_tready_i(p_tready)
  );

  // Test knobs
  string test_name;
  int unsigned seed;
  int errors = 0;
  int unsigned cycle = 0;
  int unsigned gap_percent[NUM_SOURCES] = '{10, 10, 10};
  int unsigned ready_percent[NUM_CHANNELS+1] = '{90, 90, 90};
  bit hold[NUM_CHANNELS+1] = '{0, 0, 0};
  int unsigned fail_percent = 10;
  int unsigned punt_percent = 10;
  int unsigned drop_percent = 10;
  int unsigned trunc_percent = 0;
  int unsigned big_header_percent = 20;
  int unsigned min_len = 60;
  int unsigned max_len = 1518;
  int unsigned deparse_delay = 20;
  bit fixed_shape = 1'b0;
  bit early_deparse = 1'b0;
  int unsigned shape_parse_end = 0;
  int unsigned shape_hdr_len = 0;

  // Coverage of cases the tests must reach
  int unsigned seen_out[3] = '{0, 0, 0};
  int unsigned seen_cpu_merged = 0;
  int unsigned seen_overflow = 0;
  int unsigned seen_trunc = 0;
  int unsigned seen_drop_out = 0;
  int unsigned seen_drop_none = 0;
  int unsigned seen_grow = 0;
  int unsigned seen_shrink = 0;
  int unsigned seen_credit_stall = 0;
  int unsigned max_cpu_bubbles = 0;
  int unsigned max_ch0_wait = 0;

  // Packets by stage
  packet_t pending[NUM_SOURCES][$];
  packet_t admitted[NUM_SOURCES][$];
  packet_t expect_stream[NUM_CHANNELS][2][$];
  packet_t expect_punt[NUM_SOURCES][$];
  int unsigned frames_left[NUM_SOURCES] = '{0, 0, 0};
  int unsigned in_flight[NUM_SOURCES] = '{0, 0, 0};
  int unsigned tails_owed[NUM_SOURCES] = '{0, 0, 0};

  function automatic void fail(string message);
    errors++;
    if (errors < 20) $display("[%0d] ERROR %s", cycle, message);
  endfunction

  function automatic int unsigned ceil64(int unsigned value);
    return (value + 63) / 64;
  endfunction

  // Decide everything about a packet from the specification
  function automatic packet_t make_packet(int unsigned src, int unsigned length);
    packet_t packet;
    packet.src = src;
    for (int unsigned i = 0; i < length; i++) packet.frame.push_back(byte'($urandom));
    packet.error = ($urandom_range(99) < 5);
    packet.out_channel = (src == SRC_CPU) ? 1'($urandom) : 1'(src);
    packet.fail = ($urandom_range(99) < fail_percent);
    packet.parse_end = 0;
    packet.hdr_len = 0;
    if (!packet.fail) begin
      int unsigned limit = (length < HDR_REGION_BYTES) ? length : HDR_REGION_BYTES;
      packet.parse_end = fixed_shape ? ((shape_parse_end > limit) ? limit : shape_parse_end) :
          $urandom_range(limit, 0);
      if (fixed_shape) packet.hdr_len = shape_hdr_len;
      else if ($urandom_range(99) < big_header_percent)
        packet.hdr_len = $urandom_range(HDR_MAX_BYTES, 0);
      else
        packet.hdr_len = $urandom_range(
            packet.parse_end + 40, (packet.parse_end > 40) ? packet.parse_end - 40 : 0
        );
      if (packet.hdr_len > HDR_MAX_BYTES) packet.hdr_len = HDR_MAX_BYTES;
    end
    for (int unsigned i = 0; i < packet.hdr_len; i++) packet.header.push_back(byte'($urandom));
    packet.punt   = ($urandom_range(99) < punt_percent);
    packet.drop   = !packet.punt && ($urandom_range(99) < drop_percent);
    packet.reason = packet.punt || packet.drop ? reason_t'($urandom_range(63, 32)) : RSN_NONE;
    if (packet.fail) begin
      packet.reason = RSN_NO_MATCH;
      packet.drop   = !packet.punt;
    end
    packet.trunc_len = ($urandom_range(99) < trunc_percent) ? 16'($urandom_range(length + 100, 1)) :
        '0;
    packet.egress_port = 8'($urandom);
    packet.egress_queue = 8'($urandom);
    packet.mirror_session = 8'($urandom);
    return packet;
  endfunction

  // Work out the reservation and the expected output at admission
  function automatic void finish_packet(ref packet_t packet);
    int unsigned growth = bank_regs[packet.epoch].hdr_growth;
    int unsigned used = ceil64(packet.hdr_len);
    int unsigned payload_start;
    packet.reserved = packet.fail ? 0 : ceil64(packet.parse_end + growth);
    if (packet.reserved > 5) packet.reserved = 5;
    packet.overflow = !packet.fail && (used > packet.reserved);
    if (packet.overflow) begin
      packet.hdr_len = 0;
      packet.header.delete();
      packet.drop   = 1'b1;
      packet.punt   = 1'b0;
      packet.reason = RSN_EMIT_OVERFLOW;
      seen_overflow++;
    end
    if (!packet.fail && !packet.overflow) begin
      if (packet.hdr_len > packet.parse_end) seen_grow++;
      if (packet.hdr_len < packet.parse_end) seen_shrink++;
    end
    payload_start = (packet.fail || packet.overflow) ? 0 : packet.parse_end;
    packet.out = packet.header;
    for (int unsigned i = payload_start; i < packet.frame.size(); i++)
    packet.out.push_back(packet.frame[i]);
    if (packet.punt) packet.dest = DEST_PUNT;
    else if (packet.drop && BUILD == BUILD_EGRESS) packet.dest = DEST_NONE;
    else packet.dest = DEST_STREAM;
    // Egress punts carry the bytes of their MAC stream, so they are cut as well
    if (BUILD == BUILD_EGRESS && packet.dest != DEST_NONE && packet.trunc_len != 0 &&
        packet.trunc_len < packet.out.size()) begin
      while (packet.out.size() > packet.trunc_len) void'(packet.out.pop_back());
      seen_trunc++;
    end
  endfunction

  // Drive the front end inputs
  packet_t driving[NUM_SOURCES];
  bit driving_valid[NUM_SOURCES] = '{0, 0, 0};
  int unsigned driving_beat[NUM_SOURCES] = '{0, 0, 0};
  packet_t driven[NUM_SOURCES][$];

  task automatic present(int unsigned s);
    int unsigned length = driving[s].frame.size();
    int unsigned first = driving_beat[s] * BEAT_BYTES;
    int unsigned count = (length - first > BEAT_BYTES) ? BEAT_BYTES : length - first;
    logic [AXIS_DATA_W-1:0] data = '0;
    for (int unsigned i = 0; i < count; i++) data[8*i+:8] = driving[s].frame[first+i];
    s_tdata[s] <= data;
    s_tkeep[s] <= (count == BEAT_BYTES) ? '1 : ((64'(1) << count) - 1);
    s_tlast[s] <= (first + count == length);
    s_tuser[s] <= '{
        out_channel: driving[s].out_channel,
        egress_port: driving[s].egress_port,
        egress_queue: driving[s].egress_queue,
        mirror_session: driving[s].mirror_session,
        error: (first + count == length) && driving[s].error
    };
    s_tvalid[s] <= 1'b1;
  endtask

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
        if (s_tvalid[s] && s_tready[s]) begin
          s_tvalid[s] <= 1'b0;
          driving_beat[s]++;
          if (driving_beat[s] * BEAT_BYTES >= driving[s].frame.size()) driving_valid[s] = 1'b0;
        end
        if (!(s_tvalid[s] && !s_tready[s])) begin
          if (!driving_valid[s] && pending[s].size() != 0) begin
            driving[s] = pending[s].pop_front();
            driving_valid[s] = 1'b1;
            driving_beat[s] = 0;
            driven[s].push_back(driving[s]);
          end
          if (driving_valid[s] && $urandom_range(99) >= gap_percent[s]) present(s);
        end
      end
    end
  end

  // Admission, parse results and tails
  int unsigned result_wait[NUM_SOURCES] = '{0, 0, 0};

  always @(posedge clk_i) begin
    cycle++;
    for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
      result[s] <= '0;
      if (rst_ni && admit[s]) begin
        automatic packet_t packet = driven[s].pop_front();
        packet.seq = context_take[s].seq;
        packet.epoch = epoch;
        packet.admit_cycle = cycle;
        finish_packet(packet);
        admitted[s].push_back(packet);
        in_flight[s]++;
      end
      if (rst_ni && tail[s].valid && tails_owed[s] != 0) begin
        tails_owed[s]--;
      end else if (rst_ni && tail[s].valid) begin
        automatic bit found = 1'b0;
        foreach (admitted[s][i]) begin
          if (!admitted[s][i].tail_seen && !found) begin
            admitted[s][i].tail_seen = 1'b1;
            admitted[s][i].tail_cycle = cycle;
            found = 1'b1;
            if (tail[s].length != admitted[s][i].frame.size()) fail("tail length");
          end
        end
      end
      // Send one parse result per source, in order, a few cycles after admission
      foreach (admitted[s][i]) begin
        if (!admitted[s][i].result_sent && cycle > admitted[s][i].admit_cycle + 3 && $urandom_range(
                99
            ) < 50) begin
          result[s].valid <= 1'b1;
          result[s].seq <= seq_t'(admitted[s][i].seq);
          result[s].epoch <= admitted[s][i].epoch;
          result[s].parse_end <= hdr_offset_t'(admitted[s][i].fail ? 0 : admitted[s][i].parse_end);
          result[s].fail <= admitted[s][i].fail;
          admitted[s][i].result_sent  = 1'b1;
          admitted[s][i].result_cycle = cycle;
          break;
        end
        if (!admitted[s][i].result_sent) break;
      end
      reorder_ready[s] <= (in_flight[s] < 31);
    end
  end

  // Deparse one packet per cycle, in order within a source
  int unsigned deparse_rr = 0;

  always @(posedge clk_i) begin
    deparsed <= '0;
    credit_return <= '0;
    if (rst_ni) begin
      for (int unsigned k = 0; k < NUM_SOURCES; k++) begin
        automatic int unsigned s = (deparse_rr + k) % NUM_SOURCES;
        if (admitted[s].size() != 0 && admitted[s][0].result_sent &&
            (early_deparse || (admitted[s][0].tail_seen && cycle > admitted[s][0].tail_cycle + 2)) &&
            cycle > admitted[s][0].result_cycle + deparse_delay) begin
          automatic packet_t packet = admitted[s].pop_front();
          automatic deparsed_t item = '0;
          automatic int unsigned used = ceil64(packet.hdr_len);
          item.valid = 1'b1;
          item.length = (HDR_OFFSET_W + 1)'(packet.hdr_len);
          item.reserved_rows = HDR_ROWS_W'(packet.reserved);
          for (int unsigned i = 0; i < packet.hdr_len; i++) item.bytes[i] = packet.header[i];
          item.meta.flags.src = 2'(s);
          item.meta.flags.epoch = packet.epoch;
          item.meta.flags.drop = packet.drop;
          item.meta.flags.punt = packet.punt;
          item.meta.flags.parse_fail = packet.fail;
          item.meta.flags.rx_error = packet.error;
          item.meta.reason = packet.reason;
          item.meta.out_channel = packet.out_channel;
          item.meta.parse_end = 16'((packet.fail || packet.overflow) ? 0 : packet.parse_end);
          item.meta.pkt_len = 16'(packet.frame.size());
          item.meta.trunc_len = packet.trunc_len;
          item.meta.seq = seq_t'(packet.seq);
          item.meta.timestamp = 32'(packet.admit_cycle);
          item.meta.egress_port = packet.egress_port;
          item.meta.egress_queue = packet.egress_queue;
          item.meta.mirror_session = packet.mirror_session;
          deparsed <= item;
          credit_return.valid <= 1'b1;
          credit_return.src <= src_e'(s);
          credit_return.rows <= HDR_ROWS_W'(packet.reserved - (packet.overflow ? 0 : used));
          packet.deparse_cycle = cycle;
          if (!packet.tail_seen) tails_owed[s]++;
          in_flight[s]--;
          if (packet.dest == DEST_STREAM) begin
            expect_stream[packet.out_channel][s==SRC_CPU].push_back(packet);
          end else if (packet.dest == DEST_PUNT) begin
            expect_punt[s].push_back(packet);
          end else begin
            seen_drop_none++;
          end
          deparse_rr = (s + 1) % NUM_SOURCES;
          break;
        end
      end
    end
  end

  // Output streams: collect packets and match them in order
  bytes_t got[NUM_CHANNELS+1];
  tm_user_t got_user_first[NUM_CHANNELS+1];
  punt_user_t got_punt_first;
  int unsigned got_bubbles[NUM_CHANNELS+1] = '{0, 0, 0};
  bit got_active[NUM_CHANNELS+1] = '{0, 0, 0};
  bit last_error[NUM_CHANNELS+1];

  function automatic bit same_bytes(bytes_t a, bytes_t b);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void check_user(packet_t packet, tm_user_t user, bit error);
    if (error !== packet.error) fail("error flag on the last beat");
    if (BUILD == BUILD_EGRESS) return;
    if (user.length !== 16'(packet.out.size())) fail("tuser length");
    if (user.seq !== seq_t'(packet.seq)) fail("tuser seq");
    if (user.epoch !== packet.epoch) fail("tuser epoch");
    if (user.egress_port !== packet.egress_port) fail("tuser egress port");
    if (user.egress_queue !== packet.egress_queue) fail("tuser egress queue");
    if (user.mirror_session !== packet.mirror_session) fail("tuser mirror session");
    if (user.drop !== packet.drop) fail("tuser drop");
    if (user.reason !== packet.reason) fail("tuser reason");
    if (user.timestamp !== 32'(packet.admit_cycle)) fail("tuser timestamp");
  endfunction

  task automatic take_stream_packet(int unsigned c);
    bit matched = 1'b0;
    for (int unsigned from_cpu = 0; from_cpu < 2 && !matched; from_cpu++) begin
      if (expect_stream[c][from_cpu].size() != 0 && same_bytes(
              got[c], expect_stream[c][from_cpu][0].out
          )) begin
        automatic packet_t packet = expect_stream[c][from_cpu].pop_front();
        matched = 1'b1;
        check_user(packet, got_user_first[c], last_error[c]);
        seen_out[c]++;
        if (packet.drop) seen_drop_out++;
        if (from_cpu != 0) begin
          seen_cpu_merged++;
          if (got_bubbles[c] > max_cpu_bubbles) max_cpu_bubbles = got_bubbles[c];
        end
      end
    end
    if (!matched) begin
      fail($sformatf(
           "stream %0d: packet of %0d bytes matches no expected head (%0d, %0d waiting)",
           c,
           got[c].size(),
           expect_stream[c][0].size(),
           expect_stream[c][1].size()
           ));
      if (expect_stream[c][0].size() != 0) begin
        automatic packet_t head = expect_stream[c][0][0];
        $display("  channel head: len %0d parse_end %0d hdr %0d fail %0d trunc %0d",
                 head.out.size(), head.parse_end, head.hdr_len, head.fail, head.trunc_len);
        foreach (got[c][i]) begin
          if (i < head.out.size() && got[c][i] != head.out[i]) begin
            $display("  first difference at byte %0d", i);
            break;
          end
        end
      end
    end
  endtask

  task automatic take_punt_packet();
    int unsigned s = got_punt_first.src;
    if (s >= NUM_SOURCES || expect_punt[s].size() == 0) begin
      fail($sformatf("unexpected punt from source %0d", s));
    end else if (!same_bytes(got[NUM_CHANNELS], expect_punt[s][0].out)) begin
      fail($sformatf("punt from source %0d differs from the expected head", s));
      void'(expect_punt[s].pop_front());
    end else begin
      automatic packet_t packet = expect_punt[s].pop_front();
      if (got_punt_first.seq !== seq_t'(packet.seq)) fail("punt seq");
      if (got_punt_first.reason !== packet.reason) fail("punt reason");
      if (got_punt_first.length !== 16'(packet.out.size())) fail("punt length");
      if (last_error[NUM_CHANNELS] !== packet.error) fail("punt error flag");
      seen_out[NUM_CHANNELS]++;
    end
  endtask

  // Check one beat and the stream protocol
  task automatic monitor_beat(int unsigned o, logic valid, logic ready,
                              logic [AXIS_DATA_W-1:0] data, logic [BEAT_BYTES-1:0] keep, logic last,
                              logic error);
    if (valid && ready) begin
      int unsigned count = 0;
      for (int i = 0; i < BEAT_BYTES; i++) if (keep[i]) count++;
      if (keep != ((count == BEAT_BYTES) ? '1 : ((64'(1) << count) - 1)))
        fail("tkeep not contiguous");
      if (!last && count != BEAT_BYTES) fail("short beat before the last");
      for (int unsigned i = 0; i < count; i++) got[o].push_back(data[8*i+:8]);
      got_active[o] = !last;
      last_error[o] = error;
    end else if (got_active[o] && !valid) begin
      got_bubbles[o]++;
    end
  endtask

  logic [NUM_CHANNELS:0][AXIS_DATA_W-1:0] prev_data;
  logic [NUM_CHANNELS:0] prev_stalled;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (prev_stalled[c] && (!m_tvalid[c] || m_tdata[c] != prev_data[c]))
          fail("stream payload changed while stalled");
        if (m_tvalid[c] && m_tready[c] && !got_active[c]) begin
          got[c].delete();
          got_user_first[c] = m_tuser[c];
          got_bubbles[c] = 0;
        end
        monitor_beat(c, m_tvalid[c], m_tready[c], m_tdata[c], m_tkeep[c], m_tlast[c],
                     m_tuser[c].error);
        if (m_tvalid[c] && m_tready[c] && m_tlast[c]) take_stream_packet(c);
        prev_stalled[c] = m_tvalid[c] && !m_tready[c];
        prev_data[c] = m_tdata[c];
      end
      if (prev_stalled[NUM_CHANNELS] && (!p_tvalid || p_tdata != prev_data[NUM_CHANNELS]))
        fail("punt payload changed while stalled");
      if (p_tvalid && p_tready && !got_active[NUM_CHANNELS]) begin
        got[NUM_CHANNELS].delete();
        got_punt_first = p_tuser;
      end
      monitor_beat(NUM_CHANNELS, p_tvalid, p_tready, p_tdata, p_tkeep, p_tlast, p_tuser.error);
      if (p_tvalid && p_tready && p_tlast) take_punt_packet();
      prev_stalled[NUM_CHANNELS] = p_tvalid && !p_tready;
      prev_data[NUM_CHANNELS] = p_tdata;

      // Channel 0 packets must not wait behind a CPU packet that is still arriving
      if (expect_stream[0][0].size() != 0 && m_tready[0]) begin
        automatic int unsigned wait_cycles = cycle - expect_stream[0][0][0].deparse_cycle;
        if (wait_cycles > max_ch0_wait) max_ch0_wait = wait_cycles;
      end
      for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
        if (!credit_ready[s] && s_tvalid[s]) seen_credit_stall++;
      end
    end

    // Apply backpressure
    for (int unsigned o = 0; o <= NUM_CHANNELS; o++) begin
      automatic logic ready = !hold[o] && ($urandom_range(99) < ready_percent[o]);
      if (o < NUM_CHANNELS) m_tready[o] <= ready;
      else p_tready <= ready;
    end
  end

  task automatic add_frames(int unsigned s, int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      pending[s].push_back(make_packet(s, $urandom_range(max_len, min_len)));
    end
  endtask

  function automatic int unsigned outstanding();
    int unsigned total = 0;
    for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
      total += pending[s].size() + admitted[s].size() + driven[s].size() + expect_punt[s].size();
      total += driving_valid[s];
    end
    for (int unsigned c = 0; c < NUM_CHANNELS; c++)
    total += expect_stream[c][0].size() + expect_stream[c][1].size();
    return total;
  endfunction

  task automatic drain(int unsigned limit);
    int unsigned waited = 0;
    while (outstanding() != 0 && waited < limit) begin
      @(posedge clk_i);
      waited++;
    end
    if (waited >= limit) begin
      fail($sformatf("traffic did not drain, %0d packets outstanding", outstanding()));
      for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
        $display("  source %0d: pending %0d driven %0d admitted %0d punt %0d", s,
                 pending[s].size(), driven[s].size(), admitted[s].size(), expect_punt[s].size());
      end
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        $display("  stream %0d: channel %0d cpu %0d", c, expect_stream[c][0].size(),
                 expect_stream[c][1].size());
      end
    end
    // Every buffer row and header credit must come back, rows at one free per cycle
    waited = 0;
    while (buf_rows_used != '0 && waited < 2000) begin
      @(posedge clk_i);
      waited++;
    end
    repeat (10) @(posedge clk_i);
    for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
      if (buf_rows_used[s] != 0)
        fail($sformatf("source %0d holds %0d buffer rows", s, buf_rows_used[s]));
    end
    if (u_dut.gen_source[0].u_credit.free_o != HDR_BUFFER_ROWS ||
        u_dut.gen_source[1].u_credit.free_o != HDR_BUFFER_ROWS ||
        u_dut.gen_source[2].u_credit.free_o != HDR_BUFFER_ROWS) begin
      fail("header credits not all returned");
    end
  endtask

  task automatic require(string name, int unsigned count);
    if (count == 0) fail($sformatf("case not reached: %s", name));
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "realign";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("output test %s (%s build) seed %0d", test_name,
             BUILD == BUILD_EGRESS ? "egress" : "ingress", seed);

    s_tvalid = '0;
    s_tdata = '0;
    s_tkeep = '0;
    s_tlast = '0;
    s_tuser = '0;
    epoch = 1'b0;
    reorder_ready = '1;
    result = '0;
    deparsed = '0;
    credit_return = '0;
    m_tready = '0;
    p_tready = 1'b0;
    prev_stalled = '0;
    bank_regs = '0;
    bank_regs[0].hdr_growth = hdr_offset_t'(320);
    bank_regs[1].hdr_growth = hdr_offset_t'(64);

    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk_i);

    case (test_name)
      "realign": begin
        // Sweep header lengths and parse ends across row boundaries
        int unsigned ends[8] = '{0, 1, 14, 63, 64, 65, 200, 256};
        int unsigned lens[9] = '{0, 1, 14, 42, 63, 64, 65, 130, 320};
        fail_percent = 0;
        punt_percent = 0;
        drop_percent = 0;
        fixed_shape  = 1'b1;
        foreach (ends[i]) begin
          foreach (lens[j]) begin
            shape_parse_end = ends[i];
            shape_hdr_len   = lens[j];
            for (int s = 0; s < NUM_SOURCES; s++) begin
              pending[s].push_back(make_packet(s, $urandom_range(300, 60)));
              pending[s].push_back(make_packet(s, $urandom_range(1518, 257)));
              pending[s].push_back(make_packet(
                                   s, shape_parse_end + 1 > 60 ? shape_parse_end + 1 : 60));
            end
          end
        end
        drain(400000);
        fixed_shape = 1'b0;
        for (int s = 0; s < NUM_SOURCES; s++) add_frames(s, 300);
        drain(400000);
        require("header grown", seen_grow);
        require("header shrunk", seen_shrink);
      end
      "credits": begin
        // Growth too small for some headers, so those are emit overflows
        bank_regs[0].hdr_growth = hdr_offset_t'(8);
        bank_regs[1].hdr_growth = hdr_offset_t'(0);
        big_header_percent = 40;
        deparse_delay = 60;
        fork
          begin
            for (int i = 0; i < 3000; i++) begin
              @(posedge clk_i);
              if ($urandom_range(99) < 2) epoch <= !epoch;
            end
          end
        join_none
        min_len = 60;
        max_len = 300;
        for (int s = 0; s < NUM_SOURCES; s++) add_frames(s, 400);
        drain(400000);
        require("emit overflow", seen_overflow);
        require("credit stall", seen_credit_stall);
      end
      "backpressure": begin
        // Hold each output in turn for thousands of cycles
        for (int s = 0; s < NUM_SOURCES; s++) add_frames(s, 600);
        punt_percent = 15;
        for (int o = 0; o <= NUM_CHANNELS; o++) begin
          hold[o] = 1'b1;
          repeat (4000) @(posedge clk_i);
          hold[o] = 1'b0;
          repeat (500) @(posedge clk_i);
        end
        hold = '{1, 1, 1};
        repeat (3000) @(posedge clk_i);
        hold = '{0, 0, 0};
        drain(600000);
        require("channel 0 packets", seen_out[0]);
        require("channel 1 packets", seen_out[1]);
        require("punted packets", seen_out[2]);
        require("credit stall", seen_credit_stall);
      end
      "cpu_merge": begin
        // Slow CPU injection into channel 0 while channel 0 runs at full rate, with headers
        // arriving before the tails so that only store-and-forward keeps channel 0 moving
        early_deparse = 1'b1;
        gap_percent   = '{0, 50, 95};
        ready_percent = '{100, 100, 100};
        punt_percent  = 0;
        drop_percent  = 0;
        fail_percent  = 0;
        for (int i = 0; i < 40; i++) begin
          automatic packet_t packet = make_packet(SRC_CPU, $urandom_range(1518, 1000));
          packet.out_channel = 1'b0;
          pending[SRC_CPU].push_back(packet);
        end
        min_len = 60;
        max_len = 200;
        add_frames(0, 3000);
        add_frames(1, 300);
        drain(600000);
        require("merged CPU packets", seen_cpu_merged);
        if (max_cpu_bubbles > 4)
          fail($sformatf("CPU packet stalled channel 0 for %0d cycles", max_cpu_bubbles));
        if (max_ch0_wait > 120) fail($sformatf("channel 0 packet waited %0d cycles", max_ch0_wait));
        $display("longest CPU bubble %0d, longest channel 0 wait %0d", max_cpu_bubbles,
                 max_ch0_wait);
      end
      "punt_drop": begin
        early_deparse = 1'b1;
        punt_percent  = 30;
        drop_percent  = 30;
        fail_percent  = 20;
        for (int s = 0; s < NUM_SOURCES; s++) add_frames(s, 300);
        drain(400000);
        require("punted packets", seen_out[2]);
        if (BUILD == BUILD_EGRESS) require("dropped packets discarded", seen_drop_none);
        else require("dropped packets delivered", seen_drop_out);
      end
      "trunc": begin
        trunc_percent = 50;
        for (int s = 0; s < NUM_SOURCES; s++) add_frames(s, 300);
        drain(400000);
        if (BUILD == BUILD_EGRESS) require("truncation", seen_trunc);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("output test %s: stream 0 %0d, stream 1 %0d, punt %0d, errors %0d", test_name,
             seen_out[0], seen_out[1], seen_out[2], errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
