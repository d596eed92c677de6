// Egress top-level tests

    localparam int unsigned EGRESS_REASON_TTL = 32;
    localparam int unsigned EGRESS_REASON_PORT_DOWN = 34;
    localparam int unsigned EGRESS_REASON_TO_CPU = 35;
    localparam int unsigned EGRESS_REJECT_IP_OPTIONS = 16;
    localparam int unsigned EGRESS_REJECT_MPLS_DEPTH = 17;
    localparam int unsigned EGRESS_PORT_VXLAN6 = 2;
    localparam int EGRESS_DRAIN_LIMIT = 60000;
    localparam string EGRESS_PUNT_CUT = "punt_cut";

    // Return whether a string contains another
    function bit has_text(string text, string part);
      if (part == "") return 1'b1;
      for (int i = 0; i + part.len() <= text.len(); i++)
        if (text.substr(i, i + part.len() - 1) == part) return 1'b1;
      return 1'b0;
    endfunction

    // Set the traffic-manager sideband that an egress frame name starts with (p1q1m0_...)
    function void egress_sideband(dtx_packet packet, int port = -1);
      int egress_port;
      int egress_queue;
      int session;
      if (packet.src == int'(SRC_CPU)) return;
      if ($sscanf(packet.name, "p%dq%dm%d", egress_port, egress_queue, session) == 3) begin
        packet.egress_port = 8'(egress_port);
        packet.egress_queue = 8'(egress_queue);
        packet.mirror_session = 8'(session);
      end
      if (port >= 0) packet.egress_port = 8'(port);
    endfunction

    // Return the frames of a packet file whose names contain any of the tags and not the
    // excluded text
    function void egress_select(string name, string tags[$], ref dtx_packet selected[$],
                                input string exclude = "");
      dtx_packet packets[$];
      packets_of(name, packets);
      selected.delete();
      foreach (packets[i]) begin
        bit keep;
        keep = 1'b0;
        foreach (tags[t]) keep = keep || has_text(packets[i].name, tags[t]);
        if (exclude != "" && has_text(packets[i].name, exclude)) keep = 1'b0;
        if (keep) selected.push_back(packets[i]);
      end
      if (selected.size() == 0) dtx_report::error($sformatf("no frames of %s selected", name));
    endfunction

    // Queue egress frames round-robin over the channels, some copied to the CPU port
    function void egress_queue(dtx_packet frames[$], int count, int sources = 2,
                               int cpu_percent = 0, int port = -1);
      if (frames.size() == 0) return;
      for (int i = 0; i < count; i++) begin
        dtx_packet original;
        dtx_packet packet;
        int src;
        original = frames[i%frames.size()];
        src = (sources == 1) ? 0 : i % 2;
        if (cpu_percent > 0 && $urandom_range(99) < cpu_percent) begin
          packet = copy(original, int'(SRC_CPU), 1'($urandom_range(1)));
          if (packet.data.size() >= 12) packet.data[11] = packet.data[11] ^ 8'h80;
          drivers[SRC_CPU].backlog.push_back(packet);
        end else begin
          packet = copy(original, src);
          egress_sideband(packet, port);
          drivers[src].backlog.push_back(packet);
        end
      end
    endfunction

    // Queue every frame of a file whose name contains a tag
    function void egress_frames(string name, string tags[$], int count, int sources = 2,
                                int cpu_percent = 0, int port = -1, string exclude = "");
      dtx_packet frames[$];
      egress_select(name, tags, frames, exclude);
      egress_queue(frames, count, sources, cpu_percent, port);
    endfunction

    // Frame of a given length cut from, or grown beyond, an egress frame
    function dtx_packet egress_sized(string label, int length, int src, bit error = 1'b0);
      dtx_packet frames[$];
      byte_queue_t data;
      dtx_packet packet;
      egress_select("egress", '{"vxlan4_0"}, frames);
      data = frames[0].data;
      while (data.size() > length) void'(data.pop_back());
      while (data.size() < length) data.push_back(8'(data.size()));
      packet = new(src, data, error, 1'b0, {frames[0].name.substr(0, 6), label});
      egress_sideband(packet);
      return packet;
    endfunction

    function void expect_counted(string what, longint count);
      if (count <= 0) dtx_report::error($sformatf("no %s seen, so the case was not exercised", what));
      else dtx_report::pass();
    endfunction

    // Tests

    task test_egress_smoke();
      bring_up("egress");
      scoreboard.latency_check = 1'b1;
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      egress_frames("egress", '{""}, 2 * 80, 2, 10);
      drain(EGRESS_DRAIN_LIMIT);
      report_rate("egress smoke");
      control.check_counters();
    endtask

    task test_egress_rate(int size);
      int count;
      string label;
      if (!$value$plusargs("FRAMES=%d", count)) count = (size <= 128) ? 1000 : 150;
      label = $sformatf("egress line rate %0d bytes", size);
      bring_up("egress");
      scoreboard.latency_check = 1'b1;
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      egress_frames($sformatf("egress_%0d", size), '{""}, 2 * count);
      drain(EGRESS_DRAIN_LIMIT);
      report_rate(label);
      control.check_counters();
    endtask

    task test_egress_backpressure();
      bring_up("egress");
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      egress_frames("egress", '{""}, 2400, 2, 5);
      for (int s = 0; s < int'(NUM_SOURCES); s++) begin
        wait_cycles(400);
        $display("[%0t] holding output %0d for 4000 cycles", $time, s);
        sinks[s].hold = 1'b1;
        wait_cycles(4000);
        sinks[s].hold = 1'b0;
      end
      $display("[%0t] random backpressure", $time);
      set_backpressure(40);
      wait_cycles(3000);
      set_backpressure(100);
      drain(EGRESS_DRAIN_LIMIT);
      control.check_counters();
    endtask

    task test_egress_truncate();
      bring_up("egress");
      scoreboard.latency_check = 1'b1;
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      egress_frames("egress", '{"mirror"}, 4 * 15, 2, 10);
      egress_frames("egress", '{"vxlan", "vlan_p", "forward"}, 40);
      drain(EGRESS_DRAIN_LIMIT);
      control.check_counters();
    endtask

    task test_egress_drop();
      bring_up("egress");
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      egress_frames("egress", '{"port_down", "ttl1", "ihl6", "route", "forward"}, 120);
      for (int s = 0; s < int'(NUM_CHANNELS); s++)
        drivers[s].backlog.push_back(egress_sized("runt", 10, s));
      egress_frames("egress", '{"vxlan"}, 40);
      drain(EGRESS_DRAIN_LIMIT);
      expect_counted("port-down drops", model.drop_count[EGRESS_REASON_PORT_DOWN]);
      expect_counted("TTL drops", model.drop_count[EGRESS_REASON_TTL]);
      expect_counted("IP option rejects", model.drop_count[EGRESS_REJECT_IP_OPTIONS]);
      expect_counted("runt drops", model.drop_count[RSN_RUNT]);
      control.check_counters();
    endtask

    task test_egress_punt();
      bring_up("egress");
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      egress_frames("egress", '{"punt", "mpls4", "forward", "vxlan"}, 300, 2, 10, -1,
                    EGRESS_PUNT_CUT);
      wait_cycles(600);
      $display("[%0t] holding the punt stream for 3000 cycles", $time);
      sinks[STREAM_PUNT].hold = 1'b1;
      wait_cycles(3000);
      sinks[STREAM_PUNT].hold = 1'b0;
      drain(EGRESS_DRAIN_LIMIT);
      expect_counted("action punts", model.punt_count[EGRESS_REASON_TO_CPU]);
      expect_counted("MPLS depth punts", model.punt_count[EGRESS_REJECT_MPLS_DEPTH]);
      control.check_counters();
    endtask

    // Punted frames of a mirror session carry the bytes of their MAC stream, so they are cut
    task test_egress_punt_cut();
      bring_up("egress");
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      egress_frames("egress", '{EGRESS_PUNT_CUT, "mirror"}, 60);
      drain(EGRESS_DRAIN_LIMIT);
      expect_counted("action punts", model.punt_count[EGRESS_REASON_TO_CPU]);
      control.check_counters();
    endtask

    task test_egress_input_errors();
      scoreboard.dump_enabled = 1'b0;
      bring_up("egress");
      for (int s = 0; s < int'(NUM_SOURCES); s++) begin
        int lengths[$] = '{1, 10, 13, 14, 60, 10000, 9216, 9217};
        foreach (lengths[i])
        drivers[s].backlog.push_back(egress_sized($sformatf("len%0d", lengths[i]), lengths[i], s));
        drivers[s].backlog.push_back(egress_sized("error_flag", 128, s, 1'b1));
        drivers[s].backlog.push_back(egress_sized("runt_error", 12, s, 1'b1));
      end
      drain(EGRESS_DRAIN_LIMIT);
      $display("[%0t] small frame limits", $time);
      control.write_reg(REG_FRAME_LIMIT1, 32'd200);
      control.write_reg(REG_FRAME_LIMIT_CPU, 32'd100);
      for (int s = 1; s < int'(NUM_SOURCES); s++) begin
        int lengths[$] = '{99, 100, 101, 199, 200, 201, 300, 1518};
        foreach (lengths[i])
        drivers[s].backlog.push_back(egress_sized($sformatf("len%0d", lengths[i]), lengths[i], s));
      end
      drain(EGRESS_DRAIN_LIMIT);
      control.write_reg(REG_FRAME_LIMIT1, 32'(MAX_FRAME_BYTES));
      control.write_reg(REG_FRAME_LIMIT_CPU, 32'(MAX_FRAME_BYTES));
      control.check_counters();
    endtask

    task test_egress_reset_traffic();
      bring_up("egress");
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      egress_frames("egress_1518", '{""}, 200);
      egress_frames("egress", '{""}, 40, 1, 50);
      wait_cycles(3000);
      $display("[%0t] reset in mid-traffic", $time);
      reset(30);
      bring_up("egress");
      scoreboard.latency_check = 1'b1;
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      egress_frames("egress", '{""}, 200, 2, 10);
      drain(EGRESS_DRAIN_LIMIT);
      control.check_counters();
    endtask

    task test_egress_first_cycle();
      logic [31:0] value;
      logic [1:0] response;
      bit early;
      @(negedge clock.clk);
      clock.rst_n = 1'b0;
      wait_cycles(20);
      model.reset();
      scoreboard.clear();
      drivers[0].backlog.push_back(egress_sized("first", 100, 0));

      // Release reset between edges, then offer a register read and a beat at once
      @(posedge clock.clk);
      #1000;
      clock.rst_n = 1'b1;
      @(negedge clock.clk);
      fork
        axil.read(REG_BUILD, value, response, 1'b1);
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
      if (response !== RESP_OKAY || value[7:0] !== 8'(EGRESS_STAGES) || value[8] !== 1'b1)
        dtx_report::error($sformatf("first read of BUILD: %h response %b", value, response));
      else dtx_report::pass();
      if (early) dtx_report::error("tready before the first commit and enable");
      bring_up("egress");
      egress_frames("egress", '{"vxlan"}, 20);
      drain(EGRESS_DRAIN_LIMIT);
      control.check_counters();
    endtask

    // Encapsulation that grows 64-byte frames past the output rate, with the outputs held
    task test_egress_overflow();
      dtx_packet frames[$];
      longint expected;
      bring_up("egress");
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      egress_frames("egress_64", '{""}, 1200, 2, 0, EGRESS_PORT_VXLAN6);
      wait_cycles(300);
      $display("[%0t] holding both MAC outputs for 3000 cycles", $time);
      sinks[0].hold = 1'b1;
      sinks[1].hold = 1'b1;
      wait_cycles(3000);
      sinks[0].hold = 1'b0;
      sinks[1].hold = 1'b0;
      drain(EGRESS_DRAIN_LIMIT);
      if (model.drop_count[RSN_EMIT_OVERFLOW] != 0)
        dtx_report::error("EMIT_OVERFLOW predicted with the full header growth");
      control.check_counters();

      $display("[%0t] header growth set below the tunnel header", $time);
      reset();
      bring_up("egress_tight");
      drivers[0].paced = 1'b1;
      drivers[1].paced = 1'b1;
      egress_select("egress_64", '{""}, frames);
      egress_queue(frames, 200, 2, 0, EGRESS_PORT_VXLAN6);
      egress_frames("egress", '{"vlan_push", "forward"}, 40);
      drain(EGRESS_DRAIN_LIMIT);
      expected = 200;
      if (model.drop_count[RSN_EMIT_OVERFLOW] != expected)
        dtx_report::error($sformatf(
                          "%0d EMIT_OVERFLOW drops predicted, expected %0d",
                          model.drop_count[RSN_EMIT_OVERFLOW],
                          expected
                          ));
      control.check_counters();
    endtask

    task test_random_egress();
      string files[$] = '{"egress", "egress_64", "egress_1518"};
      string name;
      name = files[seed%files.size()];
      $display("[%0t] frames of %s", $time, name);
      bring_up("egress");
      drivers[0].paced = 1'($urandom_range(1));
      drivers[1].paced = 1'($urandom_range(1));
      egress_frames(name, '{""}, (name == "egress_1518") ? 160 : 800, 2, 8);
      for (int s = 0; s < int'(NUM_SOURCES); s++) begin
        foreach (drivers[s].backlog[i]) begin
          drivers[s].backlog[i].error = ($urandom_range(99) < 3);
          if (s != int'(SRC_CPU) && $urandom_range(99) < 20)
            drivers[s].backlog[i].mirror_session = 8'($urandom_range(1, 3));
        end
      end
      set_backpressure(60 + $urandom_range(40));
      wait_cycles(2000);
      sinks[$urandom_range(2)].hold = 1'b1;
      wait_cycles(500 + $urandom_range(1500));
      foreach (sinks[s]) sinks[s].hold = 1'b0;
      set_backpressure(100);
      drain(EGRESS_DRAIN_LIMIT);
      control.check_counters();
    endtask

    task run_egress_test(string name, output bit found);
      found = 1'b1;
      if ((has_text(name, "egress_") || name == "random_egress") && !model.egress_build)
        dtx_report::error($sformatf("%s needs the egress build (+define+DTX_EGRESS)", name));
      case (name)
        "egress_smoke": test_egress_smoke();
        "egress_rate_64": test_egress_rate(64);
        "egress_rate_65": test_egress_rate(65);
        "egress_rate_1518": test_egress_rate(1518);
        "egress_backpressure": test_egress_backpressure();
        "egress_truncate": test_egress_truncate();
        "egress_drop": test_egress_drop();
        "egress_punt": test_egress_punt();
        "egress_punt_cut": test_egress_punt_cut();
        "egress_input_errors": test_egress_input_errors();
        "egress_reset_traffic": test_egress_reset_traffic();
        "egress_first_cycle": test_egress_first_cycle();
        "egress_overflow": test_egress_overflow();
        "random_egress": test_random_egress();
        default: found = 1'b0;
      endcase
    endtask
