// Testbench components

package dtx_tb_pkg;

  import dtx_pkg::*;
  import dtx_reg_pkg::*;
  import dtx_model_pkg::*;
  import dtx_pipe_model_pkg::*;
  import dtx_case_pkg::*;

  localparam longint unsigned CYCLE_PS = 3125;
  localparam longint unsigned BYTE_PS = 80;
  localparam int unsigned GAP_BYTES = 20;
  localparam int unsigned LATENCY_TARGET = 160;
  localparam longint unsigned LATE_LIMIT_PS = 2 * CYCLE_PS;
  localparam int unsigned COMMIT_PENDING = 4;

  typedef class dtx_scoreboard;

  // Test-wide error count and messages
  class dtx_report;
    static int errors = 0;
    static int checks = 0;

    static function void error(string text);
      errors++;
      if (errors <= 40) $display("[%0t] ERROR %s", $time, text);
      if (errors == 40) $display("[%0t] further errors are counted only", $time);
    endfunction

    static function void pass();
      checks++;
    endfunction
  endclass

  // Stream driver for a channel or the CPU port
  class dtx_stream_driver;
    virtual dtx_clock_if clock;
    virtual dtx_axis_if port;
    dtx_scoreboard scoreboard;
    int src;
    bit egress;
    dtx_packet backlog[$];

    // Pacing at 100 Gb/s, or a fixed idle gap between beats
    bit paced;
    int beat_gap;
    longint unsigned schedule_ps;
    bit scheduled;
    bit abort;
    bit active;

    // Statistics
    longint unsigned stall_cycles;
    longint unsigned late_frames;
    longint unsigned max_lag_ps;
    longint unsigned frames;
    longint unsigned wire_bytes;
    longint unsigned first_cycle;
    longint unsigned last_cycle;

    function new(virtual dtx_clock_if clock_if, virtual dtx_axis_if port_if, int source);
      clock = clock_if;
      port = port_if;
      src = source;
      paced = 1'b0;
      beat_gap = 0;
      clear_stats();
    endfunction

    function void clear_stats();
      scheduled = 1'b0;
      stall_cycles = 0;
      late_frames = 0;
      max_lag_ps = 0;
      frames = 0;
      wire_bytes = 0;
      first_cycle = 0;
      last_cycle = 0;
    endfunction

    function void idle();
      port.tvalid = 1'b0;
      port.tlast  = 1'b0;
      port.tkeep  = '0;
      port.tdata  = '0;
      port.tuser  = '0;
    endfunction

    // Return whether the driver has nothing left to send
    function bit done();
      return backlog.size() == 0 && !active;
    endfunction

    // Drop queued frames and end the current one at once
    function void flush();
      backlog.delete();
      abort = active;
    endfunction

    task run();
      bit sent;
      idle();
      sent = 1'b0;
      forever begin
        // Start the next frame on the edge that ended the last one
        if (!sent) @(negedge clock.clk);
        sent = 1'b0;
        if (backlog.size() == 0 || clock.rst_n !== 1'b1) continue;
        if (paced) begin
          longint unsigned now_ps;
          now_ps = (clock.cycle + 1) * CYCLE_PS;
          if (!scheduled) begin
            schedule_ps = now_ps;
            scheduled   = 1'b1;
          end
          if (now_ps < schedule_ps) continue;
        end
        send(backlog.pop_front());
        sent = 1'b1;
      end
    endtask

    // Send one frame, starting at a falling edge
    task send(dtx_packet packet);
      int beats;
      int length;
      length = packet.data.size();
      beats  = (length + int'(BEAT_BYTES) - 1) / int'(BEAT_BYTES);
      active = 1'b1;
      abort  = 1'b0;
      for (int beat = 0; beat < beats; beat++) begin
        longint unsigned handshake;

        // Drive the beat
        port.tdata = '0;
        port.tkeep = '0;
        for (int k = 0; k < int'(BEAT_BYTES); k++) begin
          int index;
          index = beat * int'(BEAT_BYTES) + k;
          if (index < length) begin
            port.tdata[8*k+:8] = packet.data[index];
            port.tkeep[k] = 1'b1;
          end
        end
        port.tlast = (beat == beats - 1);
        port.tuser = '0;
        if (egress && src != int'(SRC_CPU) && beat == 0) begin
          tm_user_t sideband;
          sideband = '0;
          sideband.egress_port = packet.egress_port;
          sideband.egress_queue = packet.egress_queue;
          sideband.mirror_session = packet.mirror_session;
          port.tuser = 128'(sideband);
        end
        if (src == int'(SRC_CPU)) port.tuser[1] = packet.out_channel;
        port.tuser[0] = port.tlast && packet.error;
        port.tvalid   = 1'b1;

        // Wait for ready just before the rising edge
        forever begin
          #1;
          if (abort || clock.rst_n !== 1'b1) begin
            idle();
            active = 1'b0;
            abort  = 1'b0;
            return;
          end
          if (port.tready === 1'b1) break;
          stall_cycles++;
          @(negedge clock.clk);
        end
        handshake = clock.cycle + 1;

        // Record the start and the end of the frame
        if (beat == 0) begin
          packet.in_cycle = handshake;
          if (frames == 0) first_cycle = handshake;
          if (paced) begin
            longint unsigned lag;
            lag = (handshake * CYCLE_PS > schedule_ps) ? handshake * CYCLE_PS - schedule_ps : 0;
            if (lag > max_lag_ps) max_lag_ps = lag;
            if (lag > LATE_LIMIT_PS) late_frames++;
          end
          scoreboard.admit(packet);
        end
        if (beat == beats - 1) begin
          packet.last_cycle = handshake;
          last_cycle = handshake;
        end
        @(negedge clock.clk);
        if (beat_gap > 0 && beat != beats - 1) begin
          idle();
          repeat (beat_gap) @(negedge clock.clk);
        end
      end
      idle();
      frames++;
      wire_bytes += longint'(length) + longint'(GAP_BYTES);
      if (paced) schedule_ps += (longint'(length) + longint'(GAP_BYTES)) * BYTE_PS;
      active = 1'b0;
    endtask

    // Offered throughput in Gb/s between the first and the last handshake
    function real throughput();
      if (last_cycle <= first_cycle) return 0.0;
      return real'(wire_bytes) * 8.0 / (real'(last_cycle - first_cycle + 1) * 3.125);
    endfunction
  endclass

  // Output sink with backpressure
  class dtx_stream_sink;
    virtual dtx_clock_if clock;
    virtual dtx_axis_if port;
    dtx_scoreboard scoreboard;
    int stream;

    // Backpressure: percentage of ready cycles, or held off entirely
    int ready_percent;
    bit hold;
    longint unsigned last_block_cycle;

    // Frame being received
    byte_queue_t frame;
    logic [127:0] first_user;
    longint unsigned sop_cycle;
    bit in_frame;
    bit offered;
    logic [511:0] offered_data;
    logic offered_last;

    longint unsigned frames;
    longint unsigned bytes;

    function new(virtual dtx_clock_if clock_if, virtual dtx_axis_if port_if, int index);
      clock = clock_if;
      port = port_if;
      stream = index;
      ready_percent = 100;
      hold = 1'b0;
      last_block_cycle = 0;
      in_frame = 1'b0;
      offered = 1'b0;
      frames = 0;
      bytes = 0;
    endfunction

    // Forget a partial frame after a reset
    function void flush();
      frame.delete();
      in_frame = 1'b0;
      offered  = 1'b0;
    endfunction

    task run();
      port.tready = 1'b0;
      forever begin
        bit ready;
        @(negedge clock.clk);
        ready = !hold && ($urandom_range(99) < ready_percent);
        if (clock.rst_n !== 1'b1) begin
          port.tready = 1'b0;
          flush();
          continue;
        end
        port.tready = ready;
        if (!ready) last_block_cycle = clock.cycle + 1;
        #1;

        // Check that an offered beat is held until taken
        if (offered && port.tvalid !== 1'b1)
          dtx_report::error($sformatf("stream %0d: tvalid withdrawn before tready", stream));
        else if (offered && (port.tdata !== offered_data || port.tlast !== offered_last))
          dtx_report::error($sformatf("stream %0d: beat changed while waiting", stream));
        offered = 1'b0;
        if (port.tvalid !== 1'b1) continue;
        if (!ready) begin
          offered = 1'b1;
          offered_data = port.tdata;
          offered_last = port.tlast;
          continue;
        end
        take_beat(clock.cycle + 1);
      end
    endtask

    local function void take_beat(longint unsigned cycle);
      int count;
      count = 0;
      for (int k = 0; k < int'(BEAT_BYTES); k++) begin
        if (port.tkeep[k] === 1'b1) begin
          if (count != k) dtx_report::error($sformatf("stream %0d: tkeep not contiguous", stream));
          count++;
        end
      end
      if (count == 0) dtx_report::error($sformatf("stream %0d: beat with no bytes", stream));
      if (!port.tlast && count != int'(BEAT_BYTES))
        dtx_report::error($sformatf("stream %0d: short beat before the last", stream));
      if (!in_frame) begin
        in_frame   = 1'b1;
        sop_cycle  = cycle;
        first_user = port.tuser;
        frame.delete();
      end
      for (int k = 0; k < count; k++) frame.push_back(port.tdata[8*k+:8]);
      if (port.tlast) begin
        frames++;
        bytes += longint'(frame.size());
        scoreboard.receive(stream, frame, first_user, port.tuser[0], sop_cycle);
        in_frame = 1'b0;
      end
    endfunction
  endclass

  // AXI4-Lite master
  class dtx_axil_driver;
    virtual dtx_clock_if clock;
    virtual dtx_axil_if bus;
    bit busy;
    longint unsigned last_request;
    longint unsigned last_response;

    function new(virtual dtx_clock_if clock_if, virtual dtx_axil_if bus_if);
      clock = clock_if;
      bus   = bus_if;
      busy  = 1'b0;
    endfunction

    function void idle();
      bus.awvalid = 1'b0;
      bus.wvalid  = 1'b0;
      bus.bready  = 1'b0;
      bus.arvalid = 1'b0;
      bus.rready  = 1'b0;
      bus.awaddr  = '0;
      bus.wdata   = '0;
      bus.wstrb   = '0;
      bus.araddr  = '0;
    endfunction

    // Write one register, from the next falling edge or from this one when immediate
    task write(logic [15:0] address, logic [31:0] data, output logic [1:0] response,
               input bit immediate = 1'b0);
      bit address_done;
      bit data_done;
      wait (!busy);
      busy = 1'b1;
      if (!immediate) @(negedge clock.clk);
      bus.awaddr = address;
      bus.awvalid = 1'b1;
      bus.wdata = data;
      bus.wstrb = 4'hF;
      bus.wvalid = 1'b1;
      bus.bready = 1'b1;
      address_done = 1'b0;
      data_done = 1'b0;
      last_request = clock.cycle + 1;
      forever begin
        #1;
        if (bus.awvalid && bus.awready === 1'b1) address_done = 1'b1;
        if (bus.wvalid && bus.wready === 1'b1) data_done = 1'b1;
        if (bus.bvalid === 1'b1 && address_done && data_done) break;
        @(negedge clock.clk);
        if (address_done) bus.awvalid = 1'b0;
        if (data_done) bus.wvalid = 1'b0;
      end
      response = bus.bresp;
      last_response = clock.cycle + 1;
      @(negedge clock.clk);
      idle();
      busy = 1'b0;
    endtask

    // Read one register, from the next falling edge or from this one when immediate
    task read(logic [15:0] address, output logic [31:0] data, output logic [1:0] response,
              input bit immediate = 1'b0);
      bit address_done;
      wait (!busy);
      busy = 1'b1;
      if (!immediate) @(negedge clock.clk);
      bus.araddr   = address;
      bus.arvalid  = 1'b1;
      bus.rready   = 1'b1;
      address_done = 1'b0;
      forever begin
        #1;
        if (bus.arvalid && bus.arready === 1'b1) address_done = 1'b1;
        if (bus.rvalid === 1'b1 && address_done) break;
        @(negedge clock.clk);
        if (address_done) bus.arvalid = 1'b0;
      end
      data = bus.rdata;
      response = bus.rresp;
      @(negedge clock.clk);
      idle();
      busy = 1'b0;
    endtask
  endclass

  // Scoreboard: every packet leaves once, in order, under one epoch, as predicted
  class dtx_scoreboard;
    dtx_pipe_model model;
    virtual dtx_clock_if clock;
    dtx_packet pending[NUM_SOURCES][$];
    int admitted[NUM_SOURCES];
    int last_index[NUM_SOURCES][4];
    int key_version[string][int];
    bit latency_check;
    longint unsigned max_latency;
    longint unsigned latency_sum;
    longint unsigned latency_count;
    longint unsigned received;
    longint unsigned matched;
    int dump;
    bit dump_enabled;
    int dump_limit;
    int dumped;
    string test_name;
    string program_name;
    bit counting;
    bit egress;

    // Ingress tables: traffic-manager outputs are held and checked in pipe-entry order, so
    // that stateful updates replay as serial execution
    typedef struct {
      int              stream;
      byte_queue_t     data;
      logic [127:0]    user;
      bit              error;
      longint unsigned sop_cycle;
      longint unsigned timestamp;
      int              src;
    } held_output_t;

    bit stateful_order;
    held_output_t held[$];
    int held_count[NUM_SOURCES];
    longint unsigned newest_stamp[NUM_SOURCES];
    bit stamp_seen[NUM_SOURCES];

    function new(dtx_pipe_model predictor, virtual dtx_clock_if clock_if);
      model = predictor;
      clock = clock_if;
      dump = 0;
      dump_limit = 2000;
      clear();
    endfunction

    function void clear();
      foreach (pending[s]) pending[s].delete();
      foreach (admitted[s]) admitted[s] = 0;
      foreach (last_index[s, t]) last_index[s][t] = -1;
      key_version.delete();
      latency_check = 1'b0;
      max_latency = 0;
      latency_sum = 0;
      latency_count = 0;
      received = 0;
      matched = 0;
      dumped = 0;
      dump_enabled = 1'b1;
      counting = 1'b1;
      stateful_order = 1'b0;
      held.delete();
      foreach (held_count[s]) begin
        held_count[s] = 0;
        newest_stamp[s] = 0;
        stamp_seen[s] = 1'b0;
      end
    endfunction

    // Admission cycle of the oldest packet in flight
    function longint unsigned oldest_in_cycle();
      longint unsigned oldest;
      oldest = NEVER;
      foreach (pending[s]) begin
        if (pending[s].size() > 0 && pending[s][0].in_cycle < oldest) oldest = pending[s][0].in_cycle;
      end
      return oldest;
    endfunction

    // Take one output, holding traffic-manager outputs until every earlier slot has left
    function void receive(int stream, byte_queue_t data, logic [127:0] user, bit error,
                          longint unsigned sop_cycle);
      held_output_t output_record;
      tm_user_t tm;
      if (!stateful_order || stream >= int'(NUM_CHANNELS)) begin
        check_output(stream, data, user, error, sop_cycle);
        return;
      end
      tm = user[$bits(tm_user_t)-1:0];
      output_record.stream = stream;
      output_record.data = data;
      output_record.user = user;
      output_record.error = error;
      output_record.sop_cycle = sop_cycle;
      output_record.timestamp = longint'(tm.timestamp);
      output_record.src = int'(tm.src);
      if (output_record.src >= int'(NUM_SOURCES)) output_record.src = stream;
      held.push_back(output_record);
      held_count[output_record.src]++;
      newest_stamp[output_record.src] = output_record.timestamp;
      stamp_seen[output_record.src] = 1'b1;
      release_held();
    endfunction

    // Check held outputs in timestamp order once no source can still send an earlier one
    local function void release_held();
      forever begin
        int first;
        bit ready;
        held_output_t output_record;
        first = -1;
        foreach (held[i]) if (first < 0 || held[i].timestamp < held[first].timestamp) first = i;
        if (first < 0) return;
        ready = 1'b1;
        for (int s = 0; s < int'(NUM_SOURCES); s++) begin
          if (s == held[first].src) continue;
          if (pending[s].size() > held_count[s] &&
              !(stamp_seen[s] && newest_stamp[s] > held[first].timestamp))
            ready = 1'b0;
        end
        if (!ready) return;
        output_record = held[first];
        held.delete(first);
        held_count[output_record.src]--;
        check_output(output_record.stream, output_record.data, output_record.user,
                     output_record.error, output_record.sop_cycle);
      end
    endfunction

    function void clear_latency();
      max_latency   = 0;
      latency_sum   = 0;
      latency_count = 0;
    endfunction

    function void admit(dtx_packet packet);
      model.admit(packet);
      packet.index = admitted[packet.src];
      admitted[packet.src]++;
      pending[packet.src].push_back(packet);
    endfunction

    // Packets still in flight that may carry an epoch
    function int inflight(bit epoch);
      int count;
      count = 0;
      foreach (pending[s]) begin
        foreach (pending[s][i]) begin
          logic [1:0] epochs;
          epochs = model.epoch_candidates(pending[s][i].in_cycle);
          if (epochs[epoch]) count++;
        end
      end
      return count;
    endfunction

    function int outstanding();
      return pending[0].size() + pending[1].size() + pending[2].size();
    endfunction

    // Compare the bytes and the error flag of a frame with a prediction
    local function string frame_differences(dtx_expect predicted, byte_queue_t data, bit error);
      string text;
      text = "";
      if (data.size() != predicted.data.size())
        text = {text, $sformatf(" length %0d, expected %0d;", data.size(), predicted.data.size())};
      foreach (data[i]) begin
        if (i < predicted.data.size() && data[i] != predicted.data[i]) begin
          text = {
            text, $sformatf(" byte %0d is %02x, expected %02x;", i, data[i], predicted.data[i])
          };
          break;
        end
      end
      if (error != predicted.error)
        text = {text, $sformatf(" error %0d, expected %0d;", error, predicted.error)};
      return text;
    endfunction

    // Compare one prediction with what came out
    local function string differences(dtx_expect predicted, int stream, byte_queue_t data,
                                      logic [127:0] user, bit error);
      string text;
      text = "";
      if (predicted.stream != stream)
        text = {text, $sformatf(" stream %0d, expected %0d;", stream, predicted.stream)};
      text = {text, frame_differences(predicted, data, error)};
      if (stream < int'(NUM_CHANNELS)) begin
        tm_user_t tm;
        tm = user[$bits(tm_user_t)-1:0];
        if (tm.drop != predicted.drop)
          text = {text, $sformatf(" drop %0d, expected %0d;", tm.drop, predicted.drop)};
        if (tm.reason != predicted.reason)
          text = {
            text,
            $sformatf(
                " reason %s, expected %s;", reason_name(tm.reason), reason_name(predicted.reason)
            )
          };
        if (tm.egress_port != predicted.egress_port)
          text = {
            text, $sformatf(" port %0d, expected %0d;", tm.egress_port, predicted.egress_port)
          };
        if (tm.egress_queue != predicted.egress_queue)
          text = {
            text, $sformatf(" queue %0d, expected %0d;", tm.egress_queue, predicted.egress_queue)
          };
        if (tm.mirror_session != predicted.mirror_session)
          text = {
            text,
            $sformatf(" session %0d, expected %0d;", tm.mirror_session, predicted.mirror_session)
          };
        if (int'(tm.length) != data.size())
          text = {text, $sformatf(" tuser length %0d for %0d bytes;", tm.length, data.size())};
      end else begin
        punt_user_t punt;
        punt = user[$bits(punt_user_t)-1:0];
        if (punt.reason != predicted.reason)
          text = {
            text,
            $sformatf(
                " reason %s, expected %s;", reason_name(punt.reason), reason_name(predicted.reason)
            )
          };
        if (int'(punt.length) != data.size())
          text = {text, $sformatf(" tuser length %0d for %0d bytes;", punt.length, data.size())};
      end
      return text;
    endfunction

    // Check one output packet
    function void check_output(int stream, byte_queue_t data, logic [127:0] user, bit error,
                               longint unsigned sop_cycle);
      int src;
      int seq;
      int position;
      int candidates[$];
      dtx_packet packet;
      logic [1:0] epochs;
      string best;
      dtx_expect found;
      int found_choice;
      int match_choice;
      bit tm_epoch;

      received++;
      if (egress && stream < int'(NUM_CHANNELS)) begin
        receive_mac(stream, data, error, sop_cycle);
        return;
      end
      if (stream < int'(NUM_CHANNELS)) begin
        tm_user_t tm;
        tm = user[$bits(tm_user_t)-1:0];
        seq = int'(tm.seq);
        tm_epoch = tm.epoch;
        candidates = '{stream, int'(SRC_CPU)};
      end else begin
        punt_user_t punt;
        punt = user[$bits(punt_user_t)-1:0];
        seq = int'(punt.seq);
        tm_epoch = 1'b0;
        candidates = '{int'(punt.src)};
      end

      // Try each source that may have sent this sequence number; identical frames of a
      // channel and the CPU can both match, so the one next in its own order is taken
      found = null;
      best = "";
      packet = null;
      position = -1;
      foreach (candidates[c]) begin
        src = candidates[c];
        if (src >= int'(NUM_SOURCES)) continue;
        foreach (pending[src][i]) begin
          dtx_expect match;
          dtx_expect fallback;
          int fallback_choice;
          if (pending[src][i].seq != seq) continue;
          match = null;
          fallback = null;
          pending[src][i].timed = stream < int'(NUM_CHANNELS);
          if (pending[src][i].timed)
            pending[src][i].timestamp = longint'(user[$bits(tm_user_t)-1-:32]);
          epochs = model.epoch_candidates(pending[src][i].in_cycle);
          for (int e = 0; e < 2 && match == null; e++) begin
            if (!epochs[e]) continue;
            if (stream < int'(NUM_CHANNELS) && e != int'(tm_epoch)) continue;
            for (int choice = 0; choice < 64 && match == null; choice++) begin
              dtx_expect predicted;
              string text;
              predicted = model.predict(pending[src][i], e[0], choice, sop_cycle);
              text = differences(predicted, stream, data, user, error);

              // Several table versions can give the same output, so take one that is not older
              // than what the source has already seen
              if (text == "" && versions_fit(pending[src][i].src, pending[src][i].index)) begin
                match = predicted;
                match_choice = choice;
              end else if (text == "" && fallback == null) begin
                fallback = predicted;
                fallback_choice = choice;
              end else if (text != "" && best == "")
                best = $sformatf("%s: %s (%s)", predicted.describe(), text, pending[src][i].name);
              if (choice + 1 >= predicted.choices) break;
            end
            if (match == null && fallback != null) begin
              match = fallback;
              match_choice = fallback_choice;
            end
          end
          if (match == null && best == "" && stream < int'(NUM_CHANNELS) && !epochs[tm_epoch])
            best = $sformatf(
                "epoch %0d not possible for seq %0d of source %0d (admitted cycle %0d)",
                tm_epoch,
                seq,
                src,
                pending[src][i].in_cycle
            );
          if (match != null && (found == null || prefer(src, i, packet, position, stream))) begin
            found = match;
            found_choice = match_choice;
            packet = pending[src][i];
            position = i;
          end
          break;
        end
      end
      if (found != null) void'(model.predict(packet, found.epoch, found_choice, sop_cycle));
      if (found != null)
        check_versions(packet.src, packet.index, $sformatf(
                       "seq %0d %s admitted %0d, out %0d, timestamp %0d",
                       packet.seq,
                       packet.name,
                       packet.in_cycle,
                       sop_cycle,
                       packet.timestamp
                       ));

      if (found == null) begin
        dtx_report::error($sformatf(
                          "stream %0d seq %0d at cycle %0d: %s",
                          stream,
                          seq,
                          sop_cycle,
                          (best == "") ? "no such packet in flight" : best
                          ));
        write_dump(stream, null, data, user, error);
        return;
      end
      matched++;
      dtx_report::pass();

      // Apply the stateful updates, then fold table writes that no packet in flight predates
      if (found.sf_untimed)
        dtx_report::error($sformatf(
                          "seq %0d of source %0d: meter executed on a punted packet, whose pipe timestamp is not visible",
                          seq,
                          packet.src
                          ));
      model.commit_stateful(found);

      // Check order within the source and stream, then retire
      if (packet.index <= last_index[packet.src][stream])
        dtx_report::error(
            $sformatf("stream %0d: seq %0d of source %0d left out of order", stream, seq, packet.src
            ));
      last_index[packet.src][stream] = packet.index;
      pending[packet.src].delete(position);
      if (counting) model.count(packet, found);
      model.tables.compact(oldest_in_cycle());

      // Measure latency from start of packet in, or from the last beat for CPU packets
      if (stream < int'(NUM_CHANNELS)) begin
        longint unsigned latency;
        latency = sop_cycle - ((packet.src == int'(SRC_CPU)) ? packet.last_cycle : packet.in_cycle);
        if (latency > max_latency) max_latency = latency;
        latency_sum += latency;
        latency_count++;
        if (latency_check && packet.src != int'(SRC_CPU) && latency > longint'(LATENCY_TARGET))
          dtx_report::error($sformatf(
                            "seq %0d of source %0d: latency %0d cycles over %0d",
                            seq,
                            packet.src,
                            latency,
                            LATENCY_TARGET
                            ));
      end
      write_dump(stream, packet, data, user, error);
    endfunction

    // Return whether an earlier packet of the source still waits for the stream
    local function bit blocked(int src, int position, int stream);
      for (int j = 0; j < position; j++) begin
        logic [1:0] epochs;
        dtx_expect predicted;
        epochs = model.epoch_candidates(pending[src][j].in_cycle);
        predicted = model.predict(pending[src][j], !epochs[0], 0, NEVER);
        if (predicted.stream == stream) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Choose between two sources whose frames both match
    local function bit prefer(int src, int position, dtx_packet other, int other_position,
                              int stream);
      bit blocked_this;
      bit blocked_other;
      blocked_this  = blocked(src, position, stream);
      blocked_other = blocked(other.src, other_position, stream);
      if (blocked_this != blocked_other) return blocked_other;
      return pending[src][position].index - last_index[src][stream] <
          other.index - last_index[other.src][stream];
    endfunction

    // Return whether the table versions of the last prediction fit between those of the
    // source's earlier and later packets; outputs of one source can be checked out of order
    local function bit versions_fit(int src, int index);
      foreach (model.lookup_keys[i]) begin
        string name;
        name = $sformatf("%0d_%s", src, model.lookup_keys[i]);
        if (!key_version.exists(name)) continue;
        foreach (key_version[name][other]) begin
          if (other < index && key_version[name][other] > model.lookup_versions[i]) return 1'b0;
          if (other > index && key_version[name][other] < model.lookup_versions[i]) return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    // A source never sees an older table version after a newer one
    local function void check_versions(int src, int index, string description);
      if (!versions_fit(src, index)) begin
        dtx_report::error($sformatf("source %0d saw an older table version (%s)", src, description));
        foreach (model.lookup_keys[i]) begin
          $display("  %s: version %0d", model.lookup_keys[i], model.lookup_versions[i]);
          if (model.lookup_keys[i].substr(0, 6) == "tables_")
            model.tables.show_writes(model.lookup_keys[i].substr(7, model.lookup_keys[i].len() - 1).atoi());
        end
      end
      foreach (model.lookup_keys[i]) begin
        string name;
        int oldest;
        name = $sformatf("%0d_%s", src, model.lookup_keys[i]);
        key_version[name][index] = model.lookup_versions[i];
        if (key_version[name].num() > 64 && key_version[name].first(oldest))
          key_version[name].delete(oldest);
      end
    endfunction

    local function void write_dump(int stream, dtx_packet packet, byte_queue_t data,
                                   logic [127:0] user, bit error);
      int src;
      int seq;
      int port;
      int egress_queue;
      int session;
      int drop;
      int reason;
      if (dump == 0 || !dump_enabled || dumped >= dump_limit || packet == null) return;
      if (egress) begin
        write_mac_dump(stream, packet, data, user, error);
        return;
      end
      dumped++;
      if (stream < int'(NUM_CHANNELS)) begin
        tm_user_t tm;
        tm = user[$bits(tm_user_t)-1:0];
        port = int'(tm.egress_port);
        egress_queue = int'(tm.egress_queue);
        session = int'(tm.mirror_session);
        drop = int'(tm.drop);
        reason = int'(tm.reason);
        seq = int'(tm.seq);
      end else begin
        punt_user_t punt;
        punt = user[$bits(punt_user_t)-1:0];
        port = 0;
        egress_queue = 0;
        session = 0;
        drop = 0;
        reason = int'(punt.reason);
        seq = int'(punt.seq);
      end
      src = packet.src;
      $fdisplay(dump, "out %s %s %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %s %s %s", test_name,
                program_name, stream, src, seq, port, egress_queue, session, drop,
                (stream == int'(STREAM_PUNT)) ? 1 : 0, reason, error,
                (packet.name == "") ? "frame" : packet.name, to_hex(packet.data), to_hex(data));
    endfunction
    // Egress build


    // Retire a packet that left as predicted, or was discarded as predicted
    local function void retire(dtx_packet packet, int position, dtx_expect predicted);
      pending[packet.src].delete(position);
      if (counting) model.count(packet, predicted);
    endfunction

    // Match a MAC frame against the oldest packet of each source that is due on its stream.
    // A MAC frame has no sequence number, so order alone tells which packet it is. Packets
    // ahead of the match that the model discards have passed the deparser and are retired.
    local function void receive_mac(int stream, byte_queue_t data, bit error,
                                    longint unsigned sop_cycle);
      int sources[2];
      dtx_packet packet;
      dtx_expect found;
      int position;
      string best;
      sources = '{stream, int'(SRC_CPU)};
      found = null;
      best = "";
      position = -1;
      packet = null;
      foreach (sources[c]) begin
        int src;
        src = sources[c];
        foreach (pending[src][i]) begin
          logic [1:0] epochs;
          bit due;
          due = 1'b0;
          epochs = model.epoch_candidates(pending[src][i].in_cycle);
          for (int e = 0; e < 2 && found == null; e++) begin
            if (!epochs[e]) continue;
            for (int choice = 0; choice < 64 && found == null; choice++) begin
              dtx_expect predicted;
              string text;
              predicted = model.predict(pending[src][i], e[0], choice, sop_cycle);
              if (predicted.stream == stream) begin
                due  = 1'b1;
                text = frame_differences(predicted, data, error);
                if (text == "") found = predicted;
                else if (best == "")
                  best = $sformatf("%s: %s (%s)", predicted.describe(), text, pending[src][i].name);
              end
              if (choice + 1 >= predicted.choices) break;
            end
          end
          if (found != null) begin
            packet   = pending[src][i];
            position = i;
          end
          if (found != null || due) break;
        end
        if (found != null) break;
      end

      if (found == null) begin
        dtx_report::error($sformatf(
                          "stream %0d frame of %0d bytes at cycle %0d: %s",
                          stream,
                          data.size(),
                          sop_cycle,
                          (best == "") ? "no packet in flight is due on this stream" : best
                          ));
        return;
      end
      matched++;
      dtx_report::pass();

      // Retire the discarded packets that were ahead of it
      for (int i = position - 1; i >= 0; i--) begin
        dtx_expect skipped;
        logic [1:0] epochs;
        epochs  = model.epoch_candidates(pending[packet.src][i].in_cycle);
        skipped = model.predict(pending[packet.src][i], !epochs[0], 0, sop_cycle);
        if (skipped.stream == int'(STREAM_NONE)) begin
          retire(pending[packet.src][i], i, skipped);
          position--;
        end
      end

      // Check order, retire and measure latency
      if (packet.index <= last_index[packet.src][stream])
        dtx_report::error($sformatf(
                          "stream %0d: seq %0d of source %0d left out of order",
                          stream,
                          packet.seq,
                          packet.src
                          ));
      last_index[packet.src][stream] = packet.index;
      retire(packet, position, found);
      begin
        longint unsigned latency;
        latency = sop_cycle - ((packet.src == int'(SRC_CPU)) ? packet.last_cycle : packet.in_cycle);
        if (latency > max_latency) max_latency = latency;
        latency_sum += latency;
        latency_count++;
        if (latency_check && packet.src != int'(SRC_CPU) && latency > longint'(LATENCY_TARGET))
          dtx_report::error($sformatf(
                            "seq %0d of source %0d: latency %0d cycles over %0d",
                            packet.seq,
                            packet.src,
                            latency,
                            LATENCY_TARGET
                            ));
      end
      write_mac_dump(stream, packet, data, '0, error);
    endfunction

    // Retire packets that the model discards once they have had time to pass the deparser
    function void retire_discarded(longint unsigned age = 1000);
      for (int src = 0; src < int'(NUM_SOURCES); src++) begin
        for (int i = pending[src].size() - 1; i >= 0; i--) begin
          dtx_expect predicted;
          logic [1:0] epochs;
          if (pending[src][i].last_cycle == 0 || pending[src][i].last_cycle + age > clock.cycle)
            continue;
          epochs = model.epoch_candidates(pending[src][i].in_cycle);
          predicted = model.predict(pending[src][i], !epochs[0], 0, clock.cycle);
          if (predicted.stream == int'(STREAM_NONE)) retire(pending[src][i], i, predicted);
        end
      end
    endfunction

    // Dump line of an egress output, with the input sideband in the port fields
    local function void write_mac_dump(int stream, dtx_packet packet, byte_queue_t data,
                                       logic [127:0] user, bit error);
      punt_user_t punt;
      if (dump == 0 || !dump_enabled || dumped >= dump_limit || packet == null) return;
      dumped++;
      punt = user[$bits(punt_user_t)-1:0];
      $fdisplay(dump, "out %s %s %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %s %s %s", test_name,
                program_name, stream, packet.src, packet.seq, packet.egress_port,
                packet.egress_queue, packet.mirror_session, 0,
                (stream == int'(STREAM_PUNT)) ? 1 : 0,
                (stream == int'(STREAM_PUNT)) ? int'(punt.reason) : 0, error,
                (packet.name == "") ? "frame" : packet.name, to_hex(packet.data), to_hex(data));
    endfunction
  endclass

  // Configuration through the AXI4-Lite port
  class dtx_config;
    dtx_axil_driver axil;
    dtx_pipe_model model;
    dtx_scoreboard scoreboard;
    virtual dtx_clock_if clock;
    dtx_exact_command outstanding[int];
    int next_tag;
    longint unsigned responses;

    // Ingress tables: read tokens in flight, and staging words as last written so that a
    // run of similar tokens rewrites only the words that change
    token_t reads[int];
    longint unsigned read_issue[int];
    bit reuse_staging;
    logic [31:0] staging[STAGING_WORDS];
    bit staging_known[STAGING_WORDS];
    int token_room;
    int table_writes;

    // Whether the last commit read PENDING before it took effect
    bit commit_was_pending;

    function new(dtx_axil_driver master, dtx_pipe_model predictor, dtx_scoreboard board,
                 virtual dtx_clock_if clock_if);
      axil = master;
      model = predictor;
      scoreboard = board;
      clock = clock_if;
      next_tag = 1;
      responses = 0;
    endfunction

    function void clear();
      outstanding.delete();
      next_tag = 1;
      reads.delete();
      read_issue.delete();
      reuse_staging = 1'b0;
      foreach (staging_known[i]) staging_known[i] = 1'b0;
      token_room = 0;
      table_writes = 0;
    endfunction

    // Write a staging word, skipping it when it already holds the value
    task write_staging(int word, logic [31:0] value);
      if (reuse_staging && staging_known[word] && staging[word] == value) return;
      write_reg(REG_STAGING + 16'(4 * word), value);
    endtask

    // Write a register and check the response
    task write_reg(logic [15:0] address, logic [31:0] data, bit expect_okay = 1'b1);
      logic [1:0] response;
      axil.write(address, data, response);
      check_response($sformatf("write %04h", address), response, expect_okay);
      if (response == RESP_OKAY) begin
        if (address >= REG_STAGING && address < REG_STAGING + 16'(4 * STAGING_WORDS)) begin
          staging[(address-REG_STAGING)/4] = data;
          staging_known[(address-REG_STAGING)/4] = 1'b1;
        end
        if (address == REG_PUNT_MASK_LO) model.punt_mask[31:0] = data;
        if (address == REG_PUNT_MASK_HI) model.punt_mask[63:32] = data;
        if (address == REG_FRAME_LIMIT0) model.frame_limit[0] = int'(data);
        if (address == REG_FRAME_LIMIT1) model.frame_limit[1] = int'(data);
        if (address == REG_FRAME_LIMIT_CPU) model.frame_limit[2] = int'(data);
      end
    endtask

    task read_reg(logic [15:0] address, output logic [31:0] data);
      logic [1:0] response;
      axil.read(address, data, response);
      check_response($sformatf("read %04h", address), response, 1'b1);
    endtask

    function void check_response(string what, logic [1:0] response, bit expect_okay);
      logic [1:0] expected;
      expected = expect_okay ? RESP_OKAY : RESP_SLVERR;
      if (response !== expected)
        dtx_report::error($sformatf(
                          "AXI4-Lite %s: response %b, expected %b", what, response, expected));
      else dtx_report::pass();
    endfunction

    // Wait for the hardware init and return the status word
    task wait_init(int limit = 20000);
      logic [31:0] status;
      for (int i = 0; i < limit; i += 16) begin
        read_reg(REG_STATUS, status);
        if (status[STATUS_INIT_DONE_BIT]) return;
        repeat (16) @(negedge clock.clk);
      end
      dtx_report::error("init done never set");
    endtask

    // Write a 512-bit word to the shadow bank
    task cfg_write(bit bank, int target, int stage, int index, logic [CFG_DATA_W-1:0] data,
                   int expect_okay = -1);
      bit allowed;
      for (int word = 0; word < int'(STAGING_WORDS); word++) write_staging(word, data[32*word+:32]);
      allowed = model.cfg_write_allowed(bank, target, stage, index, scoreboard.inflight(bank) > 0);
      if (expect_okay >= 0) allowed = expect_okay[0];
      write_reg(REG_CFG_WRITE, {bank, 1'b0, 6'(target), 4'h0, 4'(stage), 16'(index)}, allowed);
      if (allowed) model.cfg_write(bank, target, stage, index, data);
    endtask

    // Load a program's configuration and registers into one bank
    task load(dtx_program program_file, bit bank);
      foreach (program_file.lines[i]) begin
        program_line_t line;
        line = program_file.lines[i];
        if (line.kind == LINE_CFG) cfg_write(bank, line.target, line.stage, line.index, line.data);
        else if (line.kind == LINE_REG) write_reg(line.address, line.value);
      end

      // A fast load can end while the hash constant engines still run, which refuses a commit
      if (reuse_staging) begin
        logic [31:0] status;
        for (int i = 0; i < 4000; i++) begin
          read_reg(REG_COMMIT_STATUS, status);
          if (!status[COMMIT_ENGINE_BUSY_BIT]) break;
        end
      end
    endtask

    // Commit and record the window in which the epoch flips. A commit queued behind tokens
    // reads pending until they are done, and the flip falls before the read that sees it clear.
    task commit(bit expect_okay = 1'b1);
      logic [1:0] response;
      logic [31:0] status;
      longint unsigned request;
      longint unsigned flipped;
      axil.write(REG_COMMIT, 32'h1, response);
      check_response("commit", response, expect_okay);
      if (response != RESP_OKAY) return;
      request = axil.last_request;
      flipped = axil.last_response;
      commit_was_pending = 1'b0;
      for (int i = 0;; i++) begin
        read_reg(REG_COMMIT_STATUS, status);
        if (!status[COMMIT_PENDING]) break;
        flipped = NEVER;
        commit_was_pending = 1'b1;
        poll();
        if (i > 20000) begin
          dtx_report::error("commit stays pending");
          break;
        end
      end
      if (flipped == NEVER) flipped = clock.cycle;
      model.commit(request, flipped);
    endtask

    // Wait until no packet of an epoch is in flight
    task wait_drained(bit epoch, int limit = 200000);
      for (int i = 0; i < limit; i++) begin
        if (scoreboard.inflight(epoch) == 0) begin
          repeat (40) @(negedge clock.clk);
          return;
        end
        @(negedge clock.clk);
      end
      dtx_report::error($sformatf("epoch %0d never drained", epoch));
    endtask

    // Issue one table command
    task token(token_t command_word);
      logic [31:0] status;
      dtx_exact_command command;
      int key;
      for (int i = 0; token_room == 0; i++) begin
        read_reg(REG_STATUS, status);
        if (!status[STATUS_TOKEN_FULL_BIT]) begin
          if (reuse_staging) begin
            read_reg(REG_TOKEN_STATUS, status);
            token_room = int'(TOKEN_QUEUE_DEPTH) - int'(status[4:0]);
          end else begin
            token_room = 1;
          end
          break;
        end
        if (status[STATUS_RESP_VALID_BIT]) poll();
        if (i > 20000) begin
          dtx_report::error("token queue stays full");
          return;
        end
      end
      token_room--;
      for (int word = 0; word < int'(TOKEN_DATA_W / 32); word++)
        write_staging(word, command_word.data[32*word+:32]);
      write_reg(REG_TOKEN_ADDR, 32'(command_word.addr));
      key = int'(command_word.stage) * 256 + int'(command_word.tag);
      if (command_word.op inside {TOK_TERNARY_WRITE, TOK_LPM_WRITE, TOK_REG_WRITE,
                                  TOK_COUNTER_WRITE, TOK_METER_WRITE}) begin
        model.tables.token_written(command_word, clock.cycle);
        table_writes++;
      end
      if (command_word.op inside {TOK_TERNARY_READ, TOK_LPM_READ, TOK_REG_READ, TOK_COUNTER_READ,
                                  TOK_METER_READ}) begin
        reads[key] = command_word;
        read_issue[key] = clock.cycle;
      end
      if (token_is_command(command_word.op)) begin
        command = model.exact_issue(
            int'(command_word.stage),
            command_word.op,
            int'(command_word.tag),
            command_word.data[$bits(
                exact_entry_t
            )-1:0],
            clock.cycle
        );
        outstanding[int'(command_word.stage)*256+int'(command_word.tag)] = command;
      end
      write_reg(REG_TOKEN_CMD, {
                4'h0, 4'(command_word.stage), 4'h0, 4'(command_word.op), 8'h00, command_word.tag});
    endtask

    // Build an exact command with a fresh tag
    function token_t exact_token(int stage, token_op_e op, exact_entry_t entry);
      token_t command_word;
      command_word = '0;
      command_word.stage = stage_t'(stage);
      command_word.op = op;
      command_word.tag = 8'(next_tag);
      command_word.data[$bits(exact_entry_t)-1:0] = entry;
      next_tag = (next_tag % 255) + 1;
      return command_word;
    endfunction

    // Read and check every waiting response
    task poll();
      logic [31:0] status;
      forever begin
        int key;
        string expected;
        read_reg(REG_RESP_STATUS, status);
        if (!status[RESP_VALID_BIT]) return;
        key = int'(status[RESP_STAGE_LSB+:4]) * 256 + int'(status[RESP_TAG_LSB+:8]);
        if (reads.exists(key)) begin
          read_response(key, status);
          continue;
        end
        write_reg(REG_RESP_POP, 32'h1);
        responses++;
        if (!outstanding.exists(key)) begin
          dtx_report::error($sformatf(
                            "response for stage %0d tag %0d that was not issued",
                            status[RESP_STAGE_LSB+:4],
                            status[RESP_TAG_LSB+:8]
                            ));
          continue;
        end
        if (!model.exact_complete(
                int'(status[RESP_STAGE_LSB+:4]),
                outstanding[key],
                status_e'(status[RESP_STATUS_LSB+:4]),
                clock.cycle + 1,
                expected
            ))
          dtx_report::error($sformatf(
                            "stage %0d tag %0d: status %s, expected %s",
                            status[RESP_STAGE_LSB+:4],
                            status[RESP_TAG_LSB+:8],
                            status_e'(status[RESP_STATUS_LSB+:4]),
                            expected
                            ));
        else dtx_report::pass();
        outstanding.delete(key);
      end
    endtask

    // Wait until every issued command has its response
    task wait_responses(int limit = 200000);
      longint unsigned start;
      start = clock.cycle;
      while (outstanding.size() > 0 || reads.size() > 0) begin
        poll();
        if (clock.cycle - start > longint'(limit)) begin
          dtx_report::error($sformatf("%0d commands and %0d reads without a response",
                                      outstanding.size(), reads.size()));
          outstanding.delete();
          reads.delete();
          return;
        end
      end
    endtask

    // Ingress tables: read tokens, fences and stateful reads

    // Number of response data words that a read token fills
    local function int read_words(token_t command_word);
      case (command_word.op)
        TOK_TERNARY_READ: return 13;
        TOK_REG_READ: return 2;
        TOK_COUNTER_READ: return 4;
        TOK_METER_READ: return 7;
        default: begin
          case (int'(command_word.addr[23:20]))
            MEM_SEGMENT: return 4;
            MEM_POOL: return 12;
            MEM_RECORD: return 3;
            default: return 1;
          endcase
        end
      endcase
    endfunction

    // Take the data of the oldest response, which answers a read token, and check it
    local task read_response(int key, logic [31:0] status);
      token_t command_word;
      logic [TOKEN_DATA_W-1:0] data;
      logic [TOKEN_DATA_W-1:0] expected;
      int words;
      command_word = reads[key];
      words = read_words(command_word);
      data = '0;
      for (int word = 0; word < words; word++) read_reg(REG_RESP_DATA + 16'(4 * word), data[32*word+:32]);
      write_reg(REG_RESP_POP, 32'h1);
      responses++;
      if (status_e'(status[RESP_STATUS_LSB+:4]) != STATUS_OK)
        dtx_report::error($sformatf("read token %s to stage %0d: status %s", command_word.op.name(),
                                    command_word.stage, status_e'(status[RESP_STATUS_LSB+:4])));

      // Every write queued before the read is now in place
      model.tables.fence(int'(command_word.stage), read_issue[key], clock.cycle);
      case (command_word.op)
        TOK_REG_READ, TOK_COUNTER_READ: model.tables.read_returned(command_word, data[127:0]);
        TOK_METER_READ: begin
          expected = TOKEN_DATA_W'(model.tables.meter_value(int'(command_word.stage),
                                                            int'(command_word.addr[9:0])));
          if (scoreboard.outstanding() == 0 && data !== expected)
            dtx_report::error($sformatf("meter %0d of stage %0d reads %h, expected %h",
                                        command_word.addr[9:0], command_word.stage,
                                        data[METER_BITS-1:0], expected[METER_BITS-1:0]));
          else dtx_report::pass();
        end
        default: begin
          expected = model.tables.table_read(
              command_word, model.tables.possible(int'(command_word.stage), read_issue[key]));
          if (!$isunknown(expected) && data !== expected)
            dtx_report::error($sformatf("%s of stage %0d address %h reads %h, expected %h",
                                        command_word.op.name(), command_word.stage,
                                        command_word.addr, data[415:0], expected[415:0]));
          else dtx_report::pass();
        end
      endcase
      reads.delete(key);
      read_issue.delete(key);
    endtask

    // Build a read or write token for a table of a stage
    function token_t table_token(int stage, token_op_e op, logic [TOKEN_ADDR_W-1:0] address,
                                 logic [TOKEN_DATA_W-1:0] data = '0);
      token_t command_word;
      command_word.stage = stage_t'(stage);
      command_word.op = op;
      command_word.tag = 8'(next_tag);
      command_word.addr = address;
      command_word.data = data;
      next_tag = (next_tag % 255) + 1;
      return command_word;
    endfunction

    // Queue a read behind the earlier writes of every stage that has any and wait for it, so
    // that packets admitted from now on see those writes
    task fence();
      int stages[$];
      model.tables.unfenced(stages);
      foreach (stages[i]) token(table_token(stages[i], TOK_REG_READ, '0));
      wait_responses();
      model.tables.compact(scoreboard.oldest_in_cycle());
    endtask

    // Check the register and counter reads made under traffic against serial execution
    function void check_stateful_reads();
      string failures[$];
      int checked;
      checked = model.tables.check_reads(failures);
      foreach (failures[i]) dtx_report::error(failures[i]);
      if (failures.size() == 0 && checked > 0) dtx_report::pass();
      $display("[%0t] %0d stateful reads checked against serial execution", $time, checked);
    endfunction

    // Issue the table entries of a program
    task insert_entries(dtx_program program_file);
      foreach (program_file.lines[i]) begin
        token_t command_word;
        if (program_file.lines[i].kind != LINE_TOKEN) continue;
        command_word = program_file.lines[i].token;
        command_word.tag = 8'(next_tag);
        next_tag = (next_tag % 255) + 1;
        token(command_word);
        if (outstanding.size() > 64) poll();
      end
      wait_responses();
      if (table_writes > 0) fence();
    endtask

    // Compare the hardware counters with the model
    task check_counters();
      logic [31:0] value;
      for (int src = 0; src < int'(NUM_SOURCES); src++) begin
        read_reg(REG_PKT_IN + 16'(4 * src), value);
        compare_counter($sformatf("packets in, source %0d", src), value, model.packets_in[src]);
        read_reg(REG_PKT_OUT + 16'(4 * src), value);
        compare_counter($sformatf("packets out, source %0d", src), value, model.packets_out[src]);
      end
      for (int reason = 0; reason < int'(NUM_REASONS); reason++) begin
        if (reason > int'(RSN_EMIT_OVERFLOW) && reason < int'(RSN_REJECT_FIRST)) continue;
        read_reg(REG_DROP_COUNT + 16'(4 * reason), value);
        compare_counter($sformatf("drops for %s", reason_name(reason_t'(reason))), value,
                        model.drop_count[reason]);
        read_reg(REG_PUNT_COUNT + 16'(4 * reason), value);
        compare_counter($sformatf("punts for %s", reason_name(reason_t'(reason))), value,
                        model.punt_count[reason]);
        if (reason >= int'(RSN_ACTION_FIRST)) continue;
        read_reg(REG_PARSE_ERROR_COUNT + 16'(4 * reason), value);
        compare_counter($sformatf("errors for %s", reason_name(reason_t'(reason))), value,
                        model.error_count[reason]);
      end
    endtask

    local function void compare_counter(string name, logic [31:0] value, longint expected);
      if (value !== 32'(expected))
        dtx_report::error($sformatf("counter %s is %0d, expected %0d", name, value, expected));
      else dtx_report::pass();
    endfunction
  endclass

  // Ingress tables: one random test configuration, randomized once per test
  class dtx_ingress_config;
    rand int unsigned route_block;
    rand int unsigned routes16;
    rand int unsigned routes24;
    rand int unsigned acl_rules;
    rand int unsigned frames;
    rand int unsigned small_percent;
    rand int unsigned large_percent;
    rand int unsigned error_percent;
    rand int unsigned unrouted_percent;
    rand int unsigned acl_percent;
    rand int unsigned ready_percent;
    rand int unsigned hold_cycles;
    rand bit paced;
    rand bit commit_midway;

    constraint c_program {route_block inside {[64 : 1500]};}
    constraint c_tables {
      routes16 inside {[4 : 24]};
      routes24 inside {[2 : 12]};
      acl_rules inside {[4 : 40]};
    }
    constraint c_traffic {
      frames inside {[400 : 900]};
      small_percent + large_percent <= 90;
      small_percent inside {[10 : 70]};
      large_percent inside {[0 : 30]};
      error_percent <= 4;
      unrouted_percent <= 15;
      acl_percent <= 30;
    }
    constraint c_backpressure {
      ready_percent inside {[50 : 100]};
      hold_cycles inside {0, [200 : 2000]};
    }

    function string describe();
      return $sformatf(
          "pool block %0d, %0d /16 and %0d /24 routes, %0d ACL rules, %0d frames (%0d%% small, %0d%% large), errors %0d%%, unrouted %0d%%, ACL hits %0d%%, ready %0d%%, hold %0d, paced %0d, commit %0d",
          route_block, routes16, routes24, acl_rules, frames, small_percent, large_percent,
          error_percent, unrouted_percent, acl_percent, ready_percent, hold_cycles, paced,
          commit_midway);
    endfunction
  endclass

endpackage
