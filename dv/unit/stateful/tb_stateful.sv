// Stateful memory testbench

module tb_stateful;
  import dtx_pkg::*;
  import stateful_model_pkg::*;

  localparam stage_t STAGE = 4'd3;
  localparam int unsigned INIT_LIMIT = 8192;

  typedef enum int {
    KIND_EMPTY,
    KIND_PACKET,
    KIND_TOKEN
  } kind_e;

  typedef struct {
    kind_e       kind;
    int unsigned index;
    sf_op_e      op;
    bit [63:0]   operand;
    bit [15:0]   length;
    bit [31:0]   now;
    token_op_e   token_op;
    stage_t      token_stage;
    bit [255:0]  token_data;
    bit [63:0]   expect_result;
    bit          expect_read;
    bit [255:0]  expect_data;
  } slot_t;

  // Clock and device
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.5625 clk = !clk;

  logic                      req_valid;
  logic   [            11:0] req_index;
  sf_op_e                    op;
  logic   [            63:0] operand;
  logic   [            15:0] pkt_len;
  logic   [            31:0] timestamp;
  logic   [            63:0] result;
  logic                      token_valid;
  token_t                    token;
  logic                      read_valid;
  logic   [TOKEN_DATA_W-1:0] read_data;
  logic                      init_done;

  dtx_stateful u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .stage_i      (STAGE),
      .req_valid_i  (req_valid),
      .req_index_i  (req_index),
      .op_i         (op),
      .operand_i    (operand),
      .pkt_len_i    (pkt_len),
      .timestamp_i  (timestamp),
      .result_o     (result),
      .token_valid_i(token_valid),
      .token_i      (token),
      .read_valid_o (read_valid),
      .read_data_o  (read_data),
      .init_done_o  (init_done)
  );

  // Shadow-model wrapper of the formal proof, at its reduced size
  logic           shadow_rst_n = 1'b0;
  logic           shadow_packet;
  logic           shadow_token;
  logic   [ 11:0] shadow_index;
  logic   [  2:0] shadow_token_kind;
  logic   [255:0] shadow_token_data;
  sf_op_e         shadow_op;
  logic   [ 63:0] shadow_operand;
  logic   [ 15:0] shadow_length;
  logic           shadow_mismatch;

  dtx_stateful_formal u_shadow (
      .clk_i       (clk),
      .rst_ni      (shadow_rst_n),
      .packet_i    (shadow_packet),
      .token_i     (shadow_token),
      .index_i     (shadow_index),
      .token_kind_i(shadow_token_kind),
      .token_data_i(shadow_token_data),
      .op_i        (shadow_op),
      .operand_i   (shadow_operand),
      .pkt_len_i   (shadow_length),
      .mismatch_o  (shadow_mismatch)
  );

  // Test state
  stateful_model        model;
  slot_t                prev1;
  slot_t                prev2;
  slot_t                prev3;
  bit            [31:0] time_base;
  int unsigned          cycle;
  int                   errors;
  int                   checks;
  int                   tests_passed;
  int                   tests_failed;

  function automatic slot_t empty_slot();
    slot_t s;
    s.kind = KIND_EMPTY;
    s.index = 0;
    s.op = SF_NOP;
    s.operand = '0;
    s.length = '0;
    s.now = '0;
    s.token_op = TOK_NOP;
    s.token_stage = '0;
    s.token_data = '0;
    s.expect_result = '0;
    s.expect_read = 1'b0;
    s.expect_data = '0;
    return s;
  endfunction

  function automatic slot_t packet_slot(int unsigned index, sf_op_e op_code, bit [63:0] value,
                                        bit [15:0] length);
    slot_t s;
    s = empty_slot();
    s.kind = KIND_PACKET;
    s.index = index;
    s.op = op_code;
    s.operand = value;
    s.length = length;
    return s;
  endfunction

  function automatic slot_t token_slot(token_op_e op_code, int unsigned addr, bit [255:0] data);
    slot_t s;
    s = empty_slot();
    s.kind = KIND_TOKEN;
    s.index = addr;
    s.token_op = op_code;
    s.token_stage = STAGE;
    s.token_data = data;
    return s;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("  error at cycle %0d: %s", cycle, what);
  endfunction

  // Check the slot at position 9
  function automatic void check(slot_t s);
    checks++;
    if (s.expect_read) begin
      if (read_valid !== 1'b1) fail("read_valid_o low for a read token");
      else if (read_data !== s.expect_data) begin
        fail($sformatf(
             "read %s addr %0d: got %h expected %h",
             s.token_op.name(),
             s.index,
             read_data,
             s.expect_data
             ));
      end
    end else if (read_valid !== 1'b0) begin
      fail("read_valid_o high without a read token");
    end
    if (s.kind == KIND_PACKET && result !== s.expect_result) begin
      fail($sformatf(
           "%s index %0d: got %h expected %h", s.op.name(), s.index, result, s.expect_result));
    end
  endfunction

  // Queue one slot, executing it in the model in issue order
  slot_t pending[$];

  function automatic void step(slot_t s);
    bit [255:0] data;
    s.now = time_base + cycle + pending.size() + 1;
    if (s.kind == KIND_PACKET) begin
      s.expect_result = model.packet(s.index, s.op, s.operand, s.length, s.now);
    end else if (s.kind == KIND_TOKEN && s.token_stage == STAGE) begin
      s.expect_read = model.token(s.token_op, 24'(s.index), s.token_data, data);
      s.expect_data = data;
    end
    pending.push_back(s);
  endfunction

  function automatic void idle(int unsigned cycles);
    repeat (cycles) step(empty_slot());
  endfunction

  // Drain the pipeline so every issued slot is checked
  function automatic void drain();
    idle(4);
  endfunction

  // Drive the queued slots, one per cycle at position 6, with the operation two cycles later
  task automatic flush();
    slot_t s;
    while (pending.size() != 0) begin
      s = pending.pop_front();
      check(prev3);
      prev3 = prev2;
      prev2 = prev1;
      prev1 = s;

      req_valid = (s.kind == KIND_PACKET);
      req_index = 12'(s.index);
      token_valid = (s.kind == KIND_TOKEN);
      token = '0;
      token.stage = s.token_stage;
      token.op = s.token_op;
      token.tag = 8'(cycle);
      token.addr = 24'(s.index);
      token.data = s.token_data;
      if (s.kind != KIND_TOKEN) begin
        token.data = {
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        };
      end
      op = prev3.kind == KIND_PACKET ? prev3.op : sf_op_e'($urandom_range(0, 9));
      operand = prev3.kind == KIND_PACKET ? prev3.operand : {$urandom, $urandom};
      pkt_len = s.kind == KIND_PACKET ? s.length : 16'($urandom);
      timestamp = time_base + cycle + 1;

      @(negedge clk);
      cycle++;
    end
  endtask

  // Reset, with the edge at an arbitrary point of the cycle
  task automatic reset_device();
    int unsigned waited;
    #($urandom_range(1, 30) * 0.1);
    rst_n = 1'b0;
    req_valid = 1'b0;
    token_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    prev1 = empty_slot();
    prev2 = empty_slot();
    prev3 = empty_slot();
    model.clear();
    waited = 0;
    while (!init_done) begin
      if (waited > INIT_LIMIT) begin
        fail("init_done_o not set within 8,192 cycles");
        break;
      end
      @(negedge clk);
      cycle++;
      waited++;
    end
    $display("  init done after %0d cycles", waited);
  endtask

  function automatic sf_op_e random_op();
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (pick < 8) return SF_REG_READ;
    if (pick < 18) return SF_REG_WRITE;
    if (pick < 34) return SF_REG_ADD;
    if (pick < 42) return SF_REG_MIN;
    if (pick < 50) return SF_REG_MAX;
    if (pick < 58) return SF_REG_CWRITE;
    if (pick < 74) return SF_COUNT;
    if (pick < 86) return SF_METER;
    if (pick < 98) return SF_METER_AWARE;
    return SF_NOP;
  endfunction

  function automatic bit [63:0] random_operand(sf_op_e op_code);
    if (op_code == SF_REG_ADD && $urandom_range(0, 3) == 0) return -64'($urandom_range(1, 9));
    if ($urandom_range(0, 3) == 0) return 64'($urandom_range(0, 3));
    return {$urandom, $urandom};
  endfunction

  function automatic slot_t random_packet(int unsigned index);
    sf_op_e op_code;
    op_code = random_op();
    return packet_slot(index, op_code, random_operand(op_code), 16'($urandom_range(0, 1518)));
  endfunction

  function automatic meter_t random_meter();
    meter_t m;
    m.cir  = 24'($urandom_range(0, 24'h3f_ffff));
    m.pir  = m.cir + 24'($urandom_range(0, 24'h1f_ffff));
    m.cbs  = 24'($urandom_range(0, 4000));
    m.pbs  = m.cbs + 24'($urandom_range(0, 4000));
    m.tc   = 40'(m.cbs) << FRAC_W;
    m.tp   = 40'(m.pbs) << FRAC_W;
    m.last = time_base + cycle + pending.size();
    return m;
  endfunction

  // Random token: a write, a read, or one the unit must ignore
  function automatic slot_t random_token(int unsigned index);
    slot_t               s;
    bit          [255:0] data;
    int unsigned         pick;
    data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    pick = $urandom_range(0, 13);
    case (pick)
      0, 1: s = token_slot(TOK_REG_WRITE, index, data);
      2, 3: s = token_slot(TOK_REG_READ, index, data);
      4, 5: s = token_slot(TOK_COUNTER_WRITE, index, data);
      6, 7: s = token_slot(TOK_COUNTER_READ, index, data);
      8, 9: s = token_slot(TOK_METER_WRITE, index, meter_pack(random_meter()));
      10, 11: s = token_slot(TOK_METER_READ, index, data);
      12: s = token_slot(TOK_EXACT_READ, index, data);
      default: begin
        s = token_slot(TOK_REG_WRITE, index, data);
        s.token_stage = STAGE + 1'b1;
      end
    endcase
    return s;
  endfunction

  // Give every meter of a range a random configuration
  function automatic void configure_meters(int unsigned first, int unsigned count);
    for (int unsigned i = first; i < first + count; i++) begin
      step(token_slot(TOK_METER_WRITE, i, meter_pack(random_meter())));
    end
  endfunction

  function automatic void expect_equal(bit [63:0] got, bit [63:0] want, string what);
    checks++;
    if (got !== want) fail($sformatf("model %s: got %0d expected %0d", what, got, want));
  endfunction

  // Tests
  function automatic void test_init_clear();
    for (int unsigned i = 0; i < REG_ENTRIES; i++) begin
      step(token_slot(TOK_REG_READ, i, '0));
      step(token_slot(TOK_COUNTER_READ, i, '0));
    end
    for (int unsigned i = 0; i < METER_ENTRIES; i++) begin
      step(token_slot(TOK_METER_READ, i, '0));
    end
    drain();
  endfunction

  function automatic void test_every_op();
    slot_t s;
    // Registers, with hand-computed results checked against the model
    step(packet_slot(10, SF_REG_READ, 0, 64));
    step(packet_slot(10, SF_REG_CWRITE, 64'd77, 64));
    step(packet_slot(10, SF_REG_CWRITE, 64'd99, 64));
    step(packet_slot(10, SF_REG_ADD, 64'd3, 64));
    step(packet_slot(10, SF_REG_MIN, 64'd50, 64));
    step(packet_slot(10, SF_REG_MIN, 64'd90, 64));
    step(packet_slot(10, SF_REG_MAX, 64'hffff_ffff_ffff_fff0, 64));
    step(packet_slot(10, SF_REG_MAX, 64'd1, 64));
    step(packet_slot(10, SF_REG_WRITE, 64'd5, 64));
    step(packet_slot(10, SF_REG_ADD, -64'd6, 64));
    step(packet_slot(10, SF_REG_READ, 0, 64));
    drain();
    expect_equal(model.regs[10], 64'hffff_ffff_ffff_ffff, "register after add");
    // Counters
    step(packet_slot(11, SF_COUNT, 0, 100));
    step(packet_slot(11, SF_COUNT, 0, 1518));
    step(packet_slot(11, SF_COUNT, 0, 0));
    drain();
    expect_equal(model.packets[11], 3, "packet count");
    expect_equal(model.bytes[11], 1618, "byte count");
    step(token_slot(TOK_COUNTER_READ, 11, '0));
    // Meters, one of each kind, spaced out
    step(token_slot(TOK_METER_WRITE, 12, meter_pack(random_meter())));
    idle(5);
    step(packet_slot(12, SF_METER, 0, 500));
    idle(5);
    step(packet_slot(12, SF_METER_AWARE, 1, 100));
    idle(5);
    step(packet_slot(12, SF_METER_AWARE, 2, 100));
    idle(5);
    step(packet_slot(12, SF_METER_AWARE, 3, 100));
    idle(5);
    step(packet_slot(12, SF_NOP, 0, 100));
    step(token_slot(TOK_METER_READ, 12, '0));
    step(token_slot(TOK_REG_READ, 10, '0));
    drain();
    // Every op on spread indices
    for (int i = 0; i < 400; i++) begin
      s = random_packet($urandom_range(0, 4095));
      step(s);
      if ($urandom_range(0, 1) == 0) idle($urandom_range(1, 3));
    end
    drain();
  endfunction

  function automatic void test_same_index_consecutive();
    configure_meters(20, 1);
    for (int i = 0; i < 2000; i++) begin
      step(random_packet(20));
      if (i % 200 == 199) step(token_slot(TOK_METER_WRITE, 20, meter_pack(random_meter())));
    end
    drain();
  endfunction

  function automatic void test_spacing();
    configure_meters(30, 1);
    for (int spacing = 1; spacing <= 4; spacing++) begin
      for (int i = 0; i < 500; i++) begin
        step(random_packet(30));
        for (int j = 1; j < spacing; j++) begin
          if ($urandom_range(0, 1) == 0) step(random_packet($urandom_range(31, 33)));
          else step(empty_slot());
        end
      end
    end
    drain();
  endfunction

  function automatic void test_random_mix();
    configure_meters(40, 4);
    for (int i = 0; i < 20000; i++) begin
      int unsigned pick;
      int unsigned index;
      pick  = $urandom_range(0, 99);
      index = 40 + $urandom_range(0, 3);
      if (pick < 70) step(random_packet(index));
      else if (pick < 85) step(random_token(index));
      else step(empty_slot());
    end
    drain();
  endfunction

  function automatic void test_token_between();
    bit [255:0] data;
    for (int i = 0; i < 300; i++) begin
      int unsigned index;
      index = 50 + $urandom_range(0, 1);
      data  = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      step(random_packet(index));
      case ($urandom_range(
          0, 2
      ))
        0: step(token_slot(TOK_REG_WRITE, index, data));
        1: step(token_slot(TOK_COUNTER_WRITE, index, data));
        default: step(token_slot(TOK_METER_WRITE, index, meter_pack(random_meter())));
      endcase
      step(random_packet(index));
      step(random_packet(index));
      if ($urandom_range(0, 1) == 0) idle($urandom_range(1, 3));
    end
    drain();
  endfunction

  function automatic void test_reads_during_updates();
    configure_meters(60, 2);
    for (int i = 0; i < 5000; i++) begin
      int unsigned index;
      index = 60 + $urandom_range(0, 1);
      if ($urandom_range(0, 2) == 0) begin
        case ($urandom_range(
            0, 2
        ))
          0: step(token_slot(TOK_REG_READ, index, '0));
          1: step(token_slot(TOK_COUNTER_READ, index, '0));
          default: step(token_slot(TOK_METER_READ, index, '0));
        endcase
      end else begin
        step(random_packet(index));
      end
    end
    drain();
  endfunction

  function automatic void test_counter_wrap();
    bit [63:0] packets;
    bit [63:0] bytes;
    for (int k = 0; k < 4; k++) begin
      packets = 64'hffff_ffff_ffff_fffe - 64'(k);
      bytes   = 64'hffff_ffff_ffff_fc00 + 64'(k * 7);
      step(token_slot(TOK_COUNTER_WRITE, 70 + k, 256'({packets, bytes})));
      for (int i = 0; i < 8; i++) begin
        step(packet_slot(70 + k, SF_COUNT, 0, 16'($urandom_range(64, 1518))));
        if (k > 1) idle(k - 1);
      end
      step(token_slot(TOK_COUNTER_READ, 70 + k, '0));
    end
    drain();
    expect_equal(model.packets[70], 64'd6, "wrapped packet count");
  endfunction

  // Boundaries with hand-computed colors; the levels are written with the
  // packet time so that the refill is known exactly
  function automatic void meter_case(
      int unsigned index, bit [23:0] cir, bit [23:0] pir, bit [39:0] tc, bit [39:0] tp,
      int unsigned elapsed, bit [15:0] length, sf_op_e op_code, bit [1:0] color_in, bit [1:0] want);
    meter_t m;
    m.cir  = cir;
    m.pir  = pir;
    m.cbs  = 24'd100000;
    m.pbs  = 24'd200000;
    m.tc   = tc;
    m.tp   = tp;
    // The packet goes one cycle after the token
    m.last = time_base + cycle + pending.size() + 2 - elapsed;
    step(token_slot(TOK_METER_WRITE, index, meter_pack(m)));
    step(packet_slot(index, op_code, 64'(color_in), length));
    expect_equal(64'(pending[$].expect_result), 64'(want), $sformatf("meter case %0d", index));
    idle(2);
  endfunction

  function automatic void test_meter_boundaries();
    localparam bit [39:0] B100 = 40'd100 << FRAC_W;
    // Peak bucket exactly enough, committed exactly enough
    meter_case(100, 0, 0, B100, B100, 0, 100, SF_METER, 0, 2'd0);
    meter_case(101, 0, 0, B100 - 1, B100, 0, 100, SF_METER, 0, 2'd1);
    meter_case(102, 0, 0, B100, B100 - 1, 0, 100, SF_METER, 0, 2'd2);
    // Refill makes up the difference exactly, or one unit short
    meter_case(103, 24'h01_0000, 24'h01_0000, 0, 0, 100, 100, SF_METER, 0, 2'd0);
    meter_case(104, 24'h00_ffff, 24'h01_0000, 0, 0, 100, 100, SF_METER, 0, 2'd1);
    meter_case(105, 24'h01_0000, 24'h00_ffff, 0, 0, 100, 100, SF_METER, 0, 2'd2);
    // Fractional rate over a long interval
    meter_case(106, 24'h00_0001, 24'h00_0001, 0, 0, 6553600, 100, SF_METER, 0, 2'd0);
    meter_case(107, 24'h00_0001, 24'h00_0001, 0, 0, 6553599, 100, SF_METER, 0, 2'd2);
    // Color-aware input colors
    meter_case(108, 0, 0, B100, B100, 0, 100, SF_METER_AWARE, 0, 2'd0);
    meter_case(109, 0, 0, B100, B100, 0, 100, SF_METER_AWARE, 1, 2'd1);
    meter_case(110, 0, 0, B100, B100, 0, 100, SF_METER_AWARE, 2, 2'd2);
    meter_case(111, 0, 0, B100 - 1, B100, 0, 100, SF_METER_AWARE, 0, 2'd1);
    meter_case(112, 0, 0, B100, B100 - 1, 0, 100, SF_METER_AWARE, 1, 2'd2);
    // Bursts cap the refill
    meter_case(113, 24'hff_ffff, 24'hff_ffff, 0, 0, 32'hffff_fff0, 16'hffff, SF_METER, 0, 2'd0);
    meter_case(114, 24'hff_ffff, 24'hff_ffff, 40'hff_ffff_ffff, 40'hff_ffff_ffff, 0, 100, SF_METER,
               0, 2'd0);
    drain();
    step(token_slot(TOK_METER_READ, 113, '0));
    step(token_slot(TOK_METER_READ, 114, '0));
    drain();
  endfunction

  function automatic void test_meter_rates();
    meter_t        m;
    int            seen [3];
    bit     [23:0] rates[5] = '{24'h00_0010, 24'h00_8000, 24'h01_0000, 24'h08_0000, 24'h4e_0000};
    seen = model.colors_seen;
    foreach (rates[r]) begin
      m.cir  = rates[r];
      m.pir  = rates[r] * 2;
      m.cbs  = 24'd3000;
      m.pbs  = 24'd6000;
      m.tc   = 40'(m.cbs) << FRAC_W;
      m.tp   = 40'(m.pbs) << FRAC_W;
      m.last = time_base + cycle + pending.size();
      step(token_slot(TOK_METER_WRITE, 200 + r, meter_pack(m)));
      // Forwarded updates one and two cycles apart, then spread out
      for (int i = 0; i < 600; i++) begin
        int unsigned gap;
        gap = (i < 200) ? 0 : (i < 400) ? 1 : $urandom_range(0, 6);
        step(packet_slot(
             200 + r,
             (i % 3 == 0) ? SF_METER_AWARE : SF_METER,
             64'($urandom_range(
                 0, 3
             )),
             16'($urandom_range(
                 64, 1518))
             ));
        idle(gap);
      end
      step(token_slot(TOK_METER_READ, 200 + r, '0));
    end
    drain();
    for (int c = 0; c < 3; c++) begin
      checks++;
      if (model.colors_seen[c] == seen[c]) fail($sformatf("color %0d never produced", c));
    end
  endfunction

  function automatic void test_time_wrap();
    time_base = 32'hffff_ffff - cycle - pending.size() - 500;
    configure_meters(300, 2);
    for (int i = 0; i < 2000; i++) begin
      step(random_packet(300 + $urandom_range(0, 1)));
      if ($urandom_range(0, 3) == 0) idle(1);
    end
    drain();
  endfunction

  task automatic test_reset_mid_traffic();
    for (int round = 0; round < 3; round++) begin
      configure_meters(400, 4);
      for (int i = 0; i < 300 + $urandom_range(0, 50); i++) begin
        if ($urandom_range(0, 4) == 0) step(random_token(400 + $urandom_range(0, 3)));
        else step(random_packet(400 + $urandom_range(0, 3)));
      end
      flush();
      reset_device();
      // Access in the first cycle after init, then check that state cleared
      step(packet_slot(400, SF_REG_ADD, 64'd1, 64));
      step(packet_slot(401, SF_COUNT, 0, 64));
      step(packet_slot(402, SF_METER, 0, 64));
      for (int unsigned i = 400; i < 404; i++) begin
        step(token_slot(TOK_REG_READ, i, '0));
        step(token_slot(TOK_COUNTER_READ, i, '0));
        step(token_slot(TOK_METER_READ, i, '0));
      end
      drain();
      flush();
    end
  endtask

  task automatic test_shadow_wrapper();
    int mismatches;
    mismatches   = 0;
    shadow_rst_n = 1'b0;
    repeat (2) @(negedge clk);
    shadow_rst_n = 1'b1;
    for (int i = 0; i < 20000; i++) begin
      shadow_packet = ($urandom_range(0, 2) != 0);
      shadow_token = ($urandom_range(0, 4) == 0);
      shadow_index = 12'($urandom_range(0, 3));
      shadow_token_kind = 3'($urandom);
      shadow_token_data = {
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      };
      if (shadow_token_kind == 3'd4) begin
        shadow_token_data[23:0]   = 24'($urandom_range(0, 24'h0f_ffff));
        shadow_token_data[71:48]  = 24'($urandom_range(0, 3000));
        shadow_token_data[95:72]  = 24'($urandom_range(0, 6000));
        shadow_token_data[135:96] = 40'($urandom_range(0, 3000)) << FRAC_W;
      end
      shadow_op = sf_op_e'($urandom_range(0, 11));
      shadow_operand = {$urandom, $urandom};
      shadow_length = 16'($urandom_range(0, 1518));
      if (i % 5000 == 4999) begin
        #0.3 shadow_rst_n = 1'b0;
        @(negedge clk);
        shadow_rst_n = 1'b1;
      end
      @(posedge clk);
      #0.1;
      checks++;
      if (shadow_mismatch && shadow_rst_n) begin
        mismatches++;
      end
      @(negedge clk);
    end
    if (mismatches != 0) fail($sformatf("%0d shadow mismatches", mismatches));
  endtask

  task automatic run_test(string name, int index);
    int errors_before;
    errors_before = errors;
    checks = 0;
    $display("test %0d %s: running", index, name);
    case (name)
      "init_clear": test_init_clear();
      "every_op": test_every_op();
      "same_index_consecutive": test_same_index_consecutive();
      "spacing": test_spacing();
      "random_mix": test_random_mix();
      "token_between": test_token_between();
      "reads_during_updates": test_reads_during_updates();
      "counter_wrap": test_counter_wrap();
      "meter_boundaries": test_meter_boundaries();
      "meter_rates": test_meter_rates();
      "time_wrap": test_time_wrap();
      "reset_mid_traffic": test_reset_mid_traffic();
      "shadow_wrapper": test_shadow_wrapper();
      default: fail($sformatf("unknown test %s", name));
    endcase
    flush();
    if (errors == errors_before) begin
      tests_passed++;
      $display("test %0d %s: passed (%0d checks)", index, name, checks);
    end else begin
      tests_failed++;
      $display("test %0d %s: FAILED (%0d errors in %0d checks)", index, name,
               errors - errors_before, checks);
    end
  endtask

  initial begin
    string names[$];
    string only;
    names = '{
        "init_clear",
        "every_op",
        "same_index_consecutive",
        "spacing",
        "random_mix",
        "token_between",
        "reads_during_updates",
        "counter_wrap",
        "meter_boundaries",
        "meter_rates",
        "time_wrap",
        "reset_mid_traffic",
        "shadow_wrapper"
    };
    model = new();
    prev1 = empty_slot();
    prev2 = empty_slot();
    prev3 = empty_slot();
    req_valid = 1'b0;
    token_valid = 1'b0;
    token = '0;
    shadow_packet = 1'b0;
    shadow_token = 1'b0;
    shadow_index = '0;
    shadow_token_kind = '0;
    shadow_token_data = '0;
    shadow_op = SF_NOP;
    shadow_operand = '0;
    shadow_length = '0;
    time_base = $urandom;
    cycle = 0;

    @(negedge clk);
    reset_device();

    if ($value$plusargs("test=%s", only)) names = '{only};
    foreach (names[i]) run_test(names[i], i);

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "tb_stateful failed");
    $finish;
  end

endmodule
