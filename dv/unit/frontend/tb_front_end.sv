// Front end unit testbench

module tb_front_end;

  import dtx_pkg::*;

  localparam int unsigned ROWS = CH_BUFFER_ROWS;
  localparam src_e SRC = SRC_CH1;

  typedef byte unsigned bytes_t[$];

  // Expected packet, written from the frame and the admission inputs
  typedef struct {
    int unsigned seq;
    bit epoch;
    int unsigned context_id;
    int unsigned length;
    int unsigned stored_beats;
    bit runt;
    bit oversize;
    bit rx_error;
    fe_user_t user;
    bytes_t data;
  } expect_t;

  typedef struct {
    bytes_t data;
    bit error;
    fe_user_t user;
  } frame_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  logic [AXIS_DATA_W-1:0] s_tdata;
  logic [BEAT_BYTES-1:0] s_tkeep;
  logic s_tlast;
  fe_user_t s_tuser;
  logic s_tvalid;
  logic s_tready;
  logic enable;
  epoch_t epoch;
  pkt_len_t frame_limit;
  logic context_ready;
  context_t context_id;
  context_take_t context_take;
  logic reorder_ready;
  logic credit_ready;
  logic admit;
  epoch_t admit_epoch;
  hdr_beat_t hdr_beat;
  pkt_tail_t tail;
  logic buf_read;
  buffer_row_t buf_read_row;
  logic [AXIS_DATA_W-1:0] buf_read_data;
  logic buf_free;
  logic [BUFFER_ROW_W:0] buf_rows_used;

  always #5 clk_i = !clk_i;

  dtx_front_end #(
      .SRC        (SRC),
      .BUFFER_ROWS(ROWS)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_tdata_i      (s_tdata),
      .s_tkeep_i      (s_tkeep),
      .s_tlast_i      (s_tlast),
      .s_tuser_i      (s_tuser),
      .s_tvalid_i     (s_tvalid),
      .s_tready_o     (s_tready),
      .enable_i       (enable),
      .epoch_i        (epoch),
      .frame_limit_i  (frame_limit),
      .context_ready_i(context_ready),
      .context_id_i   (context_id),
      .context_take_o (context_take),
      .reorder_ready_i(reorder_ready),
      .credit_ready_i (credit_ready),
      .admit_o        (admit),
      .admit_epoch_o  (admit_epoch),
      .hdr_beat_o     (hdr_beat),
      .tail_o         (tail),
      .buf_read_i     (buf_read),
      .buf_read_row_i (buf_read_row),
      .buf_read_data_o(buf_read_data),
      .buf_free_i     (buf_free),
      .buf_rows_used_o(buf_rows_used)
  );

  // Test controls
  string test_name;
  int unsigned seed;
  int errors = 0;
  int unsigned cond_percent = 100;
  int unsigned gap_percent = 20;
  int unsigned read_percent = 90;
  bit reader_on = 1'b1;
  bit hold_in_reset = 1'b0;
  bit restart_frame = 1'b0;
  int unsigned cycle = 0;
  int unsigned cycles_since_reset = 0;

  // Coverage of the cases each test must reach
  int unsigned seen_packets = 0;
  int unsigned seen_full_stall = 0;
  int unsigned seen_cut = 0;
  int unsigned seen_discard = 0;
  int unsigned seen_runt = 0;
  int unsigned seen_error = 0;
  int unsigned seen_refused = 0;
  int unsigned seen_seq_wrap = 0;
  int unsigned seen_reset_mid = 0;
  int unsigned seen_first_cycle_beat = 0;

  // Frames to send and packets expected
  frame_t frames[$];
  expect_t expect_take[$];
  expect_t expect_hdr[$];
  expect_t expect_tail[$];
  expect_t expect_read[$];

  // Driver state
  frame_t cur_frame;
  bit frame_active = 1'b0;
  int unsigned beat_index = 0;

  // Reference state
  int unsigned next_seq = 0;
  bit model_in_packet = 1'b0;
  bit model_discard = 1'b0;
  int unsigned model_rows = 0;
  int unsigned model_limit = MAX_FRAME_BYTES;
  expect_t model_packet;
  int unsigned hdr_beats_seen = 0;

  function automatic void fail(string message);
    errors++;
    if (errors < 20) $display("[%0d] ERROR %s", cycle, message);
  endfunction

  function automatic int unsigned clamp_limit(int unsigned value);
    if (value < BEAT_BYTES) return BEAT_BYTES;
    if (value > MAX_FRAME_BYTES) return MAX_FRAME_BYTES;
    return value;
  endfunction

  function automatic frame_t make_frame(int unsigned length, bit error);
    frame_t frame;
    for (int unsigned i = 0; i < length; i++) frame.data.push_back(byte'($urandom));
    frame.error = error;
    frame.user = fe_user_t'($urandom);
    frame.user.error = error;
    return frame;
  endfunction

  // Drive the input stream
  task automatic present_beat();
    int unsigned length = cur_frame.data.size();
    int unsigned first = beat_index * BEAT_BYTES;
    int unsigned count = (length - first > BEAT_BYTES) ? BEAT_BYTES : length - first;
    logic [AXIS_DATA_W-1:0] data;
    for (int i = 0; i < AXIS_DATA_W / 32; i++) data[32*i+:32] = $urandom;
    for (int unsigned i = 0; i < count; i++) data[8*i+:8] = cur_frame.data[first+i];
    s_tdata  <= data;
    s_tkeep  <= (count == BEAT_BYTES) ? '1 : ((64'(1) << count) - 1);
    s_tlast  <= (first + count == length);
    s_tuser  <= (first + count == length) ? cur_frame.user : (cur_frame.user & ~fe_user_t'(1));
    s_tvalid <= 1'b1;
  endtask

  task automatic next_frame();
    frame_active = 1'b0;
    if (frames.size() != 0) begin
      cur_frame = frames.pop_front();
      frame_active = 1'b1;
      beat_index = 0;
    end
  endtask

  // Accept a beat into the reference model
  task automatic model_accept();
    int unsigned length = cur_frame.data.size();
    int unsigned beats = (length + BEAT_BYTES - 1) / BEAT_BYTES;
    if (!model_in_packet && !model_discard) begin
      int unsigned stored;
      model_limit = clamp_limit(frame_limit);
      stored = (length > model_limit) ? model_limit : length;
      model_packet.data.delete();
      model_packet.seq = next_seq;
      model_packet.epoch = epoch;
      model_packet.context_id = context_id;
      model_packet.length = stored;
      model_packet.stored_beats = (stored + BEAT_BYTES - 1) / BEAT_BYTES;
      model_packet.runt = stored < RUNT_BYTES;
      model_packet.oversize = length > model_limit;
      model_packet.rx_error = (length > model_limit) || cur_frame.error;
      model_packet.user = cur_frame.user;
      for (int unsigned i = 0; i < stored; i++) model_packet.data.push_back(cur_frame.data[i]);
      next_seq = (next_seq + 1) % 65536;
      if (next_seq == 0) seen_seq_wrap++;
      expect_take.push_back(model_packet);
      model_in_packet = 1'b1;
      if (cycles_since_reset <= 2) seen_first_cycle_beat++;
    end
    if (model_in_packet) begin
      model_rows++;
      if (beat_index + 1 == model_packet.stored_beats) begin
        model_in_packet = 1'b0;
        model_discard   = (beat_index + 1 != beats);
        if (model_packet.oversize) seen_cut++;
        if (model_packet.runt) seen_runt++;
        if (cur_frame.error && !model_packet.oversize) seen_error++;
        expect_tail.push_back(model_packet);
        expect_read.push_back(model_packet);
        seen_packets++;
      end
      if (beat_index < HDR_REGION_BEATS) begin
        expect_hdr.push_back(model_packet);
      end
    end else if (model_discard) begin
      seen_discard++;
      if (beat_index + 1 == beats) model_discard = 1'b0;
    end
  endtask

  // Clear the reference at reset
  task automatic model_reset();
    next_seq = 0;
    model_in_packet = 1'b0;
    model_discard = 1'b0;
    model_rows = 0;
    expect_take.delete();
    expect_hdr.delete();
    expect_tail.delete();
    expect_read.delete();
  endtask

  // Buffer reader, standing in for the output unit
  int unsigned read_ptr = 0;
  int unsigned read_row_of_packet = 0;
  bit read_pending = 1'b0;
  expect_t read_packet;
  int unsigned read_pending_row = 0;
  bytes_t read_pending_bytes;
  bit read_packet_valid = 1'b0;
  bit read_check = 1'b0;
  int unsigned read_check_row = 0;
  bytes_t read_check_bytes;

  always @(posedge clk_i) begin
    cycle++;
    cycles_since_reset++;
    buf_read <= 1'b0;
    buf_free <= 1'b0;
    if (!rst_ni) begin
      cycles_since_reset = 0;
      read_ptr = 0;
      read_pending = 1'b0;
      read_check = 1'b0;
      read_packet_valid = 1'b0;
      if (s_tready !== 1'b0) fail("tready high in reset");
      if (hold_in_reset && s_tvalid && model_in_packet) seen_reset_mid++;
      model_reset();
      if (restart_frame) begin
        restart_frame = 1'b0;
        next_frame();
        if (frame_active) present_beat();
      end else if (!hold_in_reset) begin
        s_tvalid <= 1'b0;
      end
    end else begin
      // Check read data two edges after the request, then free the row
      if (read_check) begin
        for (int unsigned i = 0; i < read_check_bytes.size(); i++) begin
          if (buf_read_data[8*i+:8] !== read_check_bytes[i]) begin
            fail($sformatf(
                 "buffer row %0d byte %0d: got %02x expected %02x",
                 read_check_row,
                 i,
                 buf_read_data[8*i+:8],
                 read_check_bytes[i]
                 ));
            break;
          end
        end
        buf_free <= 1'b1;
        read_check = 1'b0;
      end
      if (read_pending) begin
        read_check = 1'b1;
        read_check_row = read_pending_row;
        read_check_bytes = read_pending_bytes;
        read_pending = 1'b0;
      end

      // Rows used must follow the reference
      if (buf_rows_used !== (BUFFER_ROW_W + 1)'(model_rows)) begin
        fail($sformatf("rows used %0d expected %0d", buf_rows_used, model_rows));
      end

      // Check tready against the rule
      begin
        automatic
        bit
        ok = enable && context_ready && reorder_ready && credit_ready && (model_rows < ROWS);
        if (model_discard) begin
          if (s_tready !== 1'b1) fail("tready low while discarding");
        end else if (model_in_packet) begin
          if (s_tready !== (model_rows < ROWS))
            fail("tready within packet differs from buffer space");
          if (!s_tready && s_tvalid) seen_full_stall++;
        end else begin
          if (s_tready === 1'b1 && !ok)
            fail($sformatf(
                 "tready high while admission is not allowed en%0d c%0d r%0d cr%0d rows%0d",
                 enable,
                 context_ready,
                 reorder_ready,
                 credit_ready,
                 model_rows
                 ));
          if (s_tready !== 1'b1 && ok && cycles_since_reset > 1)
            fail("tready low while admission is allowed");
          if (!ok && s_tvalid) seen_refused++;
        end
      end

      // Count the free that the front end takes at this edge
      if (buf_free) model_rows--;

      // Check admission outputs
      if (s_tvalid && s_tready && !model_in_packet && !model_discard) begin
        if (!context_take.valid || !admit) fail("no context take at admitted start");
      end else if (context_take.valid || admit) begin
        fail("context take without an admitted start");
      end

      // Accept the beat
      if (s_tvalid && s_tready) begin
        if (!model_in_packet && !model_discard) begin
          if (context_take.seq !== seq_t'(next_seq)) fail("context take seq");
          if (context_take.epoch !== epoch || admit_epoch !== epoch) fail("admission epoch");
          if (context_take.context_id !== context_id) fail("context id");
        end
        model_accept();
        beat_index++;
        s_tvalid <= 1'b0;
        if (beat_index * BEAT_BYTES >= cur_frame.data.size()) begin
          next_frame();
        end
      end

      // Offer the next beat
      if (!(s_tvalid && !s_tready)) begin
        if (!frame_active) next_frame();
        if (frame_active && ($urandom_range(99) >= gap_percent)) present_beat();
      end

      // Read one row of the oldest complete packet
      if (!read_packet_valid && expect_read.size() != 0) begin
        read_packet = expect_read.pop_front();
        read_packet_valid = 1'b1;
        read_row_of_packet = 0;
      end
      if (reader_on && read_packet_valid && ($urandom_range(99) < read_percent)) begin
        automatic int unsigned first = read_row_of_packet * BEAT_BYTES;
        read_pending_bytes.delete();
        for (int unsigned i = first; i < first + BEAT_BYTES && i < read_packet.length; i++) begin
          read_pending_bytes.push_back(read_packet.data[i]);
        end
        buf_read <= 1'b1;
        buf_read_row <= buffer_row_t'(read_ptr);
        read_pending_row = read_ptr;
        read_pending = 1'b1;
        read_ptr = (read_ptr + 1) % ROWS;
        read_row_of_packet++;
        if (read_row_of_packet == read_packet.stored_beats) read_packet_valid = 1'b0;
      end
    end

    // Vary the admission inputs
    context_ready <= ($urandom_range(99) < cond_percent);
    reorder_ready <= ($urandom_range(99) < cond_percent);
    credit_ready  <= ($urandom_range(99) < cond_percent);
    context_id    <= context_t'($urandom_range(NUM_CONTEXTS - 1));
    if ($urandom_range(99) < 2) epoch <= !epoch;
  end

  // Header beat copies
  always @(posedge clk_i) begin
    if (rst_ni && hdr_beat.valid) begin
      if (expect_hdr.size() == 0) begin
        fail("unexpected header beat");
      end else begin
        automatic expect_t packet = expect_hdr[0];
        automatic int unsigned first = hdr_beats_seen * BEAT_BYTES;
        automatic
        int unsigned
        count = (packet.length - first > BEAT_BYTES) ? BEAT_BYTES : packet.length - first;
        if (hdr_beat.seq !== seq_t'(packet.seq)) fail("header beat seq");
        if (hdr_beat.context_id !== context_t'(packet.context_id)) fail("header beat context");
        if (hdr_beat.src !== SRC) fail("header beat source");
        if (hdr_beat.beat !== 2'(hdr_beats_seen)) fail("header beat index");
        if (hdr_beat.bytes !== BEAT_BYTES_W'(count)) fail("header beat byte count");
        if (hdr_beat.last !== (hdr_beats_seen + 1 == packet.stored_beats)) fail("header beat last");
        for (int unsigned i = 0; i < count; i++) begin
          if (hdr_beat.data[8*i+:8] !== packet.data[first+i]) begin
            fail($sformatf("header beat %0d byte %0d", hdr_beats_seen, i));
            break;
          end
        end
        void'(expect_hdr.pop_front());
        hdr_beats_seen++;
        if (hdr_beats_seen == packet.stored_beats || hdr_beats_seen == HDR_REGION_BEATS) begin
          hdr_beats_seen = 0;
        end
      end
    end
    if (!rst_ni) hdr_beats_seen = 0;
  end

  // Tails
  always @(posedge clk_i) begin
    if (rst_ni && tail.valid) begin
      if (expect_tail.size() == 0) begin
        fail("unexpected tail");
      end else begin
        automatic expect_t packet = expect_tail.pop_front();
        if (tail.seq !== seq_t'(packet.seq)) fail("tail seq");
        if (tail.length !== pkt_len_t'(packet.length))
          fail($sformatf("tail length %0d expected %0d", tail.length, packet.length));
        if (tail.runt !== packet.runt) fail("tail runt");
        if (tail.oversize !== packet.oversize) fail("tail oversize");
        if (tail.rx_error !== packet.rx_error) fail("tail rx_error");
        if (tail.out_channel !== SRC[0]) fail("tail out channel");
        if (tail.egress_port !== packet.user.egress_port) fail("tail egress port");
        if (tail.egress_queue !== packet.user.egress_queue) fail("tail egress queue");
        if (tail.mirror_session !== packet.user.mirror_session) fail("tail mirror session");
      end
    end
  end

  task automatic wait_idle(int unsigned limit);
    int unsigned waited = 0;
    while ((frames.size() != 0 || frame_active || expect_tail.size() != 0 ||
            expect_read.size() != 0 || read_packet_valid || read_pending || read_check ||
            model_rows != 0) && waited < limit) begin
      @(posedge clk_i);
      waited++;
    end
    if (waited >= limit) fail("traffic did not drain");
  endtask

  task automatic add_random_frames(int unsigned count, int unsigned min_len, int unsigned max_len,
                                   int unsigned error_percent);
    for (int unsigned i = 0; i < count; i++) begin
      frames.push_back(make_frame(
                       $urandom_range(max_len, min_len), $urandom_range(99) < error_percent));
    end
  endtask

  task automatic require(string name, int unsigned count);
    if (count == 0) fail($sformatf("case not reached: %s", name));
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("front end test %s seed %0d", test_name, seed);

    // Drive an edge into reset at time zero, because the flops start from random values
    rst_ni = 1'b0;

    s_tvalid = 1'b0;
    s_tdata = '0;
    s_tkeep = '0;
    s_tlast = 1'b0;
    s_tuser = '0;
    enable = 1'b1;
    epoch = 1'b0;
    frame_limit = pkt_len_t'(MAX_FRAME_BYTES);
    context_ready = 1'b1;
    context_id = '0;
    reorder_ready = 1'b1;
    credit_ready = 1'b1;
    buf_read = 1'b0;
    buf_read_row = '0;
    buf_free = 1'b0;

    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;

    case (test_name)
      "basic": begin
        add_random_frames(300, 14, 1518, 0);
        wait_idle(200000);
        require("packets", seen_packets);
      end
      "admission": begin
        cond_percent = 70;
        fork
          begin
            for (int i = 0; i < 4000; i++) begin
              @(posedge clk_i);
              if ($urandom_range(99) < 5) enable <= !enable;
            end
            enable <= 1'b1;
          end
        join_none
        add_random_frames(400, 14, 300, 5);
        wait_idle(400000);
        require("refused starts", seen_refused);
        require("packets", seen_packets);
      end
      "sequence": begin
        gap_percent  = 0;
        read_percent = 100;
        for (int i = 0; i < 66000; i++) frames.push_back(make_frame(BEAT_BYTES, 1'b0));
        wait_idle(400000);
        require("sequence wrap", seen_seq_wrap);
      end
      "buffer_full": begin
        reader_on   = 1'b0;
        gap_percent = 0;
        add_random_frames(8, 8000, 9216, 0);
        repeat (3000) @(posedge clk_i);
        reader_on = 1'b1;
        read_percent = 30;
        wait_idle(400000);
        require("full stall", seen_full_stall);
      end
      "runt": begin
        for (int unsigned length = 1; length <= 20; length++) begin
          frames.push_back(make_frame(length, 1'b0));
          frames.push_back(make_frame(length, 1'b1));
        end
        wait_idle(100000);
        require("runt", seen_runt);
      end
      "oversize_default": begin
        for (int i = 0; i < 12; i++) begin
          frames.push_back(make_frame($urandom_range(10000, 9217), i % 2));
          frames.push_back(make_frame($urandom_range(9216, 9000), 1'b0));
        end
        frames.push_back(make_frame(9216, 1'b0));
        frames.push_back(make_frame(9217, 1'b0));
        frames.push_back(make_frame(9280, 1'b0));
        frames.push_back(make_frame(9281, 1'b1));
        wait_idle(400000);
        require("cut", seen_cut);
        require("discard", seen_discard);
      end
      "oversize_small": begin
        int unsigned limits[6] = '{128, 100, 200, 65, 10, 1518};
        foreach (limits[i]) begin
          frame_limit <= pkt_len_t'(limits[i]);
          @(posedge clk_i);
          for (int j = 0; j < 20; j++) begin
            frames.push_back(make_frame($urandom_range(clamp_limit(limits[i]) + 200, 14), j % 3 == 0
                             ));
          end
          frames.push_back(make_frame(clamp_limit(limits[i]), 1'b0));
          frames.push_back(make_frame(clamp_limit(limits[i]) + 1, 1'b0));
          wait_idle(100000);
        end
        // Change the limit while frames run, so each frame keeps the limit of its start
        fork
          begin
            for (int i = 0; i < 3000; i++) begin
              @(posedge clk_i);
              if ($urandom_range(99) < 3) frame_limit <= pkt_len_t'($urandom_range(400, 60));
            end
          end
        join_none
        add_random_frames(200, 14, 500, 10);
        wait_idle(200000);
        require("cut", seen_cut);
        require("discard", seen_discard);
      end
      "error_flag": begin
        add_random_frames(300, 14, 700, 50);
        wait_idle(200000);
        require("error", seen_error);
      end
      "reset": begin
        for (int round = 0; round < 6; round++) begin
          add_random_frames(30, 100, 600, 10);
          // Wait for a frame in mid-packet
          do @(posedge clk_i); while (!(model_in_packet && s_tvalid));
          hold_in_reset = 1'b1;
          rst_ni <= 1'b0;
          repeat ($urandom_range(6, 2)) @(posedge clk_i);
          restart_frame = 1'b1;
          @(posedge clk_i);
          rst_ni <= 1'b1;
          hold_in_reset = 1'b0;
          wait_idle(200000);
        end
        require("reset in mid-packet", seen_reset_mid);
        require("beat right after reset", seen_first_cycle_beat);
        require("packets", seen_packets);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (20) @(posedge clk_i);
    if (expect_hdr.size() != 0 || expect_tail.size() != 0) fail("expected outputs left over");
    $display("front end test %s: %0d packets, %0d errors", test_name, seen_packets, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
