// Ingress top-level tests

    localparam int unsigned METER_STAGE = 5;
    localparam int unsigned COUNT_STAGE = 4;
    localparam int unsigned REGISTER_STAGE = 7;
    localparam int unsigned LPM_TABLE_STAGE = 1;

    // Bring up the data-center program with LPM, ACL and stateful stages
    task bring_up_full(string shadow_name = "");
      scoreboard.stateful_order = 1'b1;
      control.reuse_staging = 1'b1;
      bring_up("dcfull", shadow_name);
    endtask

    // Queue copies of the frames of a set whose names start with a prefix
    function int queue_named(string set_name, string prefix, int src, int copies = 1);
      dtx_packet packets[$];
      int count;
      packets_of(set_name, packets);
      count = 0;
      for (int n = 0; n < copies; n++) begin
        foreach (packets[i]) begin
          if (prefix != "" && (packets[i].name.len() < prefix.len() ||
                               packets[i].name.substr(0, prefix.len() - 1) != prefix))
            continue;
          drivers[src].backlog.push_back(copy(packets[i], src));
          count++;
        end
      end
      return count;
    endfunction

    // Issue the table tokens of a generated token file and fence them
    task issue_tokens(string name);
      dtx_program tokens;
      tokens = program_of(name);
      $display("[%0t] issuing the tokens of %s", $time, name);
      control.insert_entries(tokens);
      $display("[%0t] %s in place after %0d table writes", $time, name, control.table_writes);
    endtask

    // Read a counter, register or meter entry through a read token
    task read_entry(int stage, token_op_e op, int index);
      control.token(control.table_token(stage, op, TOKEN_ADDR_W'(index)));
    endtask

    // Read back every port counter of the counting stage and check them after the traffic
    task check_port_counters();
      for (int port = 0; port <= 6; port++) read_entry(COUNT_STAGE, TOK_COUNTER_READ, 'h100 + port);
      read_entry(COUNT_STAGE, TOK_COUNTER_READ, 'h1FF);
      control.wait_responses();
      control.check_stateful_reads();
    endtask

    // Write one meter with rates in bytes per cycle and bursts in bytes
    task write_meter(int index, real cir, real pir, int cbs, int pbs);
      logic [TOKEN_DATA_W-1:0] data;
      meter_word_t word;
      word = '0;
      word.cir = 24'($rtoi(cir * 65536.0));
      word.pir = 24'($rtoi(pir * 65536.0));
      word.cbs = 24'(cbs);
      word.pbs = 24'(pbs);
      data = TOKEN_DATA_W'(word);
      control.token(control.table_token(METER_STAGE, TOK_METER_WRITE, TOKEN_ADDR_W'(index), data));
    endtask

    // Tests

    task test_ingress_tables();
      bring_up_full();
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      void'(queue_named("dcfull", "", 0, 2));
      void'(queue_named("dcfull", "", 1, 2));
      drain();
      check_port_counters();
      control.check_counters();
    endtask

    // Routes of every length across segment and stride boundaries
    task test_lpm_routes(string routes);
      bring_up_full();
      issue_tokens(routes);
      scoreboard.program_name = routes;
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      $display("[%0t] %0d frames at route edges", $time, 2 * queue_named(routes, "", 0));
      void'(queue_named(routes, "", 1));
      drain();

      // Read back segment rows, pool rows, records and trie entries
      for (int row = 0; row < 8192; row += 1021)
        read_entry(LPM_TABLE_STAGE, TOK_LPM_READ, (0 << 20) | row);
      read_entry(LPM_TABLE_STAGE, TOK_LPM_READ, (0 << 20) | ('h1E00 >> 3));
      read_entry(LPM_TABLE_STAGE, TOK_LPM_READ, (1 << 20) | 0);
      read_entry(LPM_TABLE_STAGE, TOK_LPM_READ, (2 << 20) | 40);
      read_entry(LPM_TABLE_STAGE, TOK_LPM_READ, (8 << 20) | 'h24);
      read_entry(LPM_TABLE_STAGE, TOK_LPM_READ, (9 << 20) | 'h101);
      control.wait_responses();
      control.check_counters();
    endtask

    // ACL priorities and epoch masks across commits, and a rule rewritten under traffic
    task test_acl_epochs();
      tcam_entry_t entry;
      bring_up_full();
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      for (int round = 0; round < 3; round++) begin
        $display("[%0t] ACL round %0d in epoch %0d", $time, round, model.active_epoch);
        void'(queue_named("dcfull", "dns", 0, 2));
        void'(queue_named("dcfull", "src_deny", 1, 2));
        void'(queue_named("dcfull", "ssh", 0, 2));
        void'(queue_named("dcfull", "web", 1, 2));
        void'(queue_named("dcfull", "epoch", 0, 3));
        void'(queue_named("dcfull", "epoch", 1, 3));
        void'(queue_named("dcfull", "ttl", 0, 1));
        void'(queue_named("dcfull", "qos", 1, 2));
        drain();
        control.commit(1'b1);
        control.wait_drained(!model.active_epoch);
      end

      // Move the deny rule of 10.8.0.0/24 ahead of the epoch rules, then read it back
      $display("[%0t] ternary rewrite under traffic", $time);
      entry = '0;
      entry.valid = 1'b1;
      entry.epoch_mask = 2'b11;
      entry.action_id = 5'd1;
      entry.value[159-8-:32] = 32'h0A08_0000;
      entry.care[159-8-:32] = 32'hFFFF_FF00;
      void'(queue_named("dcfull", "epoch", 0, 20));
      void'(queue_named("dcfull", "epoch", 1, 20));
      wait_cycles(300);
      control.token(control.table_token(2, TOK_TERNARY_WRITE, 24'd4, TOKEN_DATA_W'(entry)));
      wait_cycles(300);
      control.token(control.table_token(2, TOK_TERNARY_WRITE, 24'd4, '0));
      for (int index = 0; index < 12; index++) read_entry(2, TOK_TERNARY_READ, index);
      read_entry(3, TOK_TERNARY_READ, 10);
      control.wait_responses();
      drain();
      control.check_counters();
    endtask

    // Counters read back while traffic updates them
    task test_counters_traffic();
      bring_up_full();
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      void'(queue_named("dcfull", "v4_10.1", 0, 12));
      void'(queue_named("dcfull", "v4_10.2", 1, 12));
      void'(queue_named("dcfull", "bridge", 1, 4));
      for (int n = 0; n < 30; n++) begin
        wait_cycles(100 + $urandom_range(100));
        read_entry(COUNT_STAGE, TOK_COUNTER_READ, 'h100 + 1 + n % 6);
        if (n % 5 == 0) control.poll();
      end
      drain();
      check_port_counters();
      control.check_counters();
    endtask

    // Meters below CIR, between CIR and PIR, and above PIR, blind and colour-aware
    task test_meter_colors();
      bring_up_full();
      write_meter(1, 40.0, 60.0, 4000, 8000);
      write_meter(2, 3.0, 40.0, 2000, 8000);
      write_meter(3, 1.0, 2.0, 1600, 3000);
      write_meter(4, 6.0, 12.0, 3000, 6000);
      write_meter(5, 0.5, 0.5, 1600, 1600);
      control.fence();
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      for (int n = 0; n < 40; n++) begin
        void'(queue_named("dcfull", "meter_10.7.0.1", 0));
        void'(queue_named("dcfull", "meter_10.7.0.2", 1));
        void'(queue_named("dcfull", "meter_10.7.0.3", n % 2));
        void'(queue_named("dcfull", "meter_10.7.0.4", 1 - n % 2));
        if (n % 4 == 0) void'(queue_named("dcfull", "meter_10.7.0.5", 0));
      end
      drain();

      // Every colour must have been seen
      $display("[%0t] meter colours: %0d green, %0d yellow, %0d red", $time, model.tables.colors[0],
               model.tables.colors[1], model.tables.colors[2]);
      foreach (model.tables.colors[color])
        if (model.tables.colors[color] == 0) dtx_report::error($sformatf("no packet of colour %0d", color));

      // Compare every meter with the model once the pipe is empty
      for (int index = 1; index <= 5; index++) read_entry(METER_STAGE, TOK_METER_READ, index);
      control.wait_responses();
      control.check_counters();
    endtask

    // Register operations from both channels, read back afterwards
    task test_register_program();
      bring_up_full();
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      void'(queue_named("dcfull", "register", 0, 6));
      void'(queue_named("dcfull", "register", 1, 6));
      drain();
      for (int index = 7; index <= 12; index++) read_entry(REGISTER_STAGE, TOK_REG_READ, index);
      control.wait_responses();
      control.check_stateful_reads();
      control.check_counters();
    endtask

    // One register index hit by back-to-back packets of both channels
    task test_register_same_index();
      dtx_packet packets[$];
      dtx_packet add_one;
      dtx_packet add_meta;
      bring_up_full();
      packets_of("dcfull", packets);
      foreach (packets[i]) begin
        if (packets[i].name == "register_10.1.9.1") add_one = packets[i];
        if (packets[i].name == "register_10.1.9.7") add_meta = packets[i];
      end
      for (int n = 0; n < 300; n++) begin
        drivers[0].backlog.push_back(copy((n % 3 == 2) ? add_meta : add_one, 0));
        drivers[1].backlog.push_back(copy((n % 4 == 3) ? add_meta : add_one, 1));
      end
      drain();
      read_entry(REGISTER_STAGE, TOK_REG_READ, 7);
      read_entry(REGISTER_STAGE, TOK_REG_READ, 12);
      control.wait_responses();
      control.check_stateful_reads();
      control.check_counters();
    endtask

    // An LPM segment row swapped back and forth while lookups are in flight
    task test_lpm_swap_inflight();
      dtx_program swap;
      token_t writes[$];
      token_t forward;
      token_t back;
      bring_up_full();
      scoreboard.dump_enabled = 1'b0;
      swap = program_of("dcfull_swap");
      foreach (swap.lines[i]) if (swap.lines[i].kind == LINE_TOKEN) writes.push_back(swap.lines[i].token);

      // Build the copy in free pool space, which no lookup reaches yet
      for (int i = 0; i + 2 < writes.size(); i++)
        control.token(control.table_token(LPM_TABLE_STAGE, TOK_LPM_WRITE, writes[i].addr,
                                          writes[i].data));
      control.fence();
      forward = writes[writes.size()-2];
      back = writes[writes.size()-1];

      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      for (int n = 0; n < 40; n++) begin
        void'(queue_named("dcfull", "v4_10.1.", n % 2));
        void'(queue_named("dcfull", "v4_10.1.", 1 - n % 2));
      end
      for (int n = 0; n < 24; n++) begin
        wait_cycles(150 + $urandom_range(200));
        control.token(control.table_token(LPM_TABLE_STAGE, TOK_LPM_WRITE, forward.addr,
                                          forward.data));
        wait_cycles(150 + $urandom_range(200));
        control.token(control.table_token(LPM_TABLE_STAGE, TOK_LPM_WRITE, back.addr, back.data));
        if (n % 4 == 3) control.fence();
      end
      control.fence();
      drain();
      control.check_counters();
    endtask

    // A commit while an engine waits for the bytes of a deep packet
    task test_commit_stalled_deep();
      dtx_packet packets[$];
      control.reuse_staging = 1'b1;
      bring_up("deep16", "dcfull");
      scoreboard.stateful_order = 1'b1;
      scoreboard.dump_enabled = 1'b0;
      packets_of("deep16", packets);
      drivers[0].beat_gap = 80;
      drivers[0].backlog.push_back(copy(packets[15], 0));
      drivers[0].backlog.push_back(copy(packets[14], 0));
      void'(queue_named("dcfull", "register", 1, 4));
      void'(queue_named("dcfull", "v4_", 1, 1));
      wait (drivers[0].active);
      wait_cycles(40);
      $display("[%0t] commit while a deep packet waits for its bytes", $time);
      control.commit(1'b1);
      void'(queue_named("dcfull", "register", 0, 2));
      void'(queue_named("dcfull", "meter", 1, 1));
      drain();
      drivers[0].beat_gap = 0;
      control.check_counters();
    endtask

    // Headers ending on byte 256 and crossing it
    task test_hdr_256(bit crossing);
      dtx_packet packets[$];
      bring_up("edge");
      drivers[0].paced = 1'b1;
      void'(queue_named("edge", crossing ? "cross" : "end", 0, 4));
      void'(queue_named("edge", crossing ? "cross" : "end", 1, 4));
      void'(queue_named("edge", "short", 1, 2));
      drain();
      control.check_counters();
    endtask

    // IPv4 with IHL 0 to 4 fails its parse; IHL 5 and 6 pass
    task test_ipv4_ihl_low();
      bring_up("datacenter");
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      void'(queue_named("ihl", "", 0, 2));
      void'(queue_named("ihl", "", 1, 2));
      drain();
      control.check_counters();
    endtask

    // Five stacked MPLS labels parsed, popped and swapped, six rejected, labels pushed on IP
    task test_mpls_five();
      bring_up("provider");
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      void'(queue_named("mpls_five", "", 0, 2));
      void'(queue_named("mpls_five", "", 1, 2));
      drain();
      control.check_counters();
    endtask

    // Random traffic on random routes and ACL rules

    // Build an Ethernet, IPv4 and UDP or TCP frame for the router MAC
    function byte_queue_t ipv4_frame(logic [31:0] src, logic [31:0] dst, int length, bit tcp,
                                     int ttl, int sport);
      byte_queue_t frame;
      logic [47:0] router;
      logic [31:0] sum;
      int ip_length;
      router = 48'h0200_0000_00FE;
      ip_length = length - 14;
      for (int i = 5; i >= 0; i--) frame.push_back(router[8*i+:8]);
      frame.push_back(8'h02);
      frame.push_back(8'h99);
      for (int i = 0; i < 3; i++) frame.push_back(8'h00);
      frame.push_back(8'h01);
      frame.push_back(8'h08);
      frame.push_back(8'h00);

      // IPv4 header with its checksum
      frame.push_back(8'h45);
      frame.push_back(8'h00);
      frame.push_back(8'(ip_length >> 8));
      frame.push_back(8'(ip_length));
      frame.push_back(8'h12);
      frame.push_back(8'h34);
      frame.push_back(8'h00);
      frame.push_back(8'h00);
      frame.push_back(8'(ttl));
      frame.push_back(tcp ? 8'd6 : 8'd17);
      frame.push_back(8'h00);
      frame.push_back(8'h00);
      for (int i = 3; i >= 0; i--) frame.push_back(src[8*i+:8]);
      for (int i = 3; i >= 0; i--) frame.push_back(dst[8*i+:8]);
      sum = 0;
      for (int i = 14; i < 34; i += 2) sum += {frame[i], frame[i+1]};
      sum = (sum & 32'hFFFF) + (sum >> 16);
      sum = (sum & 32'hFFFF) + (sum >> 16);
      frame[24] = ~sum[15:8];
      frame[25] = ~sum[7:0];

      // Ports, then a TCP or UDP header body with zero checksum
      frame.push_back(8'(sport >> 8));
      frame.push_back(8'(sport));
      frame.push_back(tcp ? 8'h01 : 8'h23);
      frame.push_back(tcp ? 8'hBB : 8'h28);
      if (tcp) begin
        for (int i = 0; i < 8; i++) frame.push_back(8'(i + 1));
        frame.push_back(8'h50);
        frame.push_back(8'h18);
        frame.push_back(8'h20);
        frame.push_back(8'h00);
        for (int i = 0; i < 4; i++) frame.push_back(8'h00);
      end else begin
        frame.push_back(8'((ip_length - 20) >> 8));
        frame.push_back(8'(ip_length - 20));
        frame.push_back(8'h00);
        frame.push_back(8'h00);
      end
      while (frame.size() < length) frame.push_back(8'(frame.size() * 7));
      return frame;
    endfunction

    task test_random_ingress();
      dtx_ingress_config setup;
      logic [15:0] segment_entries[int];
      logic [11:0] pool_entries[int];
      logic [31:0] route_prefix[$];
      int route_length[$];
      logic [31:0] acl_sources[$];
      int hops[$];
      int block;

      scoreboard.dump_enabled = 1'b0;
      setup = new();
      if (!setup.randomize()) dtx_report::error("random configuration failed to solve");
      $display("[%0t] random ingress: %s", $time, setup.describe());
      bring_up_full();
      for (int hop = 1; hop <= 8; hop++) hops.push_back(hop);
      for (int hop = 40; hop <= 64; hop++) hops.push_back(hop);

      // Routes of length 16 in 11.0.0.0/8 to 14.0.0.0/8, each segment at most once
      for (int n = 0; n < int'(setup.routes16); n++) begin
        int segment;
        segment = ((11 + $urandom_range(3)) << 8) | $urandom_range(255);
        if (segment_entries.exists(segment)) continue;
        segment_entries[segment] = 16'(hops[$urandom_range(hops.size()-1)]);
        route_prefix.push_back(32'(segment) << 16);
        route_length.push_back(16);
      end

      // Routes of length 17 to 24, some inside a /16 route, each array in free pool space
      block = int'(setup.route_block);
      for (int n = 0; n < int'(setup.routes24); n++) begin
        int segment;
        int length;
        int k;
        int fill;
        int hop;
        logic [31:0] prefix;
        if (n % 2 == 0 && route_prefix.size() > 0)
          segment = int'(route_prefix[$urandom_range(route_prefix.size()-1)] >> 16);
        else segment = ((11 + $urandom_range(3)) << 8) | $urandom_range(255);
        if (segment_entries.exists(segment) && segment_entries[segment][15]) continue;
        length = 17 + $urandom_range(7);
        k = length - 16;
        fill = segment_entries.exists(segment) ? int'(segment_entries[segment]) : 0;
        hop = hops[$urandom_range(hops.size()-1)];
        prefix = (32'(segment) << 16) | (32'($urandom_range((1 << k) - 1)) << (32 - length));
        if (k == 8 && block % 2 == 1) block++;
        for (int offset = 0; offset < (1 << k); offset++)
          pool_entries[block*128+offset] = 12'((offset == int'(prefix[15:0] >> (16 - k))) ? hop : fill);
        segment_entries[segment] = {1'b1, 4'(k - 1), 11'(block)};
        block += (k == 8) ? 2 : 1;
        route_prefix.push_back(prefix);
        route_length.push_back(length);
      end

      // Write the pool rows, then the segment rows that point at them
      begin
        logic [383:0] pool_rows[int];
        logic [127:0] segment_rows[int];
        foreach (pool_entries[index]) pool_rows[index/32][12*(index%32)+:12] = pool_entries[index];
        foreach (segment_entries[segment])
          segment_rows[segment/8][16*(segment%8)+:16] = segment_entries[segment];
        foreach (pool_rows[row])
          control.token(control.table_token(LPM_TABLE_STAGE, TOK_LPM_WRITE, (1 << 20) | row,
                                            TOKEN_DATA_W'(pool_rows[row])));
        foreach (segment_rows[row])
          control.token(control.table_token(LPM_TABLE_STAGE, TOK_LPM_WRITE, (0 << 20) | row,
                                            TOKEN_DATA_W'(segment_rows[row])));
      end

      // ACL rules on source prefixes behind the fixed rules, with random actions and epochs
      for (int n = 0; n < int'(setup.acl_rules); n++) begin
        tcam_entry_t entry;
        logic [31:0] source;
        int length;
        source = {8'd12, 8'($urandom_range(255)), 16'($urandom)};
        length = 8 + $urandom_range(24);
        acl_sources.push_back(source);
        entry = '0;
        entry.valid = 1'b1;
        entry.epoch_mask = 2'(1 + $urandom_range(2));
        entry.action_id = 5'($urandom_range(2));
        entry.value[159-:8] = 8'h40;
        entry.care[159-:8] = 8'hF0;
        entry.care[151-:32] = ~(32'hFFFF_FFFF >> length);
        entry.value[151-:32] = source & entry.care[151-:32];
        control.token(control.table_token(2, TOK_TERNARY_WRITE, 24'(8 + n), TOKEN_DATA_W'(entry)));
      end
      control.fence();
      $display("[%0t] %0d routes and %0d ACL rules written", $time, route_prefix.size(),
               setup.acl_rules);

      // Frames: random sizes, sources and destinations, some unrouted or errored
      drivers[0].paced = setup.paced;
      drivers[1].paced = setup.paced;
      for (int n = 0; n < int'(setup.frames); n++) begin
        logic [31:0] src;
        logic [31:0] dst;
        int size;
        int pick;
        int src_port;
        bit tcp;
        dtx_packet packet;
        pick = $urandom_range(99);
        size = (pick < int'(setup.small_percent)) ? 64 + $urandom_range(64) :
            (pick < int'(setup.small_percent + setup.large_percent)) ? 1000 + $urandom_range(518) :
            129 + $urandom_range(870);
        if (route_prefix.size() == 0 || $urandom_range(99) < int'(setup.unrouted_percent)) begin
          dst = {8'd15, 24'($urandom)};
        end else begin
          int route;
          route = $urandom_range(route_prefix.size() - 1);
          dst = route_prefix[route] | (32'($urandom) >> route_length[route]);
        end
        if ($urandom_range(99) < int'(setup.acl_percent))
          src = acl_sources[$urandom_range(acl_sources.size()-1)] ^ 32'($urandom_range(255));
        else src = {8'd13, 24'($urandom)};
        if ($urandom_range(19) == 0) src = {24'h0A0700, 8'(1 + $urandom_range(4))};
        if ($urandom_range(19) == 0) dst = {24'h0A0109, 8'(1 + $urandom_range(6))};
        src_port = $urandom_range(65535);

        // Metered and register flows read the UDP source port, so they stay UDP
        tcp = 1'($urandom_range(1));
        if (src[31:8] == 24'h0A0700 || dst[31:8] == 24'h0A0109) tcp = 1'b0;
        packet = new(n % 2, ipv4_frame(src, dst, size, tcp, 2 + $urandom_range(60), src_port),
                     1'($urandom_range(99) < int'(setup.error_percent)), 1'b0,
                     $sformatf("random%0d", n));
        if ($urandom_range(49) == 0) begin
          packet.src = int'(SRC_CPU);
          packet.out_channel = 1'($urandom_range(1));
          packet.data[11] = packet.data[11] ^ 8'h80;
        end
        drivers[packet.src].backlog.push_back(packet);
      end

      // Backpressure profile, an output hold and an optional commit
      set_backpressure(int'(setup.ready_percent));
      wait_cycles(1000);
      if (setup.hold_cycles > 0) begin
        int stream;
        stream = $urandom_range(2);
        $display("[%0t] holding output %0d for %0d cycles", $time, stream, setup.hold_cycles);
        sinks[stream].hold = 1'b1;
        wait_cycles(int'(setup.hold_cycles));
        sinks[stream].hold = 1'b0;
      end
      if (setup.commit_midway) begin
        $display("[%0t] commit under traffic", $time);
        control.commit(1'b1);
      end
      set_backpressure(100);
      drain();
      check_port_counters();
      control.check_counters();
    endtask

    // Line rate at 65 bytes through the LPM, ACL and stateful stages
    task test_full_rate_65();
      int count;
      if (!$value$plusargs("FRAMES=%d", count)) count = 1200;
      bring_up_full();
      scoreboard.latency_check = 1'b1;
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      queue_frames("dcfull_65", 2 * count);
      drain();
      report_rate("dcfull line rate 65 bytes");
      check_port_counters();
      control.check_counters();
    endtask

    task run_ingress_test(string name, output bit found);
      found = 1'b1;
      case (name)
        "ingress_tables": test_ingress_tables();
        "lpm_routes": test_lpm_routes("dcfull_routes");
        "lpm_short_routes": test_lpm_routes("dcfull_short");
        "acl_epochs": test_acl_epochs();
        "counters_traffic": test_counters_traffic();
        "meter_colors": test_meter_colors();
        "register_program": test_register_program();
        "register_same_index": test_register_same_index();
        "lpm_swap_inflight": test_lpm_swap_inflight();
        "commit_stalled_deep": test_commit_stalled_deep();
        "hdr_end_256": test_hdr_256(1'b0);
        "hdr_cross_256": test_hdr_256(1'b1);
        "ipv4_ihl_low": test_ipv4_ihl_low();
        "mpls_five": test_mpls_five();
        "random_ingress": test_random_ingress();
        "full_rate_65": test_full_rate_65();
        default: found = 1'b0;
      endcase
    endtask
