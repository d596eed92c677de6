// Parser tests, expected values written from the parse rules

parse_program network;
parse_program tlv;

task automatic load_both();
  network = network_program();
  tlv = tlv_program();
  load_program(0, network);
  load_program(1, tlv);
endtask

task automatic queue_packet(int s, packet p);
  send_queue[s].push_back(p);
endtask

// Ethernet, IPv4 and UDP with a payload up to the frame length
function automatic packet udp_frame(string label, int frame, int ihl = 5, int s = 0);
  bytes_t     q;
  expectation e;
  add_eth(q, 16'h0800);
  add_ipv4(q, ihl, 8'd17);
  add_udp(q, 16'd53);
  pad_to(q, frame);
  e = new();
  e.eth(q, 0);
  e.ipv4(q, 14, ihl);
  e.udp(q, 14 + 4 * ihl);
  e.accepted(14 + 4 * ihl + 8, 3);
  return directed(label, q, e);
endfunction

function automatic packet tcp_frame(string label, int frame, int data_offset);
  bytes_t     q;
  expectation e;
  add_eth(q, 16'h0800);
  add_ipv4(q, 5, 8'd6);
  add_tcp(q, data_offset);
  pad_to(q, frame);
  e = new();
  e.eth(q, 0);
  e.ipv4(q, 14, 5);
  e.tcp(q, 34, data_offset);
  e.accepted(34 + 4 * data_offset, 3);
  return directed(label, q, e);
endfunction

// Type-length chain on the second bank: lengths of type-1 records, then a type-2 record
function automatic packet tlv_frame(string label, int lengths[$], int last_length, int frame);
  bytes_t     q;
  expectation e;
  int         base;
  e = new();
  base = 0;
  foreach (lengths[i]) begin
    add_tlv(q, 8'h01, lengths[i]);
    e.set(c16(15), q, base);
    base += lengths[i];
  end
  add_tlv(q, 8'h02, last_length);
  pad_to(q, frame);
  e.set(c16(16), q, base);
  if (last_length >= 8) e.set(c32(0), q, base + 4);
  if (last_length >= 64) e.set(c8(9), q, base + 63);
  e.accepted(base + last_length, lengths.size() + 1);
  return directed(label, q, e, 1'b1);
endfunction

function automatic packet failing(string label, bytes_t q, reason_t r, int t, bit epoch = 0);
  expectation e;
  e = new();
  e.failed(r, t);
  return directed(label, q, e, epoch);
endfunction

function automatic packet vlan_stack(string label, int tags, logic [7:0] proto, int frame);
  bytes_t     q;
  expectation e;
  add_eth(q, 16'h8100);
  for (int i = 0; i < tags; i++) begin
    add_vlan(q, (i == tags - 1) ? 16'h0800 : 16'h8100);
  end
  add_ipv4(q, 5, proto);
  pad_to(q, frame);
  e = new();
  e.eth(q, 0);
  e.vlan(q, 14 + 4 * (tags - 1));
  e.ipv4(q, 14 + 4 * tags, 5);
  e.accepted(14 + 4 * tags + 20, tags + 2);
  return directed(label, q, e);
endfunction

// Directed cases
task automatic test_eth_ipv4_udp();
  queue_packet(0, udp_frame("udp100", 100));
  queue_packet(1, udp_frame("udp300", 300));
  queue_packet(2, udp_frame("udp1500", 1500));
  run_all();
endtask

task automatic test_frame64();
  queue_packet(0, udp_frame("udp64", 64));
  queue_packet(1, tcp_frame("tcp64", 64, 5));
  queue_packet(2, udp_frame("udp64_cpu", 64));
  queue_packet(0, tcp_frame("tcp64_again", 64, 5));
  run_all();
endtask

task automatic test_end_at_packet_end();
  int lengths[$];
  queue_packet(0, udp_frame("udp42", 42));
  lengths = '{60};
  queue_packet(1, tlv_frame("tlv100", lengths, 40, 100));
  queue_packet(2, tcp_frame("tcp54", 54, 5));
  run_all();
endtask

task automatic test_truncated();
  bytes_t q;
  packet  p;
  p = udp_frame("udp_cut40", 42);
  q = p.data;
  q = q[0:39];
  queue_packet(0, failing("udp_cut40", q, RSN_TRUNCATED, 3));
  q = q[0:29];
  queue_packet(1, failing("ipv4_cut30", q, RSN_TRUNCATED, 2));
  q = q[0:11];
  queue_packet(2, failing("eth_cut12", q, RSN_RUNT, 1));
  q.delete();
  add_tlv(q, 8'h02, 30);
  q = q[0:19];
  queue_packet(0, failing("tlv_cut20", q, RSN_TRUNCATED, 1, 1'b1));
  run_all();
endtask

// Frames under 14 bytes fail as runts whatever the program decides
task automatic test_runt();
  bytes_t q;
  packet  p;
  int     lengths[$];

  // Cut an Ethernet header to 1 and 13 bytes, and keep 14 bytes
  add_eth(q, 16'h0800);
  q = q[0:0];
  queue_packet(0, failing("runt1", q, RSN_RUNT, 1));
  q.delete();
  add_eth(q, 16'h0800);
  q = q[0:12];
  queue_packet(1, failing("runt13", q, RSN_RUNT, 1));
  q.delete();
  add_eth(q, 16'h0800);
  queue_packet(2, failing("ipv4_after_eth14", q, RSN_TRUNCATED, 2));
  q.delete();
  add_eth(q, 16'h0806);
  queue_packet(0, failing("arp14", q, RSN_ARP, 1));

  // Accept, continue or reject in the type-length program
  lengths = '{};
  queue_packet(1, tlv_frame("tlv_accept14", lengths, 14, 14));
  q.delete();
  add_tlv(q, 8'h02, 10);
  pad_to(q, 12);
  queue_packet(2, failing("runt_accept", q, RSN_RUNT, 1, 1'b1));
  q.delete();
  add_tlv(q, 8'h01, 4);
  add_tlv(q, 8'h01, 3);
  add_tlv(q, 8'h02, 5);
  pad_to(q, 13);
  queue_packet(0, failing("runt_chain_accept", q, RSN_RUNT, 3, 1'b1));
  q.delete();
  add_tlv(q, 8'h03, 2);
  pad_to(q, 5);
  queue_packet(1, failing("runt_reject", q, RSN_RUNT, 1, 1'b1));
  run_all();

  // Hold the only beat back while a program that reads no byte accepts
  load_program(1, blind_program());
  q.delete();
  put_random(q, 5);
  p = failing("runt_blind", q, RSN_RUNT, 1, 1'b1);
  p.beat_gap[0] = 6;
  queue_packet(2, p);
  q.delete();
  put_random(q, 64);
  p = failing("blind64", q, RSN_NONE, 1, 1'b1);
  p.expect_result.accepted(0, 1);
  p.beat_gap[0] = 6;
  queue_packet(0, p);
  run_all();
endtask

task automatic test_ternary_miss();
  bytes_t q;
  add_eth(q, 16'h9999);
  pad_to(q, 80);
  queue_packet(0, failing("ethertype_miss", q, RSN_NO_MATCH, 1));
  q.delete();
  add_eth(q, 16'h0806);
  pad_to(q, 64);
  queue_packet(1, failing("arp_reject", q, RSN_ARP, 1));
  q.delete();
  add_eth(q, 16'h86DD);
  add_ipv6(q, 8'd17);
  add_udp(q, 16'd80);
  pad_to(q, 100);
  q[14] = 8'h60;
  queue_packet(2, ipv6_udp_packet(q));
  run_all();
endtask

function automatic packet ipv6_udp_packet(bytes_t q);
  expectation e;
  e = new();
  e.eth(q, 0);
  e.ipv6(q, 14);
  e.udp(q, 54);
  e.accepted(62, 3);
  return directed("ipv6_udp", q, e);
endfunction

task automatic test_ipv4_ihl_low();
  bytes_t q;
  packet  p;
  p = udp_frame("ihl4", 80);
  q = p.data;
  q[14] = 8'h44;
  queue_packet(0, failing("ihl4", q, RSN_BAD_LENGTH, 2));
  q[14] = 8'h40;
  queue_packet(1, failing("ihl0", q, RSN_BAD_LENGTH, 2));
  q[14] = 8'h41;
  queue_packet(2, failing("ihl1", q, RSN_BAD_LENGTH, 2));
  queue_packet(0, udp_frame("ihl5", 80));
  run_all();
endtask

task automatic test_ipv4_options();
  queue_packet(0, udp_frame("ihl6", 100, 6));
  queue_packet(1, udp_frame("ihl15", 130, 15));
  queue_packet(2, udp_frame("ihl10", 64 + 40, 10));
  queue_packet(0, udp_frame("ihl15_short", 82, 15));
  run_all();
endtask

task automatic test_tcp_options();
  queue_packet(0, tcp_frame("doff8", 100, 8));
  queue_packet(1, tcp_frame("doff11", 120, 11));
  queue_packet(2, tcp_frame("doff15", 94, 15));
  run_all();
endtask

task automatic test_mpls_stack();
  bytes_t     q;
  expectation e;
  add_eth(q, 16'h8847);
  for (int i = 0; i < 5; i++) add_mpls(q, i == 4);
  add_ipv4(q, 5, 8'd17);
  add_udp(q, 16'd7);
  pad_to(q, 100);
  e = new();
  e.eth(q, 0);
  e.set(c32(2), q, 30);
  e.ipv4(q, 34, 5);
  e.udp(q, 54);
  e.accepted(62, 8);
  queue_packet(0, directed("mpls5", q, e));
  queue_packet(1, directed("mpls5_ch1", q, e));
  run_all();
endtask

task automatic test_tunnel();
  bytes_t     q;
  expectation e;
  add_eth(q, 16'h86DD);
  add_ipv6(q, 8'd17);
  add_udp(q, 16'd4789);
  add_vxlan(q);
  add_eth(q, 16'h0800);
  add_ipv4(q, 5, 8'd6);
  add_tcp(q, 5);
  pad_to(q, 150);
  e = new();
  e.eth(q, 70);
  e.ipv6(q, 14);
  e.udp(q, 54);
  e.vxlan(q, 62);
  e.ipv4(q, 84, 5);
  e.tcp(q, 104, 5);
  e.accepted(124, 7);
  queue_packet(2, directed("vxlan_ipv6", q, e));
  run_all();
endtask

task automatic test_depth();
  bytes_t q;
  packet  p;
  queue_packet(0, vlan_stack("depth16", 14, 8'd1, 128));
  p = vlan_stack("depth17_vlan", 15, 8'd1, 128);
  queue_packet(1, failing("depth17_vlan", p.data, RSN_TOO_DEEP, 16));
  p = vlan_stack("depth17_udp", 14, 8'd17, 128);
  queue_packet(2, failing("depth17_udp", p.data, RSN_TOO_DEEP, 16));
  run_all();
endtask

task automatic test_hdr_256();
  int lengths[$];
  lengths = '{200};
  queue_packet(0, tlv_frame("end256", lengths, 56, 300));
  lengths = '{100, 92};
  queue_packet(1, tlv_frame("end256_span64", lengths, 64, 256));
  lengths = '{250};
  queue_packet(2, tlv_frame("end256_short", lengths, 6, 400));
  run_all();
endtask

task automatic test_hdr_cross_256();
  bytes_t q;
  add_tlv(q, 8'h01, 200);
  add_tlv(q, 8'h02, 57);
  pad_to(q, 300);
  queue_packet(0, failing("cross256", q, RSN_HDR_BEYOND_256, 2, 1'b1));
  q.delete();
  add_tlv(q, 8'h01, 255);
  pad_to(q, 300);
  q[255] = 8'h02;
  queue_packet(1, failing("match_at_256", q, RSN_HDR_BEYOND_256, 2, 1'b1));
  q.delete();
  add_tlv(q, 8'h01, 200);
  add_tlv(q, 8'h01, 56);
  pad_to(q, 300);
  queue_packet(2, failing("base256", q, RSN_HDR_BEYOND_256, 3, 1'b1));
  q.delete();
  add_tlv(q, 8'h01, 60);
  add_tlv(q, 8'h02, 255);
  q = q[0:99];
  queue_packet(0, failing("beyond_before_truncated", q, RSN_HDR_BEYOND_256, 2, 1'b1));
  run_all();
endtask

// A late beat of a freed context must not reach the packet that took it next
task automatic test_late_beat();
  packet      cpu;
  packet      ch0;
  packet      filler    [$];
  int         filler_ctx[$];
  seq_t       filler_seq[$];
  bytes_t     q;
  int         cpu_ctx;
  int         ch0_ctx;
  int         ctx;
  seq_t       cpu_seq;
  seq_t       ch0_seq;
  seq_t       seq;
  expectation e;

  // Send a 300-byte CPU packet that parses to byte 34 from its first beat
  add_eth(q, 16'h0800);
  add_ipv4(q, 5, 8'd1);
  pad_to(q, 300);
  e = new();
  e.eth(q, 0);
  e.ipv4(q, 14, 5);
  e.accepted(34, 2);
  cpu = directed("cpu300", q, e);
  @(negedge clk_i);
  take_context(2, cpu, cpu_ctx, cpu_seq);
  drive_beat(2, cpu_ctx, cpu_seq, cpu, 0);
  @(negedge clk_i);
  take[2] = '0;
  beat[2] = '0;
  while (pending[2].size() > 0) @(negedge clk_i);
  $display("[%0d] cpu packet finished on context %0d", cycle, cpu_ctx);

  // Hold channel 0 contexts until channel 0 is offered the freed one
  while (!(context_ready[0] && int'(context_id[0]) == cpu_ctx)) begin
    packet f;
    f = udp_frame("filler", 64);
    take_context(0, f, ctx, seq);
    filler.push_back(f);
    filler_ctx.push_back(ctx);
    filler_seq.push_back(seq);
    @(negedge clk_i);
    take[0] = '0;
    if (filler.size() > 20) begin
      fail_check("channel 0 never offered the freed context");
      return;
    end
  end
  $display("[%0d] %0d fillers held, channel 0 offered context %0d", cycle, filler.size(),
           context_id[0]);

  // Take it for a channel 0 packet that needs its second beat for the UDP header
  ch0 = udp_frame("ch0_after_cpu", 120, 15);
  take_context(0, ch0, ch0_ctx, ch0_seq);
  drive_beat(0, ch0_ctx, ch0_seq, ch0, 0);
  @(negedge clk_i);
  take[0] = '0;
  beat[0] = '0;
  if (ch0_ctx != cpu_ctx) fail_check("channel 0 did not reuse the context");

  // Deliver the late CPU beat 1, all ones, then the real beat 1
  beat[2] = '{
      valid: 1'b1,
      context_id: context_t'(cpu_ctx),
      src: SRC_CPU,
      seq: cpu_seq,
      beat: 2'd1,
      bytes: BEAT_BYTES_W'(64),
      last: 1'b0,
      data: '1
  };
  @(negedge clk_i);
  beat[2] = '0;
  repeat (4) @(negedge clk_i);
  drive_beat(0, ch0_ctx, ch0_seq, ch0, 1);
  @(negedge clk_i);
  beat[0] = '0;

  // Finish the fillers
  foreach (filler[i]) begin
    drive_beat(0, filler_ctx[i], filler_seq[i], filler[i], 0);
    @(negedge clk_i);
    beat[0] = '0;
  end
  run_all();
endtask

// Packets of both banks in the engines at once
task automatic test_dual_epoch();
  for (int i = 0; i < 60; i++) begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      packet p;
      int    pick;
      pick = $urandom_range(0, 3);
      if (pick == 0) begin
        p = udp_frame($sformatf("udp_e0_%0d", i), $urandom_range(42, 300), $urandom_range(5, 15));
      end else if (pick == 1) begin
        p = tcp_frame($sformatf("tcp_e0_%0d", i), $urandom_range(100, 200), $urandom_range(5, 15));
      end else begin
        int lengths[$];
        int total;
        total = 0;
        repeat ($urandom_range(
            0, 6
        )) begin
          int l;
          l = $urandom_range(2, 30);
          lengths.push_back(l);
          total += l;
        end
        p = tlv_frame($sformatf("tlv_e1_%0d", i), lengths, $urandom_range(2, 70), total + 80);
      end
      p.random_gaps(4);
      queue_packet(s, p);
    end
  end
  run_all();
endtask

// Six engines, one transition per cycle each
task automatic test_throughput();
  longint first_cycle;
  longint last_cycle;
  longint first_transitions;
  longint last_transitions;
  real    rate;
  for (int i = 0; i < 300; i++) begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      packet p;
      p = vlan_stack($sformatf("deep_%0d_%0d", s, i), 14, 8'd1, 128);
      p.gap_before = 0;
      foreach (p.beat_gap[b]) p.beat_gap[b] = 0;
      queue_packet(s, p);
    end
  end
  fork
    run_all();
    begin
      wait (checked >= 100);
      first_cycle = cycle;
      first_transitions = transitions_seen;
      wait (checked >= 800);
      last_cycle = cycle;
      last_transitions = transitions_seen;
    end
  join
  rate = real'(last_transitions - first_transitions) / real'(last_cycle - first_cycle);
  $display("throughput: %0d transitions in %0d cycles, %0.3f per cycle over %0d engines",
           last_transitions - first_transitions, last_cycle - first_cycle, rate, NUM_ENGINES);
  if (rate < 0.97 * NUM_ENGINES)
    fail_check($sformatf("throughput %0.3f below %0.2f", rate, 0.97 * NUM_ENGINES));
endtask

// Random packets against the reference model
function automatic bytes_t random_network_packet();
  bytes_t q;
  int     kind;
  int     frame;
  kind = $urandom_range(0, 9);
  case ($urandom_range(
      0, 4
  ))
    0: add_eth(q, 16'h8100);
    1: add_eth(q, 16'h8847);
    2: add_eth(q, 16'h86DD);
    3: add_eth(q, 16'($urandom_range(0, 3) == 0 ? $urandom : 16'h0800));
    default: add_eth(q, 16'h0800);
  endcase
  repeat (16) begin
    if (q.size() > 14 && $urandom_range(0, 3) == 0) break;
    case ($urandom_range(
        0, 7
    ))
      0: add_vlan(q, $urandom_range(0, 1) ? 16'h8100 : 16'h0800);
      1: add_mpls(q, $urandom_range(0, 1));
      2:
      add_ipv4(q, $urandom_range(0, 4) == 0 ? $urandom_range(0, 15) : 5, $urandom_range(0, 1
               ) ? 8'd17 : 8'd6);
      3: add_ipv6(q, $urandom_range(0, 1) ? 8'd17 : 8'd6);
      4: add_udp(q, $urandom_range(0, 1) ? 16'd4789 : 16'($urandom));
      5: add_tcp(q, $urandom_range(0, 15));
      6: add_vxlan(q);
      default: add_eth(q, 16'h0800);
    endcase
  end
  frame = (kind < 3) ? $urandom_range(1, q.size() + 4) : q.size() + $urandom_range(0, 200);
  if (frame < 1) frame = 1;
  pad_to(q, frame);
  while (q.size() > frame) void'(q.pop_back());
  return q;
endfunction

function automatic bytes_t random_tlv_packet();
  bytes_t q;
  int     frame;
  int     records;
  records = $urandom_range(1, 20);
  for (int r = 0; r < records; r++) begin
    int kind;
    int length;
    kind   = $urandom_range(0, 19);
    length = ($urandom_range(0, 9) == 0) ? $urandom_range(0, 255) : $urandom_range(2, 24);
    put(q,
        (r == records - 1 && kind < 16) ? 8'h02 : (kind < 17) ? 8'h01 :
           (kind < 19) ? 8'h03 : 8'($urandom_range(
        0, 4)), 1);
    put(q, length, 1);
    put_random(q, (length > 2) ? length - 2 : 0);
  end
  frame = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 400) : q.size() + $urandom_range(0, 40);
  pad_to(q, frame);
  while (q.size() > frame) void'(q.pop_back());
  return q;
endfunction

task automatic test_random();
`ifdef DTX_HAVE_MODEL
  for (int i = 0; i < 300; i++) begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      packet p;
      p = new($sformatf("random_%0d_%0d", s, i));
      p.use_model = 1;
      p.epoch = $urandom_range(0, 1);
      p.data = p.epoch ? random_tlv_packet() : random_network_packet();
      p.random_gaps(6);
      queue_packet(s, p);
    end
  end
  run_all();
`else
  fail_check("reference model dtx_model_pkg is not available, random test cannot run");
`endif
endtask

// Read the parser lines of a case program into its bank and the model
task automatic load_case_program(string path, output bit found, output bit bank);
  int    handle;
  string text;
  int    line_bank;
  int    target;
  int    stage;
  int    index;
  logic [CFG_DATA_W-1:0] data;
  found  = 0;
  bank   = 0;
  handle = $fopen(path, "r");
  if (handle == 0) return;
  found = 1;
  $display("[%0d] loading case program %s", cycle, path);
  while ($fgets(
      text, handle
  ) != 0) begin
    if (text.len() < 4 || text.substr(0, 2) != "cfg") continue;
    void'($sscanf(text, "cfg %d %d %d %d %h", line_bank, target, stage, index, data));
    bank = line_bank[0];
    if (target == int'(CFG_GLOBAL) && index == GLOBAL_PARSE_START) begin
      parse_start[bank] = parse_start_t'(data[$bits(parse_start_t)-1:0]);
`ifdef DTX_HAVE_MODEL
      model.set_start(bank, parse_start_t'(data[$bits(parse_start_t)-1:0]));
`endif
    end else if (target == int'(CFG_PARSE_TCAM)) begin
      cfg(bank, CFG_PARSE_TCAM, index, data);
`ifdef DTX_HAVE_MODEL
      model.write_tcam(bank, index, parse_tcam_entry_t'(data[$bits(parse_tcam_entry_t)-1:0]));
`endif
    end else if (target == int'(CFG_PARSE_ACTION)) begin
      cfg(bank, CFG_PARSE_ACTION, index, data);
`ifdef DTX_HAVE_MODEL
      model.write_action(bank, index, parse_action_t'(data[$bits(parse_action_t)-1:0]));
`endif
    end
  end
  $fclose(handle);
endtask

// Spread the packets of a case file over the sources
task automatic queue_case_packets(string path, bit bank, string label);
  int    handle;
  string text;
  string name;
  string hex;
  int    count;
  handle = $fopen(path, "r");
  if (handle == 0) begin
    fail_check($sformatf("cannot open %s", path));
    return;
  end
  count = 0;
  while ($fgets(
      text, handle
  ) != 0) begin
    packet p;
    if (text.len() < 4 || text.substr(0, 2) != "pkt") continue;
    void'($sscanf(text, "pkt %s %s", name, hex));
    p = new($sformatf("%s/%s", label, name));
    for (int i = 0; i + 1 < hex.len(); i += 2) begin
      p.data.push_back(8'(hex.substr(i, i + 1).atohex()));
    end
    p.use_model = 1;
    p.epoch = bank;
    p.random_gaps(3);
    queue_packet(count % NUM_SOURCES, p);
    count++;
  end
  $fclose(handle);
  $display("[%0d] %0d packets from %s", cycle, count, path);
endtask

// Programs and packets of the shared test cases, checked against the model
task automatic test_cases();
`ifdef DTX_HAVE_MODEL
  string programs[$];
  string packets[$];
  string directory;
  int    loaded;
  programs = '{
      "datacenter",
      "datacenter",
      "provider",
      "enterprise",
      "tunnel",
      "tunnel",
      "tunnel",
      "deep16"
  };
  packets = '{
      "datacenter",
      "datacenter_64",
      "provider",
      "enterprise",
      "tunnel",
      "tunnel_65",
      "tunnel_1518",
      "deep16"
  };
  if (!$value$plusargs("CASES=%s", directory)) directory = "dv/tests/cases";
  loaded = 0;
  foreach (programs[n]) begin
    bit found;
    bit bank;
    load_case_program($sformatf("%s/%s.prog", directory, programs[n]), found, bank);
    if (!found) continue;
    loaded++;
    queue_case_packets($sformatf("%s/%s.pkts", directory, packets[n]), bank, packets[n]);
    run_all();
  end
  if (loaded == 0) fail_check($sformatf("no case programs found in %s", directory));
`else
  fail_check("reference model dtx_model_pkg is not available, case test cannot run");
`endif
endtask

// Reset in mid-traffic, then configure in the first cycle after reset and parse again
task automatic test_reset();
  for (int i = 0; i < 40; i++) begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      packet p;
      p = udp_frame($sformatf("before_%0d_%0d", s, i), $urandom_range(42, 300),
                    $urandom_range(5, 15));
      queue_packet(s, p);
    end
  end
  sources_done = 0;
  for (int s = 0; s < NUM_SOURCES; s++) begin
    fork
      automatic int source = s;
      begin
        run_source(source);
        sources_done++;
      end
    join_none
  end
  repeat ($urandom_range(60, 200)) @(negedge clk_i);
  $display("[%0d] reset with %0d parses in flight", cycle,
           pending[0].size() + pending[1].size() + pending[2].size());
  abort  = 1;
  rst_ni = 1'b0;
  take   = '0;
  beat   = '0;
  repeat (3) @(negedge clk_i);
  wait (sources_done == NUM_SOURCES);
  for (int s = 0; s < NUM_SOURCES; s++) begin
    pending[s].delete();
    send_queue[s].delete();
  end
  take = '0;
  beat = '0;
  abort = 0;
  rst_ni = 1'b1;

  // Write the state table in the first cycle out of reset
  network = network_program();
  cfg_write.valid = 1'b1;
  cfg_write.bank = 1'b0;
  cfg_write.target = CFG_PARSE_TCAM;
  cfg_write.index = '0;
  cfg_write.data = CFG_DATA_W'(network.tcam[0]);
  @(negedge clk_i);
  cfg_write = '0;
  if (!init_done) fail_check("init_done low after reset");
  load_both();
  for (int i = 0; i < 20; i++) begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      queue_packet(s, udp_frame($sformatf("after_%0d_%0d", s, i), $urandom_range(42, 300)));
    end
  end
  run_all();
endtask

task automatic run_test(string name, output bit ok);
  ok = 1;
  load_both();
  case (name)
    "eth_ipv4_udp": test_eth_ipv4_udp();
    "frame64": test_frame64();
    "end_at_packet_end": test_end_at_packet_end();
    "truncated": test_truncated();
    "runt": test_runt();
    "ternary_miss": test_ternary_miss();
    "ipv4_ihl_low": test_ipv4_ihl_low();
    "ipv4_options": test_ipv4_options();
    "tcp_options": test_tcp_options();
    "mpls_stack": test_mpls_stack();
    "tunnel": test_tunnel();
    "depth": test_depth();
    "hdr_256": test_hdr_256();
    "hdr_cross_256": test_hdr_cross_256();
    "late_beat": test_late_beat();
    "dual_epoch": test_dual_epoch();
    "throughput": test_throughput();
    "random": test_random();
    "cases": test_cases();
    "reset": test_reset();
    default: ok = 0;
  endcase
endtask
