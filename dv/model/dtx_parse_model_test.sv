// Parser model self-test

module dtx_parse_model_test;

  import dtx_pkg::*;
  import dtx_model_pkg::*;

  localparam parse_state_t StateEthernet = 8'd1;
  localparam parse_state_t StateIpv4 = 8'd2;
  localparam parse_state_t StateUdp = 8'd4;
  localparam parse_state_t StateStride = 8'd5;
  localparam parse_state_t StateStep = 8'd6;

  dtx_parse_model model;
  int passed;
  int failed;
  int next_index;

  // Record one check
  function automatic void check(string name, logic [63:0] actual, logic [63:0] expected);
    if (actual === expected) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: got 0x%0h, expected 0x%0h", name, actual, expected);
    end
  endfunction

  function automatic container_t half_container(int unsigned index);
    return container_t'(C16_BASE + index);
  endfunction

  function automatic container_t word_container(int unsigned index);
    return container_t'(C32_BASE + index);
  endfunction

  function automatic match_field_t field_at(logic [WINDOW_OFFSET_W-1:0] offset);
    match_field_t field;
    field.enable = 1'b1;
    field.offset = offset;
    return field;
  endfunction

  function automatic extract_op_t extract_to(container_t container,
                                             logic [EXTRACT_OFFSET_W-1:0] offset);
    extract_op_t op;
    op.enable = 1'b1;
    op.container = container;
    op.offset = offset;
    return op;
  endfunction

  // Add an entry matching the state and field 0
  function automatic void add_entry(parse_state_t state, logic [15:0] value, logic [15:0] care,
                                    parse_action_t entry);
    parse_tcam_entry_t tcam;
    tcam = '0;
    tcam.valid = 1'b1;
    tcam.value.state = state;
    tcam.care.state = '1;
    tcam.value.fields[0] = value & care;
    tcam.care.fields[0] = care;
    model.write_tcam(1'b0, next_index, tcam);
    model.write_action(1'b0, next_index, entry);
    next_index++;
  endfunction

  // Load a small Ethernet, IPv4 and UDP program into bank 0
  function automatic void load_program();
    parse_start_t  start;
    parse_action_t entry;

    start = '0;
    start.state = StateEthernet;
    start.match[0] = field_at(12);
    model.set_start(1'b0, start);

    // Ethernet to IPv4
    entry = '0;
    entry.end_code = PARSE_CONTINUE;
    entry.next_state = StateIpv4;
    entry.length.add = 9'd14;
    entry.min_length = 9'd14;
    entry.next_match[0] = field_at(9);
    entry.extract[0] = extract_to(word_container(0), 0);
    entry.extract[1] = extract_to(half_container(0), 4);
    entry.extract[2] = extract_to(word_container(1), 6);
    entry.extract[3] = extract_to(half_container(1), 10);
    entry.extract[4] = extract_to(half_container(2), 12);
    add_entry(StateEthernet, 16'h0800, 16'hFFFF, entry);

    // Ethernet to a 40-byte stride loop
    entry = '0;
    entry.end_code = PARSE_CONTINUE;
    entry.next_state = StateStride;
    entry.length.add = 9'd14;
    add_entry(StateEthernet, 16'h9000, 16'hFFFF, entry);
    entry = '0;
    entry.end_code = PARSE_CONTINUE;
    entry.next_state = StateStride;
    entry.length.add = 9'd40;
    add_entry(StateStride, 16'h0000, 16'h0000, entry);

    // Ethernet to a one-byte step loop
    entry = '0;
    entry.end_code = PARSE_CONTINUE;
    entry.next_state = StateStep;
    entry.length.add = 9'd14;
    add_entry(StateEthernet, 16'h9001, 16'hFFFF, entry);
    entry = '0;
    entry.end_code = PARSE_CONTINUE;
    entry.next_state = StateStep;
    entry.length.add = 9'd1;
    add_entry(StateStep, 16'h0000, 16'h0000, entry);

    // Ethernet accepting a header that ends at byte 256 or 257
    entry = '0;
    entry.end_code = PARSE_ACCEPT;
    entry.length.add = 9'd256;
    add_entry(StateEthernet, 16'h9002, 16'hFFFF, entry);
    entry.length.add = 9'd257;
    add_entry(StateEthernet, 16'h9003, 16'hFFFF, entry);

    // IPv4 with options to UDP, other protocols accepted
    entry = '0;
    entry.end_code = PARSE_CONTINUE;
    entry.next_state = StateUdp;
    entry.length.from_field = 1'b1;
    entry.length.field_offset = 5'd0;
    entry.length.field_mask = 16'h0F00;
    entry.length.field_shift = 4'd8;
    entry.length.scale_shift = 3'd2;
    entry.min_length = 9'd20;
    entry.next_match[0] = field_at(2);
    entry.extract[0] = extract_to(word_container(2), 0);
    entry.extract[1] = extract_to(word_container(3), 4);
    entry.extract[2] = extract_to(half_container(3), 8);
    entry.extract[3] = extract_to(half_container(4), 10);
    entry.extract[4] = extract_to(word_container(4), 12);
    entry.extract[5] = extract_to(word_container(5), 16);
    entry.extract[6] = extract_to(word_container(6), 20);
    entry.extract[7] = extract_to(word_container(7), 24);
    add_entry(StateIpv4, 16'h1100, 16'hFF00, entry);
    entry.end_code = PARSE_ACCEPT;
    add_entry(StateIpv4, 16'h0000, 16'h0000, entry);

    // UDP rejecting VXLAN, accepting the rest
    entry = '0;
    entry.end_code = PARSE_REJECT;
    entry.reject_reason = RSN_REJECT_FIRST + 1;
    entry.length.add = 9'd8;
    add_entry(StateUdp, 16'd4789, 16'hFFFF, entry);
    entry = '0;
    entry.end_code = PARSE_ACCEPT;
    entry.length.add = 9'd8;
    entry.min_length = 9'd8;
    entry.extract[0] = extract_to(half_container(5), 0);
    entry.extract[1] = extract_to(half_container(6), 2);
    entry.extract[2] = extract_to(8, 7);
    add_entry(StateUdp, 16'h0000, 16'h0000, entry);
  endfunction

  // Build a frame with the given ethertype and an IPv4 and UDP header
  function automatic void build_frame(ref byte unsigned frame[$], input int length,
                                      input logic [15:0] ethertype, input int ihl,
                                      input logic [15:0] dport);
    frame.delete();
    for (int i = 0; i < length; i++) frame.push_back(8'(i * 7 + 3));
    frame[12] = ethertype[15:8];
    frame[13] = ethertype[7:0];
    frame[14] = 8'(8'h40 | ihl);
    frame[23] = 8'h11;
    frame[14+ihl*4+2] = dport[15:8];
    frame[14+ihl*4+3] = dport[7:0];
  endfunction

  initial begin
    byte unsigned  frame  [$];
    // The sequence field is not part of a parse
    /* verilator lint_off UNUSEDSIGNAL */
    parse_result_t result;
    /* verilator lint_on UNUSEDSIGNAL */

    model = new();
    next_index = 0;
    passed = 0;
    failed = 0;
    load_program();

    // Accept Ethernet, IPv4 and UDP
    $display("parse model: accept");
    build_frame(frame, 64, 16'h0800, 5, 16'd53);
    result = model.parse(1'b0, frame);
    check("accept.fail", 64'(result.fail), 0);
    check("accept.parse_end", 64'(result.parse_end), 42);
    check("accept.transitions", 64'(result.transitions), 3);
    check("accept.dmac", 64'(result.phv.data.c32[0]), 64'h030A1118);
    check("accept.type", 64'(result.phv.data.c16[2]), 64'h0800);
    check("accept.ver", 64'(result.phv.data.c32[2][31:24]), 64'h45);
    check("accept.dport", 64'(result.phv.data.c16[6]), 64'd53);
    check("accept.c8", 64'(result.phv.data.c8[8]), 64'(8'(41 * 7 + 3)));
    check("accept.option_valid", 64'(result.phv.valid[C32_BASE+6]), 0);
    check("accept.udp_valid", 64'(result.phv.valid[C16_BASE+5]), 1);
    check("accept.valid_count", 64'($countones(result.phv.valid)), 5 + 6 + 3);

    // Extract one option word of IHL 6
    $display("parse model: IPv4 options");
    build_frame(frame, 80, 16'h0800, 6, 16'd53);
    result = model.parse(1'b0, frame);
    check("options.parse_end", 64'(result.parse_end), 46);
    check("options.option0", 64'(result.phv.valid[C32_BASE+6]), 1);
    check("options.option1", 64'(result.phv.valid[C32_BASE+7]), 0);
    check("options.option_value", 64'(result.phv.data.c32[6]), 64'({
          8'(34 * 7 + 3), 8'(35 * 7 + 3), 8'(36 * 7 + 3), 8'(37 * 7 + 3)}));

    // Reject IHL below five
    $display("parse model: IHL 4");
    build_frame(frame, 64, 16'h0800, 4, 16'd53);
    result = model.parse(1'b0, frame);
    check("ihl4.fail", 64'(result.fail), 1);
    check("ihl4.reason", 64'(result.reason), 64'(RSN_BAD_LENGTH));
    check("ihl4.parse_end", 64'(result.parse_end), 0);
    check("ihl4.valid", 64'(result.phv.valid), 0);

    // Truncate inside the UDP header
    $display("parse model: truncated");
    build_frame(frame, 64, 16'h0800, 5, 16'd53);
    while (frame.size() > 40) void'(frame.pop_back());
    result = model.parse(1'b0, frame);
    check("truncated.reason", 64'(result.reason), 64'(RSN_TRUNCATED));
    check("truncated.transitions", 64'(result.transitions), 3);

    // Miss on an unknown ethertype
    $display("parse model: no match");
    build_frame(frame, 64, 16'h86DD, 5, 16'd53);
    result = model.parse(1'b0, frame);
    check("miss.reason", 64'(result.reason), 64'(RSN_NO_MATCH));
    frame.delete();
    for (int i = 0; i < 13; i++) frame.push_back(8'h08);
    result = model.parse(1'b0, frame);
    check("miss_short.reason", 64'(result.reason), 64'(RSN_TRUNCATED));

    // Reject VXLAN with the programmed reason
    $display("parse model: reject");
    build_frame(frame, 64, 16'h0800, 5, 16'd4789);
    result = model.parse(1'b0, frame);
    check("reject.reason", 64'(result.reason), 64'(RSN_REJECT_FIRST + 1));

    // Cross byte 256 before the packet end
    $display("parse model: byte 256");
    build_frame(frame, 300, 16'h9000, 5, 16'd53);
    result = model.parse(1'b0, frame);
    check("beyond.reason", 64'(result.reason), 64'(RSN_HDR_BEYOND_256));
    check("beyond.transitions", 64'(result.transitions), 8);
    build_frame(frame, 200, 16'h9000, 5, 16'd53);
    result = model.parse(1'b0, frame);
    check("short_stride.reason", 64'(result.reason), 64'(RSN_TRUNCATED));
    build_frame(frame, 300, 16'h9002, 5, 16'd53);
    result = model.parse(1'b0, frame);
    check("end256.fail", 64'(result.fail), 0);
    check("end256.parse_end", 64'(result.parse_end), 256);
    build_frame(frame, 256, 16'h9002, 5, 16'd53);
    result = model.parse(1'b0, frame);
    check("end256_exact.fail", 64'(result.fail), 0);
    build_frame(frame, 300, 16'h9003, 5, 16'd53);
    result = model.parse(1'b0, frame);
    check("end257.reason", 64'(result.reason), 64'(RSN_HDR_BEYOND_256));

    // Stop at the sixteenth transition
    $display("parse model: too deep");
    build_frame(frame, 64, 16'h9001, 5, 16'd53);
    result = model.parse(1'b0, frame);
    check("deep.reason", 64'(result.reason), 64'(RSN_TOO_DEEP));
    check("deep.transitions", 64'(result.transitions), 16);

    // Miss in the empty bank
    $display("parse model: other bank");
    build_frame(frame, 64, 16'h0800, 5, 16'd53);
    result = model.parse(1'b1, frame);
    check("bank1.reason", 64'(result.reason), 64'(RSN_NO_MATCH));
    check("bank1.epoch", 64'(result.epoch), 1);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
