// Top-level tests

package dtx_test_pkg;

  import dtx_pkg::*;
  import dtx_reg_pkg::*;
  import dtx_model_pkg::*;
  import dtx_pipe_model_pkg::*;
  import dtx_case_pkg::*;
  import dtx_tb_pkg::*;

  localparam int unsigned STAGE_SPARE = 2;
  localparam int unsigned STAGE_IDLE = 3;

  class dtx_env;
    virtual dtx_clock_if clock;
    dtx_pipe_model model;
    dtx_scoreboard scoreboard;
    dtx_axil_driver axil;
    dtx_config control;
    dtx_stream_driver drivers[NUM_SOURCES];
    dtx_stream_sink sinks[NUM_SOURCES];
    string cases;
    string test;
    int seed;
    dtx_program programs[string];
    dtx_packet frame_sets[string][$];

    function new(virtual dtx_clock_if clock_if, virtual dtx_axis_if channel0,
                 virtual dtx_axis_if channel1, virtual dtx_axis_if cpu, virtual dtx_axis_if output0,
                 virtual dtx_axis_if output1, virtual dtx_axis_if punt, virtual dtx_axil_if bus,
                 bit egress = 1'b0);
      clock = clock_if;
      model = new(egress);
      scoreboard = new(model, clock);
      scoreboard.egress = egress;
      axil = new(clock, bus);
      control = new(axil, model, scoreboard, clock);
      drivers[0] = new(clock, channel0, 0);
      drivers[1] = new(clock, channel1, 1);
      drivers[2] = new(clock, cpu, 2);
      sinks[0] = new(clock, output0, 0);
      sinks[1] = new(clock, output1, 1);
      sinks[2] = new(clock, punt, 2);
      for (int s = 0; s < int'(NUM_SOURCES); s++) begin
        drivers[s].scoreboard = scoreboard;
        drivers[s].egress     = egress;
        sinks[s].scoreboard   = scoreboard;
      end
    endfunction

    // Case files

    function dtx_program program_of(string name);
      if (!programs.exists(name)) begin
        dtx_program program_file;
        program_file = new();
        if (!program_file.load({cases, "/", name, ".prog"}))
          dtx_report::error($sformatf("program %s not found under %s", name, cases));
        programs[name] = program_file;
      end
      return programs[name];
    endfunction

    function void packets_of(string name, ref dtx_packet packets[$]);
      if (!frame_sets.exists(name)) begin
        dtx_packet loaded[$];
        if (!load_packets({cases, "/", name, ".pkts"}, loaded))
          dtx_report::error($sformatf("packets %s not found under %s", name, cases));
        frame_sets[name] = loaded;
      end
      packets = frame_sets[name];
    endfunction

    // Return a fresh copy of a frame for one source
    function dtx_packet copy(dtx_packet original, int src, bit out_channel = 1'b0,
                             bit error = 1'b0);
      dtx_packet packet;
      packet = new(src, original.data, error, out_channel, original.name);
      return packet;
    endfunction

    // Queue frames from a packet file, round-robin over the channels
    function void queue_frames(string name, int count, int sources = 2, int cpu_percent = 0);
      dtx_packet packets[$];
      packets_of(name, packets);
      if (packets.size() == 0) return;
      for (int i = 0; i < count; i++) begin
        dtx_packet original;
        int src;
        original = packets[i%packets.size()];
        src = (sources == 1) ? 0 : i % 2;
        if (cpu_percent > 0 && $urandom_range(99) < cpu_percent) begin
          dtx_packet injected;
          injected = copy(original, int'(SRC_CPU), 1'($urandom_range(1)));
          // Mark the source MAC so that a CPU frame never equals a channel frame
          if (injected.data.size() >= 12) injected.data[11] = injected.data[11] ^ 8'h80;
          drivers[SRC_CPU].backlog.push_back(injected);
        end else begin
          drivers[src].backlog.push_back(copy(original, src));
        end
      end
    endfunction

    // Bring-up

    task start();
      // Assert reset with an edge before the first clock, so that asynchronous resets act
      clock.rst_n = 1'b1;
      axil.idle();
      #100;
      clock.rst_n = 1'b0;
      for (int s = 0; s < int'(NUM_SOURCES); s++) begin
        automatic int index = s;
        fork
          drivers[index].run();
          sinks[index].run();
        join_none
      end
    endtask

    // Hold reset, then release it at a falling edge
    task reset(int cycles = 20);
      @(negedge clock.clk);
      clock.rst_n = 1'b0;
      foreach (drivers[s]) drivers[s].flush();
      foreach (sinks[s]) sinks[s].flush();
      repeat (cycles) @(negedge clock.clk);
      model.reset();
      scoreboard.clear();
      control.clear();
      foreach (drivers[s]) drivers[s].clear_stats();
      clock.rst_n = 1'b1;
    endtask

    // Load one or two programs, commit, enable and insert the table entries
    task bring_up(string active_name, string shadow_name = "");
      dtx_program active;
      dtx_program shadow;
      active = program_of(active_name);
      shadow = program_of((shadow_name == "") ? active_name : shadow_name);
      scoreboard.program_name = active_name;
      control.wait_init();
      $display("[%0t] loading %s into bank %0d", $time, active_name, !model.active_epoch);
      control.load(active, !model.active_epoch);
      control.commit();
      $display("[%0t] loading %s into bank %0d", $time,
               (shadow_name == "") ? active_name : shadow_name, !model.active_epoch);
      control.load(shadow, !model.active_epoch);
      control.insert_entries(active);
      if (shadow_name != "") control.insert_entries(shadow);
      control.write_reg(REG_CONTROL, 32'h1 << CONTROL_ENABLE_BIT);
      $display("[%0t] %0d table commands answered", $time, control.responses);
    endtask

    // Wait for every queued frame to leave
    task drain(int limit = 400000);
      longint unsigned begin_cycle;
      begin_cycle = clock.cycle;
      forever begin
        bit idle;
        idle = scoreboard.outstanding() == 0;
        foreach (drivers[s]) idle = idle && drivers[s].done();
        if (idle) break;
        if (scoreboard.egress && clock.cycle % 128 == 0) scoreboard.retire_discarded();
        if (clock.cycle - begin_cycle > longint'(limit)) begin
          foreach (scoreboard.pending[s]) begin
            foreach (scoreboard.pending[s][i]) begin
              if (i < 4)
                dtx_report::error($sformatf(
                                  "source %0d seq %0d (%s) never left",
                                  s,
                                  scoreboard.pending[s][i].seq,
                                  scoreboard.pending[s][i].name
                                  ));
            end
            if (scoreboard.pending[s].size() > 0)
              dtx_report::error($sformatf(
                                "source %0d: %0d packets lost", s, scoreboard.pending[s].size()));
          end
          foreach (drivers[s]) begin
            if (!drivers[s].done())
              dtx_report::error(
                  $sformatf("source %0d: %0d frames never admitted", s, drivers[s].backlog.size()));
          end
          return;
        end
        @(negedge clock.clk);
      end
      repeat (50) @(negedge clock.clk);
    endtask

    task wait_cycles(int cycles);
      repeat (cycles) @(negedge clock.clk);
    endtask

    function void set_backpressure(int percent);
      foreach (sinks[s]) sinks[s].ready_percent = percent;
    endfunction

    // Report the rate figures of a line-rate run
    function void report_rate(string label);
      foreach (drivers[s]) begin
        if (s == int'(SRC_CPU) || drivers[s].frames == 0) continue;
        $display(
            "%s: channel %0d offered %0.2f Gb/s, %0d frames, %0d stall cycles, %0d frames late, max lag %0.2f ns",
            label, s, drivers[s].throughput(), drivers[s].frames, drivers[s].stall_cycles,
            drivers[s].late_frames, real'(drivers[s].max_lag_ps) / 1000.0);
        if (drivers[s].late_frames > 0)
          dtx_report::error($sformatf("%s: channel %0d fell behind line rate", label, s));
      end
      $display(
          "%s: latency max %0d cycles, mean %0.1f cycles over %0d packets", label,
          scoreboard.max_latency,
          (scoreboard.latency_count == 0) ? 0.0 : real'(scoreboard.latency_sum) / real'(scoreboard.latency_count),
          scoreboard.latency_count);
    endfunction

    // Tests

    // Latency is checked only on traffic paced at line rate, because faster input queues up
    task test_smoke();
      bring_up("datacenter");
      scoreboard.latency_check = 1'b1;
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      queue_frames("datacenter", 38);
      drain();
      control.check_counters();
    endtask

    task test_programs();
      string names[$] = '{"datacenter", "provider", "enterprise", "tunnel", "deep16"};
      foreach (names[n]) begin
        if (n > 0) reset();
        $display("[%0t] program %s", $time, names[n]);
        bring_up(names[n]);
        scoreboard.latency_check = 1'b1;
        drivers[0].paced = 1'b1;
        drivers[1].paced = 1'b1;
        queue_frames(names[n], 2 * 48, 2, 10);
        drain();
        control.check_counters();
      end
    endtask

    task test_line_rate(string program_name, int size);
      int count;
      string label;
      if (!$value$plusargs("FRAMES=%d", count))
        count = (size <= 128) ? 1200 : (size <= 512) ? 400 : 160;
      label = $sformatf("%s line rate %0d bytes", program_name, size);
      bring_up(program_name);
      scoreboard.latency_check = 1'b1;
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      queue_frames($sformatf("%s_%0d", program_name, size), 2 * count);
      drain();
      report_rate(label);
      control.check_counters();
    endtask

    task test_backpressure();
      bring_up("datacenter");
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      queue_frames("datacenter", 3000);
      for (int s = 0; s < int'(NUM_SOURCES); s++) begin
        wait_cycles(500);
        $display("[%0t] holding output %0d for 4000 cycles", $time, s);
        sinks[s].hold = 1'b1;
        wait_cycles(4000);
        sinks[s].hold = 1'b0;
      end
      $display("[%0t] random backpressure", $time);
      set_backpressure(40);
      wait_cycles(4000);
      set_backpressure(100);
      drain();
      control.check_counters();
    endtask

    // Frame of a given length taken from a routed frame, with its payload extended
    function dtx_packet sized(string name, int length, int src);
      dtx_packet   packets[$];
      byte_queue_t data;
      packets_of("datacenter", packets);
      data = packets[0].data;
      while (data.size() > length) void'(data.pop_back());
      while (data.size() < length) data.push_back(8'(data.size()));
      sized = new(src, data, 1'b0, 1'b0, name);
    endfunction

    task test_input_errors();
      scoreboard.dump_enabled = 1'b0;
      bring_up("datacenter");
      for (int s = 0; s < int'(NUM_SOURCES); s++) begin
        int lengths[$] = '{1, 10, 13, 14, 60, 10000, 9216, 9217};
        foreach (lengths[i])
        drivers[s].backlog.push_back(sized($sformatf("len%0d", lengths[i]), lengths[i], s));
        drivers[s].backlog.push_back(copy(sized("error_flag", 128, s), s, 1'b0, 1'b1));
        drivers[s].backlog.push_back(copy(sized("runt_error", 12, s), s, 1'b0, 1'b1));
      end
      drain();
      $display("[%0t] small frame limits", $time);
      control.write_reg(REG_FRAME_LIMIT1, 32'd200);
      control.write_reg(REG_FRAME_LIMIT_CPU, 32'd100);
      for (int s = 1; s < int'(NUM_SOURCES); s++) begin
        int lengths[$] = '{99, 100, 101, 199, 200, 201, 300, 1518};
        foreach (lengths[i])
        drivers[s].backlog.push_back(sized($sformatf("len%0d", lengths[i]), lengths[i], s));
      end
      drain();
      control.write_reg(REG_FRAME_LIMIT1, 32'(MAX_FRAME_BYTES));
      control.write_reg(REG_FRAME_LIMIT_CPU, 32'(MAX_FRAME_BYTES));
      control.check_counters();
    endtask

    task test_reset_traffic();
      bring_up("datacenter");
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      queue_frames("datacenter_128", 4000);
      queue_frames("datacenter", 40, 1, 50);
      wait_cycles(3000);
      $display("[%0t] reset in mid-traffic", $time);
      reset(30);
      bring_up("datacenter");
      scoreboard.latency_check = 1'b1;
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      queue_frames("datacenter", 200, 2, 10);
      drain();
      control.check_counters();
    endtask

    task test_first_cycle();
      logic [31:0] value;
      logic [1:0] response;
      dtx_packet packets[$];
      bit early;
      @(negedge clock.clk);
      clock.rst_n = 1'b0;
      wait_cycles(20);
      model.reset();
      scoreboard.clear();
      packets_of("datacenter", packets);
      drivers[0].backlog.push_back(copy(packets[0], 0));

      // Release reset between edges, then offer a register read and a beat at once
      @(posedge clock.clk);
      #1000;
      clock.rst_n = 1'b1;
      @(negedge clock.clk);
      fork
        axil.read(REG_ID, value, response, 1'b1);
      join_none
      early = 1'b0;
      for (int i = 0; i < 200; i++) begin
        #1;
        if (drivers[0].port.tvalid !== 1'b1 && i == 0)
          dtx_report::error("stream beat not offered in the first cycle after reset");
        if (drivers[0].port.tready === 1'b1) early = 1'b1;
        @(negedge clock.clk);
      end
      wait (!axil.busy);
      if (response !== RESP_OKAY || value !== ID_VALUE)
        dtx_report::error($sformatf("first read of ID: %h response %b", value, response));
      else dtx_report::pass();
      if (early) dtx_report::error("tready before the first commit and enable");
      bring_up("datacenter");
      queue_frames("datacenter", 20);
      drain();
      control.check_counters();
    endtask

    task test_slverr();
      logic [31:0] status;
      logic [1:0] response;
      dtx_program program_file;
      hash_cfg_t polynomial;
      bring_up("datacenter");
      program_file = program_of("datacenter");

      $display("[%0t] write to the active bank", $time);
      control.cfg_write(model.active_epoch, int'(CFG_EMIT), 0, 0, '0, 0);
      $display("[%0t] write to a missing target", $time);
      control.cfg_write(!model.active_epoch, 15, 0, 0, '0, 0);
      $display("[%0t] hash write to a stage with live entries", $time);
      polynomial.polynomial = 32'h1EDC6F41;
      polynomial.byte_mask  = '1;
      control.cfg_write(!model.active_epoch, int'(CFG_HASH), 0, 0, 512'(polynomial), 0);

      $display("[%0t] commit while draining", $time);
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      queue_frames("datacenter_64", 600);
      wait_cycles(400);
      control.commit(1'b1);
      control.commit(1'b0);
      control.read_reg(REG_COMMIT_STATUS, status);
      if (!status[COMMIT_DRAINING_BIT]) dtx_report::error("draining bit clear while draining");
      control.cfg_write(!model.active_epoch, int'(CFG_EMIT), 0, 0, '0, 0);
      drain();
      control.wait_drained(!model.active_epoch);
      control.read_reg(REG_COMMIT_STATUS, status);
      if (status[COMMIT_DRAINING_BIT]) dtx_report::error("draining bit set after drain");
      control.commit(1'b1);

      $display("[%0t] commit in the cycle after a polynomial write", $time);
      polynomial.polynomial = 32'h741B8CD7;
      polynomial.byte_mask  = '1;
      for (int word = 0; word < int'(STAGING_WORDS); word++)
        control.write_reg(REG_STAGING + 16'(4 * word), 32'(512'(polynomial) >> (32 * word)));
      control.write_reg(REG_CFG_WRITE, {
                        !model.active_epoch, 1'b0, 6'(CFG_HASH), 4'h0, 4'(STAGE_IDLE), 16'd0});
      model.cfg_write(!model.active_epoch, int'(CFG_HASH), STAGE_IDLE, 0, 512'(polynomial));
      axil.write(REG_COMMIT, 32'h1, response, 1'b1);
      control.check_response("commit after a polynomial write", response, 1'b0);
      for (int i = 0; i < 10000; i++) begin
        control.read_reg(REG_COMMIT_STATUS, status);
        if (!status[COMMIT_ENGINE_BUSY_BIT]) break;
      end
      control.commit(1'b1);

      // Leave both banks alike
      control.wait_drained(!model.active_epoch);
      control.cfg_write(!model.active_epoch, int'(CFG_HASH), STAGE_IDLE, 0, 512'(polynomial));
      queue_frames("datacenter", 40);
      drain();
      control.check_counters();
    endtask

    task test_commit_traffic();
      scoreboard.dump_enabled = 1'b0;
      bring_up("datacenter", "enterprise");
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      for (int i = 0; i < 6; i++) begin
        queue_frames("datacenter", 300);
        queue_frames("enterprise", 300);
      end
      for (int i = 0; i < 6; i++) begin
        wait_cycles(1500);
        $display("[%0t] commit %0d under traffic", $time, i);
        control.commit(1'b1);
        control.wait_drained(!model.active_epoch);
      end
      drain();
      control.check_counters();
    endtask

    task test_commit_deep();
      dtx_packet packets[$];
      dtx_packet deep;
      scoreboard.dump_enabled = 1'b0;
      bring_up("deep16", "datacenter");
      packets_of("deep16", packets);
      deep = packets[14];
      drivers[0].beat_gap = 60;
      drivers[0].backlog.push_back(copy(deep, 0));
      queue_frames("deep16", 16, 1);
      queue_frames("datacenter", 40);
      wait (drivers[0].active);
      wait_cycles(30);
      $display("[%0t] commit while a deep packet is being parsed", $time);
      control.commit(1'b1);
      drain();
      drivers[0].beat_gap = 0;
      control.check_counters();
    endtask

    task test_token_race();
      dtx_program program_file;
      dtx_packet packets[$];
      token_t entry_token;
      exact_entry_t entry;
      scoreboard.dump_enabled = 1'b0;
      bring_up("datacenter");
      program_file = program_of("datacenter");
      packets_of("datacenter", packets);

      // Take the first L2 entry, which the bridge0 frame hits
      foreach (program_file.lines[i]) begin
        if (program_file.lines[i].kind == LINE_TOKEN && program_file.lines[i].stage == 0) begin
          entry = program_file.lines[i].token.data[$bits(exact_entry_t)-1:0];
          if (entry.key[127:80] == 48'h0210_0000_0000) break;
        end
      end
      foreach (packets[i]) begin
        if (packets[i].name == "bridge0") begin
          for (int n = 0; n < 600; n++) drivers[n%2].backlog.push_back(copy(packets[i], n % 2));
        end
      end
      for (int n = 0; n < 24; n++) begin
        wait_cycles(20 + $urandom_range(40));
        entry.action_data[15:8] = 8'(1 + n % 6);
        entry_token = control.exact_token(0, TOK_EXACT_MODIFY, entry);
        control.token(entry_token);
        control.wait_responses();
      end
      drain();
      control.check_counters();
    endtask

    task test_insert_stream();
      int inserts;
      logic [EXACT_KEY_W-1:0] keys[$];
      if (!$value$plusargs("INSERTS=%d", inserts)) inserts = 2000;
      bring_up("datacenter");
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      queue_frames("datacenter_128", 6000);
      for (int n = 0; n < inserts; n++) begin
        exact_entry_t entry;
        int kind;
        entry = '0;
        kind = $urandom_range(99);
        entry.epoch_mask = 2'b11;
        entry.action_id = 5'(1);
        entry.action_data = {$urandom, $urandom};
        if (kind < 70 || keys.size() == 0) begin
          entry.key = {$urandom, $urandom, $urandom, $urandom};
          keys.push_back(entry.key);
          control.token(control.exact_token(STAGE_SPARE, TOK_EXACT_INSERT, entry));
        end else if (kind < 78) begin
          entry.key = keys[$urandom_range(keys.size()-1)];
          control.token(control.exact_token(STAGE_SPARE, TOK_EXACT_INSERT, entry));
        end else if (kind < 86) begin
          entry.key = keys[$urandom_range(keys.size()-1)];
          control.token(control.exact_token(STAGE_SPARE, TOK_EXACT_DELETE, entry));
        end else if (kind < 92) begin
          entry.key = keys[$urandom_range(keys.size()-1)];
          control.token(control.exact_token(STAGE_SPARE, TOK_EXACT_MODIFY, entry));
        end else if (kind < 97) begin
          entry.key = {$urandom, $urandom, $urandom, $urandom};
          control.token(control.exact_token(STAGE_SPARE, TOK_EXACT_DELETE, entry));
        end else begin
          entry.key = {$urandom, $urandom, $urandom, $urandom};
          entry.epoch_mask = 2'b00;
          control.token(control.exact_token(STAGE_SPARE, TOK_EXACT_INSERT, entry));
        end
        if (n % 200 == 0)
          $display("[%0t] %0d commands issued, %0d answered", $time, n, control.responses);
      end
      control.wait_responses();
      $display("[%0t] %0d commands answered", $time, control.responses);
      foreach (drivers[s]) drivers[s].flush();
      drain();
      control.check_counters();
    endtask

    task test_cpu_slow();
      dtx_packet packets[$];
      bring_up("datacenter");
      scoreboard.latency_check = 1'b1;
      drivers[0].paced = 1'b1;
      drivers[SRC_CPU].beat_gap = 20;
      queue_frames("datacenter_128", 1500, 1);
      packets_of("datacenter_1518", packets);
      for (int i = 0; i < 6; i++)
        drivers[SRC_CPU].backlog.push_back(copy(packets[i], int'(SRC_CPU), 1'b0));
      drain();
      report_rate("slow CPU injection");
      control.check_counters();
    endtask

    task test_random_traffic();
      string names[$] = '{"datacenter", "enterprise", "provider", "tunnel"};
      string name;
      name = names[seed%names.size()];
      bring_up(name);
      drivers[0].paced = 1'($urandom_range(1));
      drivers[1].paced = 1'($urandom_range(1));
      queue_frames(name, 1500, 2, 8);
      for (int s = 0; s < int'(NUM_SOURCES); s++) begin
        foreach (drivers[s].backlog[i]) drivers[s].backlog[i].error = ($urandom_range(99) < 3);
      end
      set_backpressure(60 + $urandom_range(40));
      wait_cycles(3000);
      set_backpressure(100);
      drain();
      control.check_counters();
    endtask

    // Test groups, each in its own file
    `include "dtx_tests_ingress.svh"
    `include "dtx_tests_egress.svh"
    `include "dtx_tests_hitless.svh"

    task run();
      string dump_path;
      int dump_limit;
      test  = "smoke";
      seed  = 1;
      cases = "dv/tests/cases";
      void'($value$plusargs("TEST=%s", test));
      void'($value$plusargs("SEED=%d", seed));
      void'($value$plusargs("CASES=%s", cases));
      void'($urandom(seed));
      scoreboard.test_name = test;
      if ($value$plusargs("DUMP=%s", dump_path)) begin
        scoreboard.dump = $fopen(dump_path, "a");
        if (scoreboard.dump == 0) dtx_report::error($sformatf("cannot open %s", dump_path));
      end
      if ($value$plusargs("DUMP_LIMIT=%d", dump_limit)) scoreboard.dump_limit = dump_limit;

      $display("[%0t] test %s, seed %0d", $time, test, seed);
      start();
      if (test != "first_cycle" && test != "egress_first_cycle") reset();
      case (test)
        "smoke": test_smoke();
        "programs": test_programs();
        "line_rate_64": test_line_rate("datacenter", 64);
        "line_rate_65": test_line_rate("datacenter", 65);
        "line_rate_128": test_line_rate("datacenter", 128);
        "line_rate_512": test_line_rate("datacenter", 512);
        "line_rate_1518": test_line_rate("datacenter", 1518);
        "tunnel_rate_64": test_line_rate("tunnel", 64);
        "tunnel_rate_65": test_line_rate("tunnel", 65);
        "tunnel_rate_128": test_line_rate("tunnel", 128);
        "tunnel_rate_512": test_line_rate("tunnel", 512);
        "tunnel_rate_1518": test_line_rate("tunnel", 1518);
        "backpressure": test_backpressure();
        "input_errors": test_input_errors();
        "reset_traffic": test_reset_traffic();
        "first_cycle": test_first_cycle();
        "slverr": test_slverr();
        "commit_traffic": test_commit_traffic();
        "commit_deep": test_commit_deep();
        "token_race": test_token_race();
        "insert_stream": test_insert_stream();
        "cpu_slow": test_cpu_slow();
        "random_traffic": test_random_traffic();
        default: begin
          bit found;
          run_ingress_test(test, found);
          if (!found) run_egress_test(test, found);
          if (!found) run_hitless_test(test, found);
          if (!found) dtx_report::error($sformatf("unknown test %s", test));
        end
      endcase
      finish();
    endtask

    function void finish();
      $display("[%0t] test %s: %0d packets checked, %0d outputs, %s", $time, test,
               scoreboard.matched, scoreboard.received,
               (dtx_report::errors == 0) ? "PASS" : "FAIL");
      if (scoreboard.dump != 0) $fclose(scoreboard.dump);
      $display("%0d passed, %0d failed", dtx_report::checks, dtx_report::errors);
      $finish;
    endfunction
  endclass

endpackage
