// Hitless top-level tests

    localparam int unsigned BRIDGE_STAGE = 0;
    localparam int unsigned ROUTE_STAGE = 1;
    localparam int unsigned HELD_KEYS = 24;
    localparam int unsigned FLAP_KEYS = 8;
    localparam int unsigned ROUTE_SLOTS = 8;
    localparam logic [12:0] ROUTE_ROW = 13'h0B00 >> 3;
    localparam logic [7:0] ROUTE6_FIRST = 8'h31;

    // Churn state shared by the traffic feeder and the control thread
    exact_entry_t bridge_template;
    logic [47:0] held_macs[$];
    logic [47:0] flap_macs[$];
    bit flap_present[$];
    int route_hops[ROUTE_SLOTS];
    int route6_hops[ROUTE_SLOTS];
    logic [47:0] barrier_macs[$];
    bit feeding;
    longint unsigned churn_frames;
    longint unsigned route_frames;
    longint unsigned mpls_frames;

    // Next hops with a route record of their own family
    int hops4[$] = '{1, 2, 3, 4, 5, 6, 7, 8};
    int hops6[$] = '{20, 21, 22, 90, 91, 92, 93, 94, 95, 96, 97, 98, 99, 100};

    // Frame builders

    function byte_queue_t ipv6_frame(logic [63:0] destination, int length, int sport);
      byte_queue_t frame;
      logic [47:0] router;
      int payload;
      router  = 48'h0200_0000_00FE;
      payload = length - 54;
      for (int i = 5; i >= 0; i--) frame.push_back(router[8*i+:8]);
      frame.push_back(8'h02);
      frame.push_back(8'h99);
      for (int i = 0; i < 3; i++) frame.push_back(8'h00);
      frame.push_back(8'h02);
      frame.push_back(8'h86);
      frame.push_back(8'hDD);

      // Fixed header, then source 2001:db8:99::1
      frame.push_back(8'h60);
      for (int i = 0; i < 3; i++) frame.push_back(8'h00);
      frame.push_back(8'(payload >> 8));
      frame.push_back(8'(payload));
      frame.push_back(8'd17);
      frame.push_back(8'd64);
      frame.push_back(8'h20);
      frame.push_back(8'h01);
      frame.push_back(8'h0D);
      frame.push_back(8'hB8);
      frame.push_back(8'h00);
      frame.push_back(8'h99);
      for (int i = 0; i < 9; i++) frame.push_back(8'h00);
      frame.push_back(8'h01);
      for (int i = 7; i >= 0; i--) frame.push_back(destination[8*i+:8]);
      for (int i = 0; i < 7; i++) frame.push_back(8'h00);
      frame.push_back(8'h01);

      // UDP with zero checksum
      frame.push_back(8'(sport >> 8));
      frame.push_back(8'(sport));
      frame.push_back(8'h12);
      frame.push_back(8'hB5);
      frame.push_back(8'(payload >> 8));
      frame.push_back(8'(payload));
      frame.push_back(8'h00);
      frame.push_back(8'h00);
      while (frame.size() < length) frame.push_back(8'(frame.size() * 5));
      return frame;
    endfunction

    // One MPLS label with bottom of stack in front of an IPv4 frame of the same length
    function byte_queue_t mpls_frame(logic [31:0] destination, int length, int sport);
      byte_queue_t frame;
      frame = ipv4_frame({8'd13, 24'(sport * 977)}, destination, length - 4, 1'b0, 64, sport);
      frame[12] = 8'h88;
      frame[13] = 8'h47;
      frame.insert(14, 8'h40);
      frame.insert(15, 8'h01);
      frame.insert(16, 8'h21);
      frame.insert(17, 8'd64);
      return frame;
    endfunction

    function byte_queue_t bridged_frame(logic [47:0] mac, int length, int sport);
      byte_queue_t frame;
      frame = ipv4_frame({8'd13, 24'(sport)}, {8'd13, 24'(sport * 31)}, length, 1'b0, 64, sport);
      for (int i = 0; i < 6; i++) frame[i] = mac[8*(5-i)+:8];
      return frame;
    endfunction

    // Frame sizes: half at 64 bytes, the rest spread up to 1518
    function int mixed_size();
      int sizes[$] = '{65, 96, 128, 256, 512, 1024, 1518};
      if ($urandom_range(1) == 0) return 64;
      return sizes[$urandom_range(sizes.size() - 1)];
    endfunction

    // Frames to the bridge keys of a key-layout change, and routed frames through the router key
    bit layout_mix;
    logic [47:0] layout_macs[$];

    function dtx_packet layout_frame(int src, int number);
      byte_queue_t data;
      int size;
      int sport;
      size  = mixed_size();
      sport = 1024 + $urandom_range(60000);
      if ($urandom_range(3) == 0)
        data = ipv4_frame({8'd13, 24'($urandom)}, {16'h0A01, 16'($urandom)}, size, 1'b0, 64, sport);
      else data = bridged_frame(layout_macs[$urandom_range(layout_macs.size()-1)], size, sport);
      layout_frame = new(src, data, 1'b0, 1'b0, $sformatf("layout%0d", number));
    endfunction

    // One frame of the hitless mix for a channel
    function dtx_packet hitless_frame(int src, int number);
      byte_queue_t data;
      string name;
      int kind;
      int size;
      int sport;
      kind  = $urandom_range(99);
      size  = mixed_size();
      sport = 1024 + $urandom_range(60000);
      if (kind < 25) begin
        data = ipv4_frame({8'd13, 24'($urandom)}, {8'd11, 8'($urandom_range(ROUTE_SLOTS - 1)),
                                                    16'($urandom)}, size, 1'($urandom_range(1)),
                          64, sport);
        name = "route4";
        route_frames++;
      end else if (kind < 40) begin
        data = ipv6_frame({8'(ROUTE6_FIRST + 8'($urandom_range(ROUTE_SLOTS - 1))), 56'($urandom)},
                          size, sport);
        name = "route6";
        route_frames++;
      end else if (kind < 55) begin
        data = mpls_frame(($urandom_range(1) == 0) ? {16'h0A01, 16'($urandom)} :
                              {8'd11, 8'($urandom_range(ROUTE_SLOTS - 1)), 16'($urandom)},
                          (size < 68) ? 68 : size, sport);
        name = "mpls";
        mpls_frames++;
      end else if (kind < 68 && barrier_macs.size() > 0) begin
        data = bridged_frame(barrier_macs[$urandom_range(barrier_macs.size()-1)], size, sport);
        name = "barrier";
      end else if (kind < 80) begin
        data = bridged_frame(held_macs[$urandom_range(held_macs.size()-1)], size, sport);
        name = "held";
        churn_frames++;
      end else if (kind < 90) begin
        data = bridged_frame(flap_macs[$urandom_range(flap_macs.size()-1)], size, sport);
        name = "flap";
      end else begin
        data = bridged_frame({40'h02_1000_0000, 8'($urandom_range(7))}, size, sport);
        name = "bridge";
      end
      hitless_frame = new(src, data, 1'b0, 1'b0, $sformatf("%s%0d", name, number));
    endfunction

    // Keep both channels busy at line rate until feeding is cleared. An empty backlog would
    // let the pacing schedule fall behind and count every later frame as late.
    task feed_channels();
      int number;
      number = 0;
      while (feeding) begin
        for (int src = 0; src < int'(NUM_CHANNELS); src++) begin
          while (drivers[src].backlog.size() < 96) begin
            drivers[src].backlog.push_back(layout_mix ? layout_frame(src, number) :
                                                         hitless_frame(src, number));
            number++;
          end
        end
        wait_cycles(16);
      end
    endtask

    // Table changes

    function exact_entry_t bridge_entry(logic [47:0] mac, int port);
      exact_entry_t entry;
      entry = bridge_template;
      entry.key = {mac, 80'h0};
      entry.action_data = 64'(port << 8);
      entry.epoch_mask = 2'b11;
      return entry;
    endfunction

    task exact_command(token_op_e op, exact_entry_t entry);
      control.token(control.exact_token(BRIDGE_STAGE, op, entry));
    endtask

    // Rewrite the segment row of 11.0.0.0/13 with one direct next hop per /16
    task write_route4();
      logic [127:0] row;
      row = '0;
      for (int slot = 0; slot < int'(ROUTE_SLOTS); slot++) row[16*slot+:16] = 16'(route_hops[slot]);
      control.token(control.table_token(ROUTE_STAGE, TOK_LPM_WRITE,
                                        TOKEN_ADDR_W'((MEM_SEGMENT << 20) | int'(ROUTE_ROW)),
                                        TOKEN_DATA_W'(row)));
    endtask

    // Rewrite the level-0 trie entry of one IPv6 /8 with a leaf next hop
    task write_route6(int slot);
      control.token(control.table_token(ROUTE_STAGE, TOK_LPM_WRITE,
                                        TOKEN_ADDR_W'((MEM_TRIE0 << 20) | int'(ROUTE6_FIRST) + slot),
                                        TOKEN_DATA_W'(route6_hops[slot])));
    endtask

    // Install the routes and keys that the traffic uses before it starts
    task hitless_setup();
      dtx_program program_file;
      program_file = program_of("dcfull");
      foreach (program_file.lines[i]) begin
        exact_entry_t entry;
        if (program_file.lines[i].kind != LINE_TOKEN || program_file.lines[i].stage != 0) continue;
        entry = program_file.lines[i].token.data[$bits(exact_entry_t)-1:0];
        if (entry.key[127:80] == 48'h0210_0000_0000) bridge_template = entry;
      end

      held_macs.delete();
      barrier_macs.delete();
      flap_macs.delete();
      flap_present.delete();
      for (int n = 0; n < int'(HELD_KEYS); n++) begin
        held_macs.push_back({40'h02_3000_0000, 8'(n)});
        exact_command(TOK_EXACT_INSERT, bridge_entry(held_macs[n], 1 + n % 6));
      end
      for (int n = 0; n < int'(FLAP_KEYS); n++) begin
        flap_macs.push_back({40'h02_3000_0001, 8'(n)});
        flap_present.push_back(1'b1);
        exact_command(TOK_EXACT_INSERT, bridge_entry(flap_macs[n], 1 + n % 6));
      end
      for (int slot = 0; slot < int'(ROUTE_SLOTS); slot++) begin
        route_hops[slot]  = hops4[slot%hops4.size()];
        route6_hops[slot] = hops6[slot%hops6.size()];
        write_route6(slot);
      end
      write_route4();
      control.fence();
      $display("[%0t] %0d bridge keys, %0d IPv4 and %0d IPv6 routes in place", $time,
               HELD_KEYS + FLAP_KEYS, ROUTE_SLOTS, ROUTE_SLOTS);
    endtask

    // Parser swaps, exact inserts and deletes, and route changes under line-rate traffic on
    // both channels. Every frame is predicted with the program and tables of its own epoch, so
    // a miss on a key present before and after its change, or a frame seen under two epochs,
    // fails as a mismatch.
    task test_hitless_update(int inserts, int deletes, int modifies, int route_changes,
                             int commits);
      logic [EXACT_KEY_W-1:0] added[$];
      int done_inserts;
      int done_deletes;
      int done_modifies;
      int done_routes;
      int done_commits;
      int steps;
      int flaps;
      int route_every;
      int commit_every;
      longint unsigned start_cycle;

      scoreboard.dump_enabled = 1'b0;
      layout_mix = 1'b0;
      bring_up_full("dcfull_mpls");
      hitless_setup();
      churn_frames = 0;
      route_frames = 0;
      mpls_frames = 0;
      foreach (drivers[s]) drivers[s].clear_stats();
      scoreboard.clear_latency();

      // Start the traffic
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      feeding = 1'b1;
      fork
        feed_channels();
      join_none
      wait_cycles(400);
      start_cycle = clock.cycle;

      // Spread route changes and commits evenly over the exact commands
      steps = inserts + deletes + modifies;
      route_every = (route_changes > 0) ? (steps + route_changes - 1) / route_changes : steps + 1;
      commit_every = steps / (commits + 1);
      done_inserts = 0;
      done_deletes = 0;
      done_modifies = 0;
      done_routes = 0;
      done_commits = 0;
      flaps = 0;
      for (int step = 0; step < steps; step++) begin
        int pick;
        exact_entry_t entry;

        // Pick an exact command by the counts still to issue
        pick = $urandom_range(steps - step - 1);
        if (pick < inserts - done_inserts) begin
          int n;
          n = $urandom_range(FLAP_KEYS - 1);
          if (step % 8 == 3 && !flap_present[n]) begin
            entry = bridge_entry(flap_macs[n], 1 + $urandom_range(5));
            flap_present[n] = 1'b1;
            flaps++;
          end else begin
            entry = bridge_entry({16'h0240, 32'($urandom)}, 1 + $urandom_range(5));
            added.push_back(entry.key);
          end
          exact_command(TOK_EXACT_INSERT, entry);
          done_inserts++;
        end else if (pick < inserts - done_inserts + deletes - done_deletes) begin
          int n;
          n = $urandom_range(FLAP_KEYS - 1);
          if ((step % 8 == 5 && flap_present[n]) || added.size() == 0) begin
            entry = bridge_entry(flap_macs[n], 1);
            flap_present[n] = 1'b0;
            flaps++;
          end else begin
            int index;
            index = $urandom_range(added.size() - 1);
            entry = bridge_entry(48'h0, 1);
            entry.key = added[index];
            added.delete(index);
          end
          exact_command(TOK_EXACT_DELETE, entry);
          done_deletes++;
        end else begin
          entry = bridge_entry(held_macs[$urandom_range(HELD_KEYS - 1)], 1 + $urandom_range(5));
          exact_command(TOK_EXACT_MODIFY, entry);
          done_modifies++;
        end
        if (step % 8 == 7) control.poll();

        // Move one IPv4 or IPv6 route to another next hop
        if (step % route_every == route_every - 1 && done_routes < route_changes) begin
          int slot;
          slot = $urandom_range(ROUTE_SLOTS - 1);
          if (done_routes % 2 == 0) begin
            route_hops[slot] = hops4[(route_hops[slot] + $urandom_range(hops4.size() - 2)) %
                                     hops4.size()];
            write_route4();
          end else begin
            int hop;
            do hop = hops6[$urandom_range(hops6.size() - 1)]; while (hop == route6_hops[slot]);
            route6_hops[slot] = hop;
            write_route6(slot);
          end
          done_routes++;
          if (done_routes % 2 == 0) control.fence();
        end

        // Swap the parser program
        if (commit_every > 0 && step % commit_every == commit_every - 1 &&
            done_commits < commits) begin
          $display("[%0t] commit %0d: parser program %s", $time, done_commits,
                   (done_commits % 2 == 0) ? "dcfull_mpls" : "dcfull");
          control.commit(1'b1);
          control.wait_drained(!model.active_epoch);
          done_commits++;
        end
        if (step % 500 == 499)
          $display("[%0t] %0d inserts, %0d deletes, %0d modifies, %0d route changes, %0d commits",
                   $time, done_inserts, done_deletes, done_modifies, done_routes, done_commits);
      end

      // Finish the changes left over by rounding, then stop the traffic
      while (done_routes < route_changes) begin
        route_hops[done_routes%ROUTE_SLOTS] = hops4[done_routes%hops4.size()];
        write_route4();
        done_routes++;
      end
      while (done_commits < commits) begin
        control.commit(1'b1);
        control.wait_drained(!model.active_epoch);
        done_commits++;
      end
      control.fence();
      feeding = 1'b0;
      drain();

      $display("hitless update: %0d inserts (%0d of flapping keys), %0d deletes, %0d modifies, %0d route changes, %0d parser swaps in %0d cycles",
               done_inserts, flaps, done_deletes, done_modifies, done_routes, done_commits,
               clock.cycle - start_cycle);
      $display("hitless update: %0d frames to bridge keys under change, %0d to changed routes, %0d MPLS frames, %0d entries in the bridge table",
               churn_frames, route_frames, mpls_frames, model.exact_count[BRIDGE_STAGE]);
      report_rate("hitless update");
      check_port_counters();
      control.check_counters();
    endtask

    // A deep packet on one channel followed by a burst of 64-byte frames behind it
    task test_deep_then_burst();
      dtx_packet packets[$];
      dtx_packet deep;
      int burst;
      if (!$value$plusargs("FRAMES=%d", burst)) burst = 600;
      bring_up("deep16");
      packets_of("deep16", packets);
      deep = packets[0];
      foreach (packets[i]) if (packets[i].name == "vlans14") deep = packets[i];
      for (int src = 0; src < int'(NUM_CHANNELS); src++) begin
        drivers[src].paced = 1'b1;
        foreach (drivers[s]) drivers[s].clear_stats();
        scoreboard.clear_latency();
        $display("[%0t] channel %0d: %s (%0d bytes), then %0d frames of 64 bytes", $time, src,
                 deep.name, deep.data.size(), burst);
        drivers[src].backlog.push_back(copy(deep, src));
        for (int n = 0; n < burst; n++) begin
          dtx_packet frame;
          frame = new(src, ipv4_frame({8'd13, 24'(n)}, {8'd10, 24'(n * 7)}, 64, 1'b0, 64,
                                      1024 + n), 1'b0, 1'b0, $sformatf("burst%0d", n));
          drivers[src].backlog.push_back(frame);
        end
        drain();
        report_rate($sformatf("deep then burst, channel %0d", src));
      end
      control.check_counters();
    endtask

    // Entries for the next epoch only, queued behind a busy insertion engine and a route write,
    // then a commit at once. A packet of the new epoch that misses one of them fails.
    task test_commit_barrier();
      int rounds;
      int fillers;
      int pending_rounds;
      longint unsigned longest;
      if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 4;
      fillers = 40;
      scoreboard.dump_enabled = 1'b0;
      layout_mix = 1'b0;
      bring_up_full();
      hitless_setup();
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      feeding = 1'b1;
      fork
        feed_channels();
      join_none
      pending_rounds = 0;
      longest = 0;

      for (int round = 0; round < rounds; round++) begin
        bit next_epoch;
        longint unsigned span;
        next_epoch = !model.active_epoch;

        // Send frames to the new keys before they exist
        for (int n = 0; n < 8; n++) barrier_macs.push_back({32'h0250_0000, 8'(round), 8'(n)});
        wait_cycles(300);

        // Fill the token queue for the bridge stage, then queue the new entries and a route
        $display("[%0t] round %0d: %0d inserts, a route write and 8 entries for epoch %0d, then a commit",
                 $time, round, fillers, next_epoch);
        for (int n = 0; n < fillers; n++)
          exact_command(TOK_EXACT_INSERT, bridge_entry({16'h0260, 8'(round), 24'($urandom)}, 2));
        route_hops[round%ROUTE_SLOTS] = hops4[(route_hops[round%ROUTE_SLOTS] + 1) % hops4.size()];
        write_route4();
        for (int n = 0; n < 8; n++) begin
          exact_entry_t entry;
          entry = bridge_entry(barrier_macs[barrier_macs.size()-8+n], 1 + (round + n) % 6);
          entry.epoch_mask = 2'b01 << next_epoch;
          exact_command(TOK_EXACT_INSERT, entry);
        end
        control.commit(1'b1);
        span = model.commits[$].end_cycle - model.commits[$].start_cycle;
        if (span > longest) longest = span;

        if (control.commit_was_pending) pending_rounds++;
        control.wait_drained(!model.active_epoch);
        wait_cycles(600);
        control.wait_responses();
        control.fence();
      end

      feeding = 1'b0;
      drain();
      $display("commit barrier: %0d rounds, %0d with the commit pending, longest request to flip %0d cycles",
               rounds, pending_rounds, longest);
      if (pending_rounds == 0)
        dtx_report::error("no commit was seen pending, so the barrier was not exercised");
      report_rate("commit barrier");
      check_port_counters();
      control.check_counters();
    endtask

    // Longest run of cycles with a CPU beat offered and not taken
    bit watching;
    int longest_cpu;

    task watch_cpu();
      int streak;
      streak = 0;
      while (watching) begin
        @(negedge clock.clk);
        #2;
        if (drivers[SRC_CPU].port.tvalid === 1'b1 && drivers[SRC_CPU].port.tready !== 1'b1)
          streak++;
        else streak = 0;
        if (streak > longest_cpu) longest_cpu = streak;
      end
    endtask

    // Line rate with CPU frames, read tokens and exact inserts all waiting for spare slots.
    // The CPU wait is the longest run of cycles with a beat offered and not taken. The token
    // wait runs from the read token's issue to its response, so it includes the pipe.
    task test_spare_slots(int size);
      dtx_packet packets[$];
      longint unsigned longest_token;
      int count;
      if (!$value$plusargs("FRAMES=%d", count)) count = 1200;
      bring_up("datacenter");
      scoreboard.dump_enabled = 1'b0;
      scoreboard.latency_check = 1'b1;
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      queue_frames($sformatf("datacenter_%0d", size), 2 * count);
      packets_of($sformatf("datacenter_%0d", size), packets);
      for (int n = 0; n < count / 4; n++) begin
        dtx_packet injected;
        injected = copy(packets[n%packets.size()], int'(SRC_CPU), 1'(n % 2));
        injected.data[11] = injected.data[11] ^ 8'h80;
        drivers[SRC_CPU].backlog.push_back(injected);
      end

      // Watch the CPU port
      longest_cpu = 0;
      watching = 1'b1;
      fork
        watch_cpu();
      join_none

      // Exact inserts for the spare stage, each group followed by a timed read token
      wait_cycles(200);
      longest_token = 0;
      for (int group = 0; group < 24; group++) begin
        longint unsigned start;
        for (int n = 0; n < 8; n++) begin
          exact_entry_t entry;
          entry = '0;
          entry.epoch_mask = 2'b11;
          entry.action_id = 5'(1);
          entry.action_data = {$urandom, $urandom};
          entry.key = {$urandom, $urandom, $urandom, $urandom};
          control.token(control.exact_token(STAGE_SPARE, TOK_EXACT_INSERT, entry));
        end
        control.poll();
        start = clock.cycle;
        control.token(control.table_token(ROUTE_STAGE, TOK_LPM_READ,
                                          TOKEN_ADDR_W'((MEM_SEGMENT << 20) | int'(ROUTE_ROW))));
        for (int i = 0; i < 2000 && control.reads.size() > 0; i++) control.poll();
        if (clock.cycle - start > longest_token) longest_token = clock.cycle - start;
      end
      control.wait_responses();
      drain();
      watching = 1'b0;

      $display("spare slots %0d bytes: longest CPU wait %0d cycles, longest read token turnaround %0d cycles, maintenance not visible at the ports",
               size, longest_cpu, longest_token);
      if (longest_cpu > 48)
        dtx_report::error($sformatf("CPU port waited %0d cycles for a slot, over 48", longest_cpu));
      report_rate($sformatf("spare slots %0d bytes", size));
      control.check_counters();
    endtask

    // Bridge key with the two MAC halves swapped, the layout the change moves to
    function logic [EXACT_KEY_W-1:0] swapped_key(logic [EXACT_KEY_W-1:0] key);
      return {key[95:80], key[127:96], 80'h0};
    endfunction

    task wait_engines();
      logic [31:0] status;
      for (int i = 0; i < 4000; i++) begin
        control.read_reg(REG_COMMIT_STATUS, status);
        if (!status[COMMIT_ENGINE_BUSY_BIT]) return;
      end
      dtx_report::error("hash constant engines stay busy");
    endtask

    // Issue one command per entry and wait for every status
    task exact_commands(token_op_e op, exact_entry_t entries[$]);
      foreach (entries[i]) begin
        exact_command(op, entries[i]);
        if (i % 8 == 7) control.poll();
      end
      control.wait_responses();
    endtask

    function int bridge_statuses(status_e status);
      int count;
      count = 0;
      foreach (model.exact_log[name]) begin
        if (name.substr(0, 1) != "0_") continue;
        foreach (model.exact_log[name][i]) if (model.exact_log[name][i].status == status) count++;
      end
      return count;
    endfunction

    // Move the bridge table to a new key layout under traffic in the documented steps. Over
    // the fill limit the new entries do not all fit, so FULL statuses are expected and the
    // change is rolled back without a commit.
    task test_key_layout_change(int keys, bit over_limit);
      dtx_program program_file;
      exact_entry_t old_entries[$];
      exact_entry_t new_entries[$];
      logic [CFG_DATA_W-1:0] old_slice;
      logic [CFG_DATA_W-1:0] new_slice;
      xbar_slice_t selectors;
      bit old_epoch;
      int full;

      scoreboard.dump_enabled = 1'b0;
      bring_up_full();
      old_epoch = model.active_epoch;

      // Take the program's bridge entries and add generated ones
      program_file = program_of("dcfull");
      foreach (program_file.lines[i]) begin
        if (program_file.lines[i].kind == LINE_TOKEN && program_file.lines[i].stage == 0)
          old_entries.push_back(program_file.lines[i].token.data[$bits(exact_entry_t)-1:0]);
      end
      layout_macs.delete();
      for (int n = 0; n < keys; n++) begin
        exact_entry_t entry;
        entry = bridge_entry({16'h0270, 16'(n / 256), 16'(n % 256)}, 1 + n % 6);
        if (n % 16 == 0) layout_macs.push_back(entry.key[127:80]);
        old_entries.push_back(entry);
      end
      $display("[%0t] filling the bridge table with %0d keys", $time, keys);
      for (int n = 0; n < keys; n++) begin
        exact_command(TOK_EXACT_INSERT, old_entries[old_entries.size()-keys+n]);
        if (n % 8 == 7) control.poll();
        if (n % 1000 == 999) $display("[%0t] %0d keys inserted", $time, n + 1);
      end
      control.wait_responses();
      $display("[%0t] %0d entries in the bridge table", $time, model.exact_count[BRIDGE_STAGE]);

      // Start the traffic
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      layout_mix = 1'b1;
      feeding = 1'b1;
      fork
        feed_channels();
      join_none
      wait_cycles(400);

      // Narrow every entry to the active epoch
      $display("[%0t] narrowing %0d entries to epoch %0d", $time, old_entries.size(), old_epoch);
      foreach (old_entries[i]) old_entries[i].epoch_mask = 2'b01 << old_epoch;
      exact_commands(TOK_EXACT_MODIFY, old_entries);

      // Write the swapped key slice to the shadow bank
      old_slice = CFG_DATA_W'(model.xbar[old_epoch][BRIDGE_STAGE][0]);
      selectors = model.xbar[old_epoch][BRIDGE_STAGE][0];
      for (int i = 0; i < 2; i++) selectors[i] = model.xbar[old_epoch][BRIDGE_STAGE][0][4+i];
      for (int i = 0; i < 4; i++) selectors[2+i] = model.xbar[old_epoch][BRIDGE_STAGE][0][i];
      new_slice = CFG_DATA_W'(selectors);
      control.cfg_write(!old_epoch, int'(CFG_XBAR), BRIDGE_STAGE, 0, new_slice);
      wait_engines();

      // Insert the entries of the new layout for the shadow epoch
      $display("[%0t] inserting %0d entries of the new layout for epoch %0d", $time,
               old_entries.size(), !old_epoch);
      foreach (old_entries[i]) begin
        exact_entry_t entry;
        entry = old_entries[i];
        entry.key = swapped_key(entry.key);
        entry.epoch_mask = 2'b01 << !old_epoch;
        new_entries.push_back(entry);
      end
      exact_commands(TOK_EXACT_INSERT, new_entries);
      full = bridge_statuses(STATUS_FULL);
      $display("[%0t] %0d entries in the bridge table, %0d inserts refused with FULL", $time,
               model.exact_count[BRIDGE_STAGE], full);

      if (over_limit) begin
        if (full == 0) dtx_report::error("no FULL status above the fill limit");

        // Roll back: remove the new entries, restore the slice, widen the old entries
        exact_commands(TOK_EXACT_DELETE, new_entries);
        control.cfg_write(!old_epoch, int'(CFG_XBAR), BRIDGE_STAGE, 0, old_slice);
        wait_engines();
        foreach (old_entries[i]) old_entries[i].epoch_mask = 2'b11;
        exact_commands(TOK_EXACT_MODIFY, old_entries);
      end else begin
        if (full > 0) dtx_report::error($sformatf("%0d FULL statuses below the fill limit", full));

        // Commit, drain, and delete the old entries
        $display("[%0t] commit to the new layout", $time);
        control.commit(1'b1);
        control.wait_drained(old_epoch);
        exact_commands(TOK_EXACT_DELETE, old_entries);

        // Copy the slice into the idle bank and widen the new entries
        control.cfg_write(old_epoch, int'(CFG_XBAR), BRIDGE_STAGE, 0, new_slice);
        wait_engines();
        foreach (new_entries[i]) new_entries[i].epoch_mask = 2'b11;
        exact_commands(TOK_EXACT_MODIFY, new_entries);
      end

      wait_cycles(400);
      feeding = 1'b0;
      layout_mix = 1'b0;
      drain();
      $display("key layout change: %0d keys, %0d entries at the peak, %0d FULL statuses, %0s",
               old_entries.size(), old_entries.size() + new_entries.size() - full, full,
               over_limit ? "rolled back" : "committed");
      report_rate("key layout change");
      check_port_counters();
      control.check_counters();
    endtask

    task run_hitless_test(string name, output bit found);
      found = 1'b1;
      case (name)
        "hitless_update": test_hitless_update(240, 160, 100, 64, 4);
        "hitless_update_full": test_hitless_update(6000, 4000, 1000, 2000, 20);
        "deep_then_burst": test_deep_then_burst();
        "commit_barrier": test_commit_barrier();
        "spare_slots_64": test_spare_slots(64);
        "spare_slots_65": test_spare_slots(65);
        "key_layout_change": test_key_layout_change(300, 1'b0);
        "key_layout_change_full": test_key_layout_change(3500, 1'b0);
        "key_layout_over": test_key_layout_change(4400, 1'b1);
        default: found = 1'b0;
      endcase
    endtask
