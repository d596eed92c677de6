// Deparser and checksum pre-sum testbench

module dtx_deparser_tb;
  import dtx_pkg::*;
  import dtx_deparser_ref_pkg::*;

  localparam int unsigned ID_DEPTH = 4096;
  localparam int unsigned MAX_DEPARSER_LATENCY = 7;
  localparam int unsigned MAX_PRESUM_LATENCY = 2;
  localparam int unsigned DRAIN_CYCLES = 200;
  localparam int unsigned MAX_REPORTS = 20;

  // Containers of the protocol listing
  localparam int unsigned C_DST_HI = 80, C_DST_LO = 32, C_SRC_HI = 81, C_SRC_LO = 33;
  localparam int unsigned C_VLAN = 82, C_ETHERTYPE = 34, C_MPLS = 83;
  localparam int unsigned C_IP_VER = 0, C_IP_TOS = 1, C_IP_LEN = 35, C_IP_ID = 36;
  localparam int unsigned C_IP_FRAG = 37, C_IP_TTL = 2, C_IP_PROTO = 3, C_IP_CSUM = 38;
  localparam int unsigned C_IP_SRC = 88, C_IP_DST = 89;
  localparam int unsigned C_UDP_SPORT = 39, C_UDP_DPORT = 40, C_UDP_LEN = 41, C_UDP_CSUM = 42;
  localparam int unsigned C_UDP_LEN_COPY = 43;
  localparam int unsigned C_OIP_VER = 4, C_OIP_TOS = 5, C_OIP_LEN = 44, C_OIP_ID = 45;
  localparam int unsigned C_OIP_FRAG = 46, C_OIP_TTL = 6, C_OIP_PROTO = 7, C_OIP_CSUM = 47;
  localparam int unsigned C_OIP_SRC = 90, C_OIP_DST = 91;

  typedef struct {
    int unsigned id;
    deparsed_t deparsed;
    bit [HDR_ROWS_W-1:0] credit;
  } expect_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  cfg_write_t cfg_write;
  bank_regs_t [1:0] bank_regs;
  slot_t entry_slot;
  slot_t presum_slot;
  slot_t stage_slot;
  deparsed_t deparsed;
  pipe_exit_t pipe_exit;
  credit_return_t credit_return;
  response_t response;

  deparser_model model = new();
  slot_t drive_q[$];
  cfg_write_t cfg_q[$];
  expect_t expect_q[$];
  response_t response_expect_q[$];
  int unsigned token_in_q[$];
  phv_t egress_phv[ID_DEPTH];
  int unsigned presum_in_cycle[ID_DEPTH];
  int unsigned deparser_in_cycle[ID_DEPTH];
  int unsigned next_id = 0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned reports = 0;
  int unsigned tests_passed = 0;
  int unsigned tests_failed = 0;
  int unsigned checked_packets = 0;
  int unsigned checked_responses = 0;
  int deparser_latency = -1;
  int presum_latency = -1;
  int unsigned latency_errors = 0;
  int unsigned overflow_count = 0;
  int unsigned emitted_count = 0;

  always #1.5625 clk_i = ~clk_i;

  dtx_csum_presum u_presum (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_write_i(cfg_write),
      .slot_i     (entry_slot),
      .slot_o     (presum_slot)
  );

  // Stand in for the stages: replace the PHV with the one the actions produce
  always_comb begin
    stage_slot = presum_slot;
    if (presum_slot.kind == SLOT_PACKET) begin
      stage_slot.phv = egress_phv[presum_slot.meta.timestamp%ID_DEPTH];
    end
  end

  dtx_deparser u_deparser (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_write_i    (cfg_write),
      .bank_regs_i    (bank_regs),
      .slot_i         (stage_slot),
      .deparsed_o     (deparsed),
      .exit_o         (pipe_exit),
      .credit_return_o(credit_return),
      .response_o     (response)
  );

  // Report a mismatch
  function automatic void fail(string message);
    errors++;
    if (reports < MAX_REPORTS) $display("[%0d] ERROR %s", cycle, message);
    reports++;
  endfunction

  // Drive one slot and one configuration write per cycle
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (!rst_ni) begin
      entry_slot <= '0;
      cfg_write  <= '0;
    end else begin
      entry_slot <= (drive_q.size() != 0) ? drive_q.pop_front() : slot_t'('0);
      cfg_write  <= (cfg_q.size() != 0) ? cfg_q.pop_front() : cfg_write_t'('0);
    end
  end

  // Check outputs and latencies between edges
  always @(negedge clk_i) begin
    if (rst_ni) begin
      if (entry_slot.kind == SLOT_PACKET)
        presum_in_cycle[entry_slot.meta.timestamp%ID_DEPTH] = cycle;
      if (presum_slot.kind == SLOT_PACKET) begin
        check_latency(presum_latency, cycle - presum_in_cycle[presum_slot.meta.timestamp%ID_DEPTH],
                      MAX_PRESUM_LATENCY, "pre-sum");
      end
      if (stage_slot.kind == SLOT_PACKET) begin
        deparser_in_cycle[stage_slot.meta.timestamp%ID_DEPTH] = cycle;
      end
      if (stage_slot.kind == SLOT_TOKEN && token_is_read(stage_slot.token.op)) begin
        token_in_q.push_back(cycle);
      end
      check_packet();
      check_response();
    end
  end

  function automatic void check_latency(inout int measured, input int unsigned latency,
                                        input int unsigned limit, input string name);
    if (measured < 0) measured = int'(latency);
    if (latency != measured || latency > limit) begin
      latency_errors++;
      fail($sformatf(
           "%s latency %0d, first slot took %0d, limit %0d", name, latency, measured, limit));
    end
  endfunction

  function automatic void check_packet();
    expect_t expected;
    if (deparsed.valid !== pipe_exit.valid || deparsed.valid !== credit_return.valid) begin
      fail($sformatf(
           "valid mismatch deparsed %b exit %b credit %b",
           deparsed.valid,
           pipe_exit.valid,
           credit_return.valid
           ));
    end
    if (deparsed.valid !== 1'b1) return;
    if (expect_q.size() == 0) begin
      fail("deparsed packet with none expected");
      return;
    end
    expected = expect_q.pop_front();
    checked_packets++;
    check_latency(deparser_latency, cycle - deparser_in_cycle[expected.id%ID_DEPTH],
                  MAX_DEPARSER_LATENCY, "deparser");
    if (deparsed.meta.timestamp != expected.deparsed.meta.timestamp) begin
      fail($sformatf("packet %0d out of order, got %0d", expected.id, deparsed.meta.timestamp));
      return;
    end
    if (deparsed.meta !== expected.deparsed.meta) begin
      fail($sformatf(
           "packet %0d meta\n  got %h\n  exp %h", expected.id, deparsed.meta, expected.deparsed.meta
           ));
    end
    if (deparsed.length !== expected.deparsed.length) begin
      fail($sformatf(
           "packet %0d length %0d, expected %0d",
           expected.id,
           deparsed.length,
           expected.deparsed.length
           ));
    end
    if (deparsed.reserved_rows !== expected.deparsed.reserved_rows) begin
      fail($sformatf(
           "packet %0d reserved rows %0d, expected %0d",
           expected.id,
           deparsed.reserved_rows,
           expected.deparsed.reserved_rows
           ));
    end
    for (int k = 0; k < HDR_MAX_BYTES; k++) begin
      if (deparsed.bytes[k] !== expected.deparsed.bytes[k]) begin
        fail($sformatf(
             "packet %0d byte %0d is %h, expected %h",
             expected.id,
             k,
             deparsed.bytes[k],
             expected.deparsed.bytes[k]
             ));
        break;
      end
    end
    if (pipe_exit.meta !== expected.deparsed.meta)
      fail($sformatf("packet %0d exit meta", expected.id));
    if (credit_return.rows !== expected.credit || credit_return.src !== src_e'(expected.deparsed.meta.flags.src)) begin
      fail($sformatf(
           "packet %0d credit %0d src %0d, expected %0d src %0d",
           expected.id,
           credit_return.rows,
           credit_return.src,
           expected.credit,
           expected.deparsed.meta.flags.src
           ));
    end
    if (expected.deparsed.meta.reason == RSN_EMIT_OVERFLOW && expected.deparsed.length == 0)
      overflow_count++;
    if (expected.deparsed.length != 0) emitted_count++;
  endfunction

  function automatic void check_response();
    response_t   expected;
    int unsigned entered;
    if (response.valid !== 1'b1) return;
    if (response_expect_q.size() == 0) begin
      fail("response with none expected");
      return;
    end
    expected = response_expect_q.pop_front();
    entered  = token_in_q.pop_front();
    checked_responses++;
    if (response !== expected) fail($sformatf("response\n  got %h\n  exp %h", response, expected));
    if (deparser_latency >= 0 && cycle - entered != deparser_latency) begin
      latency_errors++;
      fail($sformatf("response latency %0d, packets take %0d", cycle - entered, deparser_latency));
    end
  endfunction

  // Stimulus helpers

  function automatic phv_t random_phv(int unsigned density);  /*verilator no_inline_task*/
    phv_t phv;
    for (int i = 0; i < NUM_C8; i++) phv.data.c8[i] = 8'($urandom);
    for (int i = 0; i < NUM_C16; i++) phv.data.c16[i] = 16'($urandom);
    for (int i = 0; i < NUM_C32; i++) phv.data.c32[i] = $urandom;
    for (int i = 0; i < NUM_CONTAINERS; i++) phv.valid[i] = ($urandom_range(99) < density);
    return phv;
  endfunction

  function automatic meta_t random_meta(bit epoch);  /*verilator no_inline_task*/
    meta_t meta;
    logic [$bits(meta_t)-1:0] bits;
    for (int i = 0; i < $bits(meta_t); i += 32) bits[i+:32] = $urandom;
    meta = meta_t'(bits);
    meta.flags.src = 2'($urandom_range(2));
    meta.flags.epoch = epoch;
    meta.flags.parse_fail = 1'b0;
    meta.parse_end = 16'($urandom_range(256));
    return meta;
  endfunction

  // Queue a packet with its PHV at entry and after the stages
  task automatic send_packet(meta_t meta, phv_t entry_phv, phv_t exit_phv, bit check_bytes = 1'b0,
                             byte_q_t on_wire = {});
    expect_t expected;
    slot_t slot;
    byte_q_t bytes;
    bit [NUM_CSUM_UNITS-1:0][15:0] sums;
    meta_t expected_meta;
    expected.id = next_id++;
    meta.timestamp = expected.id;
    expected_meta = meta;
    model.presum(entry_phv, meta.flags.epoch, sums);
    expected_meta.csum_presum = sums;
    model.predict(expected_meta, exit_phv, expected.deparsed, expected.credit, bytes);
    if (check_bytes && bytes != on_wire) begin
      fail($sformatf(
           "reference model header (%0d bytes) differs from the packet builder (%0d bytes)",
           bytes.size(),
           on_wire.size()
           ));
      for (int k = 0; k < bytes.size() && k < on_wire.size(); k++) begin
        if (bytes[k] != on_wire[k]) begin
          fail($sformatf(
               "  first difference at byte %0d: model %h builder %h", k, bytes[k], on_wire[k]));
          break;
        end
      end
    end
    egress_phv[expected.id%ID_DEPTH] = exit_phv;
    slot = '0;
    slot.kind = SLOT_PACKET;
    slot.phv = entry_phv;
    slot.meta = meta;
    for (int i = 0; i < TOKEN_DATA_W; i += 32) slot.token.data[i+:32] = $urandom;
    drive_q.push_back(slot);
    expect_q.push_back(expected);
  endtask

  task automatic send_token(bit random_op = 1'b1, token_op_e op = TOK_NOP);
    slot_t slot;
    response_t expected;
    slot = '0;
    slot.kind = SLOT_TOKEN;
    slot.token.op = random_op ? token_op_e'($urandom_range(14)) : op;
    slot.token.stage = 4'($urandom);
    slot.token.tag = 8'($urandom);
    slot.token.addr = 24'($urandom);
    for (int i = 0; i < TOKEN_DATA_W; i += 32) slot.token.data[i+:32] = $urandom;
    slot.phv = random_phv(50);
    drive_q.push_back(slot);
    if (token_is_read(slot.token.op)) begin
      expected = '0;
      expected.valid = 1'b1;
      expected.stage = slot.token.stage;
      expected.tag = slot.token.tag;
      expected.status = STATUS_OK;
      expected.data = slot.token.data;
      response_expect_q.push_back(expected);
    end
  endtask

  task automatic send_empty();
    slot_t slot;
    slot = '0;
    slot.phv = random_phv(50);
    drive_q.push_back(slot);
  endtask

  task automatic write_emit(int bank, int slice, emit_slice_t data);
    cfg_write_t write;
    write = '0;
    write.valid = 1'b1;
    write.bank = bank[0];
    write.target = CFG_EMIT;
    write.stage = 4'($urandom);
    write.index = 16'(slice);
    write.data = CFG_DATA_W'(data);
    cfg_q.push_back(write);
    model.write_emit(bank, slice, data);
  endtask

  task automatic write_csum(int bank, int unit, csum_cfg_t cfg);
    cfg_write_t write;
    write = '0;
    write.valid = 1'b1;
    write.bank = bank[0];
    write.target = CFG_CSUM;
    write.index = 16'(unit);
    write.data = CFG_DATA_W'(cfg);
    for (int i = $bits(csum_cfg_t); i < CFG_DATA_W; i++) write.data[i] = 1'($urandom);
    cfg_q.push_back(write);
    model.csum[bank][unit] = cfg;
  endtask

  // Write a whole emit listing from a list of slots
  task automatic load_program(int bank, emit_ref_t listing[EMIT_SLOTS]);
    emit_slice_t slice;
    for (int s = 0; s < 2; s++) begin
      slice = '0;
      for (int i = 0; i < EMIT_SLICE_SLOTS; i++) begin
        if (s * EMIT_SLICE_SLOTS + i < EMIT_SLOTS) slice[i] = listing[s*EMIT_SLICE_SLOTS+i];
        else slice[i] = emit_ref_t'($urandom);
      end
      write_emit(bank, s, slice);
    end
  endtask

  task automatic set_growth(int bank, int unsigned growth);
    bank_regs[bank].hdr_growth = hdr_offset_t'(growth);
    model.growth[bank] = growth;
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk_i);
  endtask

  task automatic wait_cfg();
    while (cfg_q.size() != 0) @(posedge clk_i);
    wait_cycles(2);
  endtask

  task automatic drain();
    int unsigned waited;
    while (drive_q.size() != 0) @(posedge clk_i);
    waited = 0;
    while ((expect_q.size() != 0 || response_expect_q.size() != 0) && waited < DRAIN_CYCLES) begin
      @(posedge clk_i);
      waited++;
    end
    wait_cycles(MAX_DEPARSER_LATENCY + MAX_PRESUM_LATENCY + 2);
    if (expect_q.size() != 0 || response_expect_q.size() != 0) begin
      fail($sformatf(
           "%0d packets and %0d responses never left", expect_q.size(), response_expect_q.size()));
      expect_q.delete();
      response_expect_q.delete();
    end
  endtask

  task automatic do_reset();
    rst_ni = 1'b0;
    drive_q.delete();
    cfg_q.delete();
    expect_q.delete();
    response_expect_q.delete();
    token_in_q.delete();
    model.reset();
    wait_cycles(3);
    @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  // Test bookkeeping
  string test_name;
  int unsigned test_errors;

  task automatic begin_test(string name);
    test_name   = name;
    test_errors = errors;
    $display("[%0d] test %s started", cycle, name);
  endtask

  task automatic end_test();
    drain();
    if (errors == test_errors) begin
      tests_passed++;
      $display("[%0d] test %s PASSED (%0d packets, %0d responses checked so far)", cycle,
               test_name, checked_packets, checked_responses);
    end else begin
      tests_failed++;
      $display("[%0d] test %s FAILED with %0d errors", cycle, test_name, errors - test_errors);
    end
  endtask

  // Random programs

  function automatic container_t random_container(
      int unsigned profile
  );  /*verilator no_inline_task*/
    case (profile)
      0: return container_t'($urandom_range(127));
      1:
      return ($urandom_range(
          9
      ) < 8) ? container_t'($urandom_range(
          111, 80
      )) : container_t'($urandom_range(
          79
      ));
      default: return container_t'($urandom_range(111));
    endcase
  endfunction

  task automatic random_program(int bank);
    emit_ref_t   listing [EMIT_SLOTS];
    int unsigned profile;
    int unsigned density;
    profile = $urandom_range(3);
    density = (profile == 2) ? 30 : $urandom_range(100, 60);
    for (int i = 0; i < EMIT_SLOTS; i++) begin
      listing[i].valid = ($urandom_range(99) < density);
      listing[i].container = (profile == 3) ? container_t'(i) : random_container(profile);
    end
    load_program(bank, listing);
  endtask

  function automatic csum_cfg_t random_csum();  /*verilator no_inline_task*/
    csum_cfg_t   cfg;
    int unsigned pick;
    cfg.mode = csum_mode_e'($urandom_range(3));
    pick = $urandom_range(99);
    if (pick < 70) cfg.field = container_t'($urandom_range(79, 32));
    else cfg.field = container_t'($urandom_range(127));
    for (int c = 0; c < NUM_CONTAINERS; c++) begin
      cfg.covered[c] = ($urandom_range(99) < 30);
      cfg.odd[c] = 1'($urandom);
    end
    return cfg;
  endfunction

  // Change some values and valid bits as actions would
  function automatic phv_t mutate_phv(phv_t phv);  /*verilator no_inline_task*/
    phv_t result;
    result = phv;
    for (int c = 0; c < NUM_CONTAINERS; c++) begin
      if ($urandom_range(99) < 10) result.valid[c] = ~result.valid[c];
    end
    for (int i = 0; i < NUM_C8; i++) if ($urandom_range(99) < 15) result.data.c8[i] = 8'($urandom);
    for (int i = 0; i < NUM_C16; i++)
    if ($urandom_range(99) < 15) result.data.c16[i] = 16'($urandom);
    for (int i = 0; i < NUM_C32; i++) if ($urandom_range(99) < 15) result.data.c32[i] = $urandom;
    return result;
  endfunction

  task automatic random_packet(bit epoch);
    meta_t meta;
    phv_t  entry_phv;
    phv_t  exit_phv;
    meta = random_meta(epoch);
    entry_phv = random_phv($urandom_range(100, 20));
    exit_phv = mutate_phv(entry_phv);
    if ($urandom_range(99) < 5) begin
      meta.flags.parse_fail = 1'b1;
      meta.parse_end = '0;
      entry_phv.valid = '0;
      exit_phv.valid = '0;
    end
    send_packet(meta, entry_phv, exit_phv);
  endtask

  task automatic random_traffic(int unsigned count, int epoch_mode, bit gaps);
    int unsigned pick;
    for (int unsigned n = 0; n < count; n++) begin
      pick = gaps ? $urandom_range(99) : 0;
      if (pick < 80) begin
        case (epoch_mode)
          0: random_packet(1'b0);
          1: random_packet(1'b1);
          2: random_packet(1'($urandom));
          default: random_packet(n[0]);
        endcase
      end else if (pick < 90) begin
        send_token();
      end else begin
        send_empty();
      end
      if (drive_q.size() > 64) wait_cycles(32);
    end
  endtask

  task automatic random_config();
    for (int b = 0; b < 2; b++) begin
      random_program(b);
      for (int u = 0; u < NUM_CSUM_UNITS; u++) write_csum(b, u, random_csum());
      set_growth(b, $urandom_range(511));
    end
    wait_cfg();
  endtask

  // Protocol packets

  class ipv4_header;
    bit [7:0] tos, ttl, proto;
    bit [15:0] total_length, id, frag, csum;
    bit [31:0] src, dst;

    function void randomize_fields();
      tos = 8'($urandom);
      ttl = 8'($urandom_range(255, 1));
      proto = 8'd17;
      total_length = 16'($urandom);
      id = 16'($urandom);
      frag = 16'($urandom);
      src = $urandom;
      dst = $urandom;
      csum = '0;
    endfunction

    function byte_q_t bytes();
      byte_q_t b;
      b = {
        8'h45,
        tos,
        total_length[15:8],
        total_length[7:0],
        id[15:8],
        id[7:0],
        frag[15:8],
        frag[7:0],
        ttl,
        proto,
        csum[15:8],
        csum[7:0],
        src[31:24],
        src[23:16],
        src[15:8],
        src[7:0],
        dst[31:24],
        dst[23:16],
        dst[15:8],
        dst[7:0]
      };
      return b;
    endfunction

    // Compute the header checksum over the 20 bytes in full
    function void fix_checksum();
      csum = '0;
      csum = ~bytes_sum(bytes());
    endfunction

    function ipv4_header copy();
      ipv4_header c;
      c = new();
      c.tos = tos;
      c.ttl = ttl;
      c.proto = proto;
      c.total_length = total_length;
      c.id = id;
      c.frag = frag;
      c.csum = csum;
      c.src = src;
      c.dst = dst;
      return c;
    endfunction
  endclass

  class packet;
    bit [47:0] dst, src;
    bit vlan;
    bit [15:0] tci;
    int unsigned labels;
    bit [31:0] label[5];
    bit outer;
    ipv4_header outer_ip = new();
    ipv4_header ip = new();
    bit [15:0] sport, dport, udp_length, udp_csum;
    byte_q_t payload;

    function void randomize_fields();
      dst = {16'($urandom), $urandom};
      src = {16'($urandom), $urandom};
      vlan = 1'($urandom);
      tci = 16'($urandom);
      labels = $urandom_range(5);
      for (int i = 0; i < 5; i++) label[i] = $urandom;
      outer = 1'b0;
      outer_ip.randomize_fields();
      outer_ip.proto = 8'd4;
      ip.randomize_fields();
      sport   = 16'($urandom);
      dport   = 16'($urandom);
      payload = {};
      for (int i = $urandom_range(40, 4); i > 0; i--) payload.push_back(8'($urandom));
      udp_length = 16'(8 + payload.size());
      udp_csum   = '0;
    endfunction

    function packet copy();
      packet c;
      c = new();
      c.dst = dst;
      c.src = src;
      c.vlan = vlan;
      c.tci = tci;
      c.labels = labels;
      c.label = label;
      c.outer = outer;
      c.outer_ip = outer_ip.copy();
      c.ip = ip.copy();
      c.sport = sport;
      c.dport = dport;
      c.udp_length = udp_length;
      c.udp_csum = udp_csum;
      c.payload = payload;
      return c;
    endfunction

    function bit [15:0] ethertype();
      return (labels != 0) ? 16'h8847 : 16'h0800;
    endfunction

    function byte_q_t udp_bytes();
      byte_q_t b;
      b = {
        sport[15:8],
        sport[7:0],
        dport[15:8],
        dport[7:0],
        udp_length[15:8],
        udp_length[7:0],
        udp_csum[15:8],
        udp_csum[7:0]
      };
      return b;
    endfunction

    // Compute the UDP checksum over pseudo-header, header and payload in full
    function bit [15:0] udp_checksum();
      byte_q_t b;
      bit [15:0] value;
      b = {
        ip.src[31:24],
        ip.src[23:16],
        ip.src[15:8],
        ip.src[7:0],
        ip.dst[31:24],
        ip.dst[23:16],
        ip.dst[15:8],
        ip.dst[7:0],
        8'h00,
        ip.proto,
        udp_length[15:8],
        udp_length[7:0],
        sport[15:8],
        sport[7:0],
        dport[15:8],
        dport[7:0],
        udp_length[15:8],
        udp_length[7:0],
        8'h00,
        8'h00
      };
      b = {b, payload};
      value = ~bytes_sum(b);
      return (value == 16'h0000) ? 16'hFFFF : value;
    endfunction

    function byte_q_t header();
      byte_q_t b;
      bit [15:0] type_field;
      b = {
        dst[47:40],
        dst[39:32],
        dst[31:24],
        dst[23:16],
        dst[15:8],
        dst[7:0],
        src[47:40],
        src[39:32],
        src[31:24],
        src[23:16],
        src[15:8],
        src[7:0]
      };
      if (vlan) b = {b, 8'h81, 8'h00, tci[15:8], tci[7:0]};
      type_field = ethertype();
      b = {b, type_field[15:8], type_field[7:0]};
      for (int i = 0; i < labels; i++)
      b = {b, label[i][31:24], label[i][23:16], label[i][15:8], label[i][7:0]};
      if (outer) b = {b, outer_ip.bytes()};
      b = {b, ip.bytes(), udp_bytes()};
      return b;
    endfunction

    // Fill the PHV as the parser would, MPLS labels aligned to the last container
    function phv_t to_phv();
      phv_t phv;
      phv = random_phv(0);
      set(phv, C_DST_HI, dst[47:16]);
      set(phv, C_DST_LO, dst[15:0]);
      set(phv, C_SRC_HI, src[47:16]);
      set(phv, C_SRC_LO, src[15:0]);
      if (vlan) set(phv, C_VLAN, {16'h8100, tci});
      set(phv, C_ETHERTYPE, ethertype());
      for (int i = 0; i < labels; i++) set(phv, C_MPLS + 5 - labels + i, label[i]);
      if (outer) begin
        set(phv, C_OIP_VER, 8'h45);
        set(phv, C_OIP_TOS, outer_ip.tos);
        set(phv, C_OIP_LEN, outer_ip.total_length);
        set(phv, C_OIP_ID, outer_ip.id);
        set(phv, C_OIP_FRAG, outer_ip.frag);
        set(phv, C_OIP_TTL, outer_ip.ttl);
        set(phv, C_OIP_PROTO, outer_ip.proto);
        set(phv, C_OIP_CSUM, outer_ip.csum);
        set(phv, C_OIP_SRC, outer_ip.src);
        set(phv, C_OIP_DST, outer_ip.dst);
      end
      set(phv, C_IP_VER, 8'h45);
      set(phv, C_IP_TOS, ip.tos);
      set(phv, C_IP_LEN, ip.total_length);
      set(phv, C_IP_ID, ip.id);
      set(phv, C_IP_FRAG, ip.frag);
      set(phv, C_IP_TTL, ip.ttl);
      set(phv, C_IP_PROTO, ip.proto);
      set(phv, C_IP_CSUM, ip.csum);
      set(phv, C_IP_SRC, ip.src);
      set(phv, C_IP_DST, ip.dst);
      set(phv, C_UDP_SPORT, sport);
      set(phv, C_UDP_DPORT, dport);
      set(phv, C_UDP_LEN, udp_length);
      set(phv, C_UDP_CSUM, udp_csum);
      set(phv, C_UDP_LEN_COPY, udp_length);
      return phv;
    endfunction

    static function void set(ref phv_t phv, input int unsigned c, input bit [31:0] value);
      phv.valid[c] = 1'b1;
      if (c < 32) phv.data.c8[c] = value[7:0];
      else if (c < 80) phv.data.c16[c-32] = value[15:0];
      else phv.data.c32[c-80] = value;
    endfunction
  endclass

  function automatic emit_ref_t listed(int unsigned c);  /*verilator no_inline_task*/
    emit_ref_t r;
    r.valid = 1'b1;
    r.container = container_t'(c);
    return r;
  endfunction

  // Emit listing of the protocol tests, in on_wire order
  task automatic protocol_program(int bank);
    emit_ref_t listing[EMIT_SLOTS];
    int unsigned n;
    int unsigned order[$];
    order = {
      C_DST_HI,
      C_DST_LO,
      C_SRC_HI,
      C_SRC_LO,
      C_VLAN,
      C_ETHERTYPE,
      C_MPLS,
      C_MPLS + 1,
      C_MPLS + 2,
      C_MPLS + 3,
      C_MPLS + 4,
      C_OIP_VER,
      C_OIP_TOS,
      C_OIP_LEN,
      C_OIP_ID,
      C_OIP_FRAG,
      C_OIP_TTL,
      C_OIP_PROTO,
      C_OIP_CSUM,
      C_OIP_SRC,
      C_OIP_DST,
      C_IP_VER,
      C_IP_TOS,
      C_IP_LEN,
      C_IP_ID,
      C_IP_FRAG,
      C_IP_TTL,
      C_IP_PROTO,
      C_IP_CSUM,
      C_IP_SRC,
      C_IP_DST,
      C_UDP_SPORT,
      C_UDP_DPORT,
      C_UDP_LEN,
      C_UDP_CSUM
    };
    for (int i = 0; i < EMIT_SLOTS; i++) listing[i] = '0;
    // Scatter the listed slots with unused slots between them
    n = 0;
    foreach (order[k]) begin
      if ($urandom_range(3) == 0) n++;
      listing[n] = listed(order[k]);
      n++;
    end
    for (int i = int'(n); i < EMIT_SLOTS; i++)
      listing[i] = '{valid: 1'b0, container: container_t'($urandom)};
    load_program(bank, listing);
  endtask

  function automatic csum_cfg_t unit_cfg(csum_mode_e mode, int unsigned field,
                                         int unsigned covered[$],
                                         int unsigned odd[$]);  /*verilator no_inline_task*/
    csum_cfg_t cfg;
    cfg = '0;
    cfg.mode = mode;
    cfg.field = container_t'(field);
    foreach (covered[k]) cfg.covered[covered[k]] = 1'b1;
    foreach (odd[k]) cfg.odd[odd[k]] = 1'b1;
    return cfg;
  endfunction

  // Checksum units: inner IPv4, UDP, outer IPv4 recomputed; bank 1 leaves the field uncovered
  task automatic protocol_checksums(int bank);
    int unsigned ip_cover[$];
    ip_cover = {
      C_IP_VER, C_IP_TOS, C_IP_LEN, C_IP_ID, C_IP_FRAG, C_IP_TTL, C_IP_PROTO, C_IP_SRC, C_IP_DST
    };
    if (bank == 0) ip_cover.push_back(C_IP_CSUM);
    write_csum(bank, 0, unit_cfg(CSUM_INCREMENTAL, C_IP_CSUM, ip_cover, {C_IP_TOS, C_IP_PROTO}));
    write_csum(bank, 1, unit_cfg(
               CSUM_UDP,
               C_UDP_CSUM,
               {
                 C_IP_SRC,
                 C_IP_DST,
                 C_IP_PROTO,
                 C_UDP_LEN_COPY,
                 C_UDP_SPORT,
                 C_UDP_DPORT,
                 C_UDP_LEN,
                 C_UDP_CSUM
               },
               {
                 C_IP_PROTO
               }
               ));
    write_csum(bank, 2, unit_cfg(
               CSUM_RECOMPUTE,
               C_OIP_CSUM,
               {
                 C_OIP_VER,
                 C_OIP_TOS,
                 C_OIP_LEN,
                 C_OIP_ID,
                 C_OIP_FRAG,
                 C_OIP_TTL,
                 C_OIP_PROTO,
                 C_OIP_SRC,
                 C_OIP_DST
               },
               {
                 C_OIP_TOS, C_OIP_PROTO
               }
               ));
    write_csum(bank, 3, '0);
  endtask

  task automatic protocol_config();
    for (int b = 0; b < 2; b++) begin
      protocol_program(b);
      protocol_checksums(b);
      set_growth(b, 64);
    end
    wait_cfg();
  endtask

  // Send a packet whose stages turn original into modified; checksums come from full recompute
  task automatic send_protocol(packet original, packet modified, bit epoch);
    meta_t meta;
    phv_t entry_phv;
    phv_t exit_phv;
    packet on_wire;
    byte_q_t expected;
    int unsigned parse_end;
    // The stages leave checksum fields alone and may write any value into a new outer header
    modified.ip.csum  = original.ip.csum;
    modified.udp_csum = original.udp_csum;
    if (modified.outer && !original.outer) modified.outer_ip.csum = 16'($urandom);
    entry_phv = original.to_phv();
    exit_phv  = modified.to_phv();
    on_wire   = modified.copy();
    on_wire.ip.fix_checksum();
    if (on_wire.outer) on_wire.outer_ip.fix_checksum();
    if (original.udp_csum != 16'h0000) on_wire.udp_csum = on_wire.udp_checksum();
    expected = on_wire.header();
    parse_end = original.header().size();
    meta = random_meta(epoch);
    meta.parse_end = 16'(parse_end);
    meta.pkt_len = 16'(parse_end + original.payload.size());
    send_packet(meta, entry_phv, exit_phv, 1'b1, expected);
  endtask

  function automatic packet new_original(bit udp_checksum = 1'b1);
    packet p;
    p = new();
    p.randomize_fields();
    p.ip.fix_checksum();
    if (udp_checksum) p.udp_csum = p.udp_checksum();
    return p;
  endfunction

  // Tests

  task automatic test_random_emit();
    begin_test("random_emit");
    for (int round = 0; round < 6; round++) begin
      random_config();
      random_traffic(500, 2, 1'b1);
      drain();
    end
    $display("[%0d]   %0d emitted, %0d overflowed so far", cycle, emitted_count, overflow_count);
    end_test();
  endtask

  task automatic test_header_limit();
    emit_ref_t listing[EMIT_SLOTS];
    meta_t meta;
    phv_t phv;
    int unsigned first;
    begin_test("header_320_321");
    // 80 slots of 32-bit containers and one 8-bit container
    for (int i = 0; i < EMIT_SLOTS; i++) listing[i] = '0;
    for (int i = 0; i < 80; i++) listing[i] = listed(80 + i % 32);
    listing[80] = listed(5);
    load_program(0, listing);
    for (int u = 0; u < NUM_CSUM_UNITS; u++) write_csum(0, u, '0);
    set_growth(0, 64);
    wait_cfg();
    first = expect_q.size();
    phv = random_phv(100);
    phv.valid[5] = 1'b0;
    // 320 bytes in five reserved rows
    meta = random_meta(0);
    meta.parse_end = 256;
    send_packet(meta, phv, phv);
    // 321 bytes
    phv.valid[5] = 1'b1;
    send_packet(meta, phv, phv);
    // 320 bytes in four reserved rows
    phv.valid[5]   = 1'b0;
    meta.parse_end = 192;
    send_packet(meta, phv, phv);
    // 256 bytes in four reserved rows
    for (int c = 16; c < 24; c++) phv.valid[80+c] = 1'b0;
    send_packet(meta, phv, phv);
    // 257 bytes in four reserved rows
    phv.valid[5] = 1'b1;
    send_packet(meta, phv, phv);
    // Nothing valid, and a failed parse
    phv.valid = '0;
    send_packet(meta, phv, phv);
    meta.flags.parse_fail = 1'b1;
    meta.parse_end = '0;
    send_packet(meta, phv, phv);
    // Check the reference itself against the cases above
    if (expect_q[first].deparsed.length != 320 || expect_q[first].credit != 0)
      fail("reference: 320-byte case");
    if (expect_q[first+1].deparsed.meta.reason != RSN_EMIT_OVERFLOW || expect_q[first+1].credit != 5)
      fail("reference: 321-byte case");
    if (expect_q[first+2].deparsed.meta.reason != RSN_EMIT_OVERFLOW || expect_q[first+2].credit != 4)
      fail("reference: reserve case");
    if (expect_q[first+3].deparsed.length != 256 || expect_q[first+3].credit != 0)
      fail("reference: 256-byte case");
    if (expect_q[first+4].deparsed.meta.reason != RSN_EMIT_OVERFLOW)
      fail("reference: 257-byte case");
    if (expect_q[first+5].deparsed.length != 0 || expect_q[first+5].credit != 4)
      fail("reference: empty case");
    if (expect_q[first+6].deparsed.reserved_rows != 0 || expect_q[first+6].credit != 0)
      fail("reference: failed parse");
    end_test();
  endtask

  task automatic test_vlan_mpls();
    packet original;
    packet modified;
    begin_test("vlan_mpls");
    protocol_config();
    for (int n = 0; n < 300; n++) begin
      original = new_original();
      modified = original.copy();
      case (n % 6)
        0: begin
          original.vlan = 1'b0;
          modified.vlan = 1'b1;
        end
        1: begin
          original.vlan = 1'b1;
          modified.vlan = 1'b0;
        end
        2: begin
          original.labels = 0;
          modified.labels = 5;
        end
        3: begin
          original.labels = 5;
          modified.labels = 0;
        end
        4: begin
          original.labels = 5;
          modified.labels = $urandom_range(4, 1);
          modified.ip.ttl = original.ip.ttl - 1;
        end
        default: begin
          modified.vlan   = 1'($urandom);
          modified.labels = $urandom_range(5);
        end
      endcase
      original.ip.fix_checksum();
      // A pop removes the outermost labels, a push puts new ones on top
      for (int i = 0; i < 5; i++) begin
        if (i >= int'(modified.labels) - int'(original.labels) && int'(modified.labels) > int'(original.labels)) begin
          modified.label[i] = original.label[i-(modified.labels-original.labels)];
        end else if (modified.labels <= original.labels && i < modified.labels) begin
          modified.label[i] = original.label[i+(original.labels-modified.labels)];
        end
      end
      send_protocol(original, modified, n[0]);
    end
    end_test();
  endtask

  task automatic test_ttl_ipv4();
    packet original;
    packet modified;
    begin_test("ttl_ipv4_checksum");
    protocol_config();
    for (int n = 0; n < 400; n++) begin
      original = new_original();
      if (n < 8) original.ip.ttl = 8'(n + 1);
      original.ip.fix_checksum();
      modified = original.copy();
      modified.ip.ttl = original.ip.ttl - 1;
      if (n % 3 == 0) modified.ip.tos = 8'($urandom);
      send_protocol(original, modified, n[0]);
    end
    end_test();
  endtask

  task automatic test_udp();
    packet original;
    packet modified;
    packet target;
    byte_q_t b;
    bit [15:0] partial;
    begin_test("udp_checksum");
    protocol_config();
    for (int n = 0; n < 400; n++) begin
      original = new_original(n % 5 != 1);
      modified = original.copy();
      if (n % 2 == 0) modified.ip.src = $urandom;
      if (n % 3 == 0) modified.ip.dst = $urandom;
      if (n % 4 == 0) modified.sport = 16'($urandom);
      if (n % 5 == 0) modified.dport = 16'($urandom);
      if (n % 7 == 0) begin
        modified.udp_length = 16'($urandom);
        modified.ip.total_length = 16'($urandom);
      end
      if (n % 5 == 3) begin
        // Choose the last payload word so that the new checksum computes to zero
        if (original.payload.size() % 2 == 1) original.payload.push_back(8'($urandom));
        original.udp_length = 16'(8 + original.payload.size());
        modified.udp_length = original.udp_length;
        modified.payload = original.payload;
        target = modified.copy();
        target.payload[target.payload.size()-1] = 8'h00;
        target.payload[target.payload.size()-2] = 8'h00;
        b = {
          target.ip.src[31:24],
          target.ip.src[23:16],
          target.ip.src[15:8],
          target.ip.src[7:0],
          target.ip.dst[31:24],
          target.ip.dst[23:16],
          target.ip.dst[15:8],
          target.ip.dst[7:0],
          8'h00,
          target.ip.proto,
          target.udp_length[15:8],
          target.udp_length[7:0],
          target.sport[15:8],
          target.sport[7:0],
          target.dport[15:8],
          target.dport[7:0],
          target.udp_length[15:8],
          target.udp_length[7:0]
        };
        b = {b, target.payload};
        partial = ~bytes_sum(b);
        original.payload[original.payload.size()-2] = partial[15:8];
        original.payload[original.payload.size()-1] = partial[7:0];
        modified.payload = original.payload;
        original.ip.fix_checksum();
        original.udp_csum = original.udp_checksum();
        if (modified.udp_checksum() != 16'hFFFF) fail("udp zero-result case not built");
      end
      original.ip.fix_checksum();
      if (n % 5 != 1) original.udp_csum = original.udp_checksum();
      send_protocol(original, modified, n[0]);
    end
    end_test();
  endtask

  task automatic test_recompute();
    packet original;
    packet modified;
    begin_test("recompute_outer_ipv4");
    protocol_config();
    for (int n = 0; n < 300; n++) begin
      original = new_original();
      modified = original.copy();
      modified.outer = 1'b1;
      modified.outer_ip.total_length = 16'(20 + 20 + 8 + original.payload.size());
      modified.ip.ttl = original.ip.ttl - 1;
      if (n % 4 == 0) begin
        // An outer header already present keeps its fields and gets a new source
        original.outer = 1'b1;
        original.outer_ip.fix_checksum();
        modified.outer_ip = original.outer_ip.copy();
        modified.outer_ip.src = $urandom;
      end
      original.ip.fix_checksum();
      send_protocol(original, modified, n[0]);
    end
    end_test();
  endtask

  task automatic test_banks();
    begin_test("banks_back_to_back");
    random_config();
    // Alternate the epoch on every cycle with no gaps
    random_traffic(600, 3, 1'b0);
    drain();
    // Rewrite bank 1 while bank 0 carries traffic, then switch
    random_program(1);
    for (int u = 0; u < NUM_CSUM_UNITS; u++) write_csum(1, u, random_csum());
    random_traffic(200, 0, 1'b0);
    wait_cfg();
    drain();
    random_traffic(200, 1, 1'b0);
    random_traffic(200, 3, 1'b0);
    end_test();
  endtask

  task automatic test_credits();
    meta_t meta;
    phv_t  phv;
    begin_test("credit_returns");
    random_config();
    // Sweep parse end and growth over the row boundaries
    for (int growth = 0; growth < 512; growth += 37) begin
      set_growth(0, growth);
      set_growth(1, 511 - growth);
      for (int end_offset = 0; end_offset <= 256; end_offset += 29) begin
        for (int e = 0; e < 2; e++) begin
          meta = random_meta(e[0]);
          meta.parse_end = 16'(end_offset);
          phv = random_phv($urandom_range(100, 10));
          send_packet(meta, phv, phv);
        end
      end
      drain();
    end
    end_test();
  endtask

  task automatic test_tokens();
    begin_test("read_tokens");
    random_config();
    for (int op = 0; op < 15; op++) send_token(1'b0, token_op_e'(op));
    for (int n = 0; n < 32; n++) send_token();
    random_traffic(300, 2, 1'b1);
    end_test();
  endtask

  task automatic test_reset();
    phv_t phv;
    meta_t meta;
    emit_ref_t listing[EMIT_SLOTS];
    begin_test("reset_mid_traffic");
    random_config();
    random_traffic(100, 2, 1'b0);
    wait_cycles(40);
    // Reset with slots in flight: nothing of them may leave
    do_reset();
    for (int i = 0; i < 20; i++) begin
      @(negedge clk_i);
      if (deparsed.valid || pipe_exit.valid || credit_return.valid || response.valid)
        fail("output after reset");
    end
    // Write and send in the first cycle after reset; the write lands too late for that packet
    rst_ni = 1'b0;
    wait_cycles(2);
    @(negedge clk_i);
    rst_ni = 1'b1;
    set_growth(0, 64);
    set_growth(1, 64);
    for (int i = 0; i < EMIT_SLOTS; i++) listing[i] = listed(i);
    phv  = random_phv(70);
    meta = random_meta(0);
    send_packet(meta, phv, phv);
    load_program(1, listing);
    wait_cfg();
    meta = random_meta(1);
    send_packet(meta, phv, phv);
    end_test();
  endtask

  task automatic test_latency();
    begin_test("latency");
    if (deparser_latency < 0 || presum_latency < 0) fail("latency never measured");
    if (latency_errors != 0) fail($sformatf("%0d slots with a different latency", latency_errors));
    $display("[%0d]   deparser latency %0d cycles, pre-sum latency %0d cycles", cycle,
             deparser_latency, presum_latency);
    end_test();
  endtask

  initial begin
    int unsigned seed;
    string selected;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("deparser testbench, seed %0d", seed);
    entry_slot = '0;
    cfg_write  = '0;
    bank_regs  = '0;
    for (int b = 0; b < 2; b++) bank_regs[b] = bank_regs_t'({$urandom, $urandom, $urandom});
    if (!$value$plusargs("test=%s", selected)) selected = "all";
    do_reset();
    if (selected == "all" || selected == "random_emit") test_random_emit();
    if (selected == "all" || selected == "header_320_321") test_header_limit();
    if (selected == "all" || selected == "vlan_mpls") test_vlan_mpls();
    if (selected == "all" || selected == "ttl_ipv4_checksum") test_ttl_ipv4();
    if (selected == "all" || selected == "udp_checksum") test_udp();
    if (selected == "all" || selected == "recompute_outer_ipv4") test_recompute();
    if (selected == "all" || selected == "banks_back_to_back") test_banks();
    if (selected == "all" || selected == "credit_returns") test_credits();
    if (selected == "all" || selected == "read_tokens") test_tokens();
    if (selected == "all" || selected == "reset_mid_traffic") test_reset();
    test_latency();
    $display("%0d packets and %0d responses checked", checked_packets, checked_responses);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "deparser tests failed");
    $finish;
  end

endmodule
