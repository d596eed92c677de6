// Parser testbench classes

package tb_parser_pkg;

  import dtx_pkg::*;

  typedef byte unsigned bytes_t[$];

  // Parse states of the test programs
  localparam parse_state_t ST_ETH = 8'd1;
  localparam parse_state_t ST_VLAN = 8'd2;
  localparam parse_state_t ST_MPLS = 8'd3;
  localparam parse_state_t ST_IPV4 = 8'd4;
  localparam parse_state_t ST_IPV6 = 8'd5;
  localparam parse_state_t ST_UDP = 8'd6;
  localparam parse_state_t ST_TCP = 8'd7;
  localparam parse_state_t ST_VXLAN = 8'd8;
  localparam parse_state_t ST_TLV = 8'd1;

  localparam reason_t RSN_ARP = 6'd17;
  localparam reason_t RSN_TLV_STOP = 6'd20;

  // Container numbers used by the programs
  function automatic int c8(int i);
    return i;
  endfunction

  function automatic int c16(int i);
    return C16_BASE + i;
  endfunction

  function automatic int c32(int i);
    return C32_BASE + i;
  endfunction

  // Build a match field, an extract operation and a table entry
  function automatic match_field_t field_at(int offset);
    match_field_t f;
    f.enable = 1'b1;
    f.offset = WINDOW_OFFSET_W'(offset);
    return f;
  endfunction

  function automatic extract_op_t op_at(int container, int offset);
    extract_op_t op;
    op.enable    = 1'b1;
    op.container = container_t'(container);
    op.offset    = EXTRACT_OFFSET_W'(offset);
    return op;
  endfunction

  class parse_program;
    string             name;
    parse_start_t      start;
    parse_tcam_entry_t tcam  [PARSE_TABLE_DEPTH];
    parse_action_t     action[PARSE_TABLE_DEPTH];
    int                used;

    function new(string name);
      this.name = name;
      used = 0;
      start = '0;
      foreach (tcam[i]) begin
        tcam[i]   = '0;
        action[i] = '0;
      end
    endfunction

    // Append an entry that matches a state and field 0
    function void add(parse_state_t state, logic [15:0] value, logic [15:0] care, parse_action_t a);
      parse_tcam_entry_t e;
      e = '0;
      e.valid = 1'b1;
      e.value.state = state;
      e.care.state = '1;
      e.value.fields[0] = value & care;
      e.care.fields[0] = care;
      tcam[used] = e;
      action[used] = a;
      used++;
    endfunction
  endclass

  // Build an action with a constant or field-based length
  function automatic parse_action_t make_action(parse_end_e end_code, parse_state_t next_state,
                                                int length, int next_offset);
    parse_action_t a;
    a = '0;
    a.end_code = end_code;
    a.next_state = next_state;
    a.length.add = hdr_offset_t'(length);
    if (next_offset >= 0) begin
      a.next_match[0] = field_at(next_offset);
    end
    return a;
  endfunction

  function automatic void length_from_field(ref parse_action_t a, input int offset,
                                            input logic [15:0] mask, input int shift,
                                            input int scale, input int min_length);
    a.length.from_field = 1'b1;
    a.length.field_offset = WINDOW_OFFSET_W'(offset);
    a.length.field_mask = mask;
    a.length.field_shift = 4'(shift);
    a.length.scale_shift = 3'(scale);
    a.length.add = '0;
    a.min_length = hdr_offset_t'(min_length);
  endfunction

  // Extract lists of each header
  function automatic void eth_ops(ref parse_action_t a);
    a.extract[0] = op_at(c32(0), 0);
    a.extract[1] = op_at(c16(0), 4);
    a.extract[2] = op_at(c32(1), 6);
    a.extract[3] = op_at(c16(1), 10);
    a.extract[4] = op_at(c16(2), 12);
  endfunction

  function automatic void vlan_ops(ref parse_action_t a);
    a.extract[0] = op_at(c16(3), 0);
    a.extract[1] = op_at(c16(4), 2);
  endfunction

  function automatic void ipv4_ops(ref parse_action_t a);
    a.extract[0] = op_at(c8(0), 0);
    a.extract[1] = op_at(c16(5), 2);
    a.extract[2] = op_at(c8(1), 8);
    a.extract[3] = op_at(c8(2), 9);
    a.extract[4] = op_at(c32(3), 12);
    a.extract[5] = op_at(c32(4), 16);
    for (int i = 0; i < 10; i++) begin
      a.extract[6+i] = op_at(c32(5 + i), 20 + 4 * i);
    end
  endfunction

  function automatic void ipv6_ops(ref parse_action_t a);
    a.extract[0] = op_at(c32(15), 0);
    a.extract[1] = op_at(c16(6), 4);
    a.extract[2] = op_at(c8(3), 6);
    a.extract[3] = op_at(c8(4), 7);
    for (int i = 0; i < 4; i++) begin
      a.extract[4+i] = op_at(c32(16 + i), 8 + 4 * i);
      a.extract[8+i] = op_at(c32(20 + i), 24 + 4 * i);
    end
  endfunction

  function automatic void udp_ops(ref parse_action_t a);
    for (int i = 0; i < 4; i++) begin
      a.extract[i] = op_at(c16(7 + i), 2 * i);
    end
  endfunction

  function automatic void tcp_ops(ref parse_action_t a);
    a.extract[0] = op_at(c16(11), 0);
    a.extract[1] = op_at(c16(12), 2);
    a.extract[2] = op_at(c32(24), 4);
    a.extract[3] = op_at(c32(25), 8);
    a.extract[4] = op_at(c16(13), 12);
    for (int i = 0; i < 6; i++) begin
      a.extract[5+i] = op_at(c32(26 + i), 20 + 4 * i);
    end
  endfunction

  function automatic void vxlan_ops(ref parse_action_t a);
    a.extract[0] = op_at(c8(5), 0);
    a.extract[1] = op_at(c16(14), 4);
    a.extract[2] = op_at(c8(6), 6);
  endfunction

  // Ethernet, VLAN, MPLS, IPv4, IPv6, UDP, TCP and VXLAN
  function automatic parse_program network_program();
    parse_program  p;
    parse_action_t a;
    p = new("network");
    p.start.state = ST_ETH;
    p.start.match[0] = field_at(12);

    a = make_action(PARSE_CONTINUE, ST_IPV4, 14, 9);
    eth_ops(a);
    p.add(ST_ETH, 16'h0800, 16'hFFFF, a);
    a = make_action(PARSE_CONTINUE, ST_IPV6, 14, 6);
    eth_ops(a);
    p.add(ST_ETH, 16'h86DD, 16'hFFFF, a);
    a = make_action(PARSE_CONTINUE, ST_VLAN, 14, 2);
    eth_ops(a);
    p.add(ST_ETH, 16'h8100, 16'hFFFF, a);
    a = make_action(PARSE_CONTINUE, ST_MPLS, 14, 2);
    eth_ops(a);
    p.add(ST_ETH, 16'h8847, 16'hFFFF, a);
    a = make_action(PARSE_REJECT, 8'd0, 14, -1);
    a.reject_reason = RSN_ARP;
    p.add(ST_ETH, 16'h0806, 16'hFFFF, a);

    a = make_action(PARSE_CONTINUE, ST_IPV4, 4, 9);
    vlan_ops(a);
    p.add(ST_VLAN, 16'h0800, 16'hFFFF, a);
    a = make_action(PARSE_CONTINUE, ST_IPV6, 4, 6);
    vlan_ops(a);
    p.add(ST_VLAN, 16'h86DD, 16'hFFFF, a);
    a = make_action(PARSE_CONTINUE, ST_VLAN, 4, 2);
    vlan_ops(a);
    p.add(ST_VLAN, 16'h8100, 16'hFFFF, a);

    a = make_action(PARSE_CONTINUE, ST_MPLS, 4, 2);
    a.extract[0] = op_at(c32(2), 0);
    p.add(ST_MPLS, 16'h0000, 16'h0100, a);
    a = make_action(PARSE_CONTINUE, ST_IPV4, 4, 9);
    a.extract[0] = op_at(c32(2), 0);
    p.add(ST_MPLS, 16'h0100, 16'h0100, a);

    a = make_action(PARSE_CONTINUE, ST_UDP, 0, 2);
    length_from_field(a, 0, 16'h0F00, 8, 2, 20);
    ipv4_ops(a);
    p.add(ST_IPV4, 16'h1100, 16'hFF00, a);
    a = make_action(PARSE_CONTINUE, ST_TCP, 0, -1);
    length_from_field(a, 0, 16'h0F00, 8, 2, 20);
    ipv4_ops(a);
    p.add(ST_IPV4, 16'h0600, 16'hFF00, a);
    a = make_action(PARSE_ACCEPT, 8'd0, 0, -1);
    length_from_field(a, 0, 16'h0F00, 8, 2, 20);
    ipv4_ops(a);
    p.add(ST_IPV4, 16'h0000, 16'h0000, a);

    a = make_action(PARSE_CONTINUE, ST_UDP, 40, 2);
    ipv6_ops(a);
    p.add(ST_IPV6, 16'h1100, 16'hFF00, a);
    a = make_action(PARSE_CONTINUE, ST_TCP, 40, -1);
    ipv6_ops(a);
    p.add(ST_IPV6, 16'h0600, 16'hFF00, a);
    a = make_action(PARSE_ACCEPT, 8'd0, 40, -1);
    ipv6_ops(a);
    p.add(ST_IPV6, 16'h0000, 16'h0000, a);

    a = make_action(PARSE_CONTINUE, ST_VXLAN, 8, -1);
    udp_ops(a);
    p.add(ST_UDP, 16'd4789, 16'hFFFF, a);
    a = make_action(PARSE_ACCEPT, 8'd0, 8, -1);
    udp_ops(a);
    p.add(ST_UDP, 16'h0000, 16'h0000, a);

    a = make_action(PARSE_ACCEPT, 8'd0, 0, -1);
    length_from_field(a, 12, 16'hF000, 12, 2, 20);
    tcp_ops(a);
    p.add(ST_TCP, 16'h0000, 16'h0000, a);

    a = make_action(PARSE_CONTINUE, ST_ETH, 8, 12);
    vxlan_ops(a);
    p.add(ST_VXLAN, 16'h0000, 16'h0000, a);
    return p;
  endfunction

  // Type-length chain: type 1 continues, 2 accepts, 3 rejects, length in byte 1
  function automatic parse_program tlv_program();
    parse_program  p;
    parse_action_t a;
    p = new("tlv");
    p.start.state = ST_TLV;
    p.start.match[0] = field_at(0);

    a = make_action(PARSE_CONTINUE, ST_TLV, 0, 0);
    length_from_field(a, 0, 16'h00FF, 0, 0, 2);
    a.extract[0] = op_at(c16(15), 0);
    p.add(ST_TLV, 16'h0100, 16'hFF00, a);
    a = make_action(PARSE_ACCEPT, 8'd0, 0, -1);
    length_from_field(a, 0, 16'h00FF, 0, 0, 2);
    a.extract[0] = op_at(c16(16), 0);
    a.extract[1] = op_at(c32(0), 4);
    a.extract[2] = op_at(c8(9), 63);
    p.add(ST_TLV, 16'h0200, 16'hFF00, a);
    a = make_action(PARSE_REJECT, 8'd0, 2, -1);
    a.reject_reason = RSN_TLV_STOP;
    p.add(ST_TLV, 16'h0300, 16'hFF00, a);
    return p;
  endfunction

  // One transition that reads no byte and accepts with an empty header
  function automatic parse_program blind_program();
    parse_program  p;
    parse_action_t a;
    p = new("blind");
    p.start.state = ST_TLV;
    a = make_action(PARSE_ACCEPT, 8'd0, 0, -1);
    p.add(ST_TLV, 16'h0000, 16'h0000, a);
    return p;
  endfunction

  // Packet builders
  function automatic void put(ref bytes_t q, input logic [31:0] value, input int width);
    for (int i = width - 1; i >= 0; i--) begin
      q.push_back(value[8*i+:8]);
    end
  endfunction

  function automatic void put_random(ref bytes_t q, input int count);
    for (int i = 0; i < count; i++) begin
      q.push_back(8'($urandom));
    end
  endfunction

  function automatic void add_eth(ref bytes_t q, input logic [15:0] ethertype);
    put_random(q, 12);
    put(q, ethertype, 2);
  endfunction

  function automatic void add_vlan(ref bytes_t q, input logic [15:0] ethertype);
    put(q, $urandom_range(0, 16'hFFFF), 2);
    put(q, ethertype, 2);
  endfunction

  function automatic void add_mpls(ref bytes_t q, input bit bottom);
    logic [31:0] label;
    label = $urandom;
    label[8] = bottom;
    put(q, label, 4);
  endfunction

  function automatic void add_ipv4(ref bytes_t q, input int ihl, input logic [7:0] proto);
    put(q, {4'd4, 4'(ihl)}, 1);
    put_random(q, 1);
    put(q, $urandom_range(20, 1500), 2);
    put_random(q, 4);
    put(q, $urandom_range(1, 255), 1);
    put(q, proto, 1);
    put_random(q, 10);
    if (ihl > 5) begin
      put_random(q, 4 * (ihl - 5));
    end
  endfunction

  function automatic void add_ipv6(ref bytes_t q, input logic [7:0] next_header);
    put(q, {4'd6, 28'($urandom)}, 4);
    put(q, $urandom_range(0, 1500), 2);
    put(q, next_header, 1);
    put_random(q, 33);
  endfunction

  function automatic void add_udp(ref bytes_t q, input logic [15:0] dport);
    put_random(q, 2);
    put(q, dport, 2);
    put_random(q, 4);
  endfunction

  function automatic void add_tcp(ref bytes_t q, input int data_offset);
    put_random(q, 12);
    put(q, {4'(data_offset), 4'd0}, 1);
    put_random(q, 7);
    if (data_offset > 5) begin
      put_random(q, 4 * (data_offset - 5));
    end
  endfunction

  function automatic void add_vxlan(ref bytes_t q);
    put(q, 8'h08, 1);
    put_random(q, 7);
  endfunction

  function automatic void add_tlv(ref bytes_t q, input logic [7:0] kind, input int length);
    put(q, kind, 1);
    put(q, length, 1);
    put_random(q, length - 2);
  endfunction

  // Pad to a frame length
  function automatic void pad_to(ref bytes_t q, input int length);
    while (q.size() < length) begin
      q.push_back(8'($urandom));
    end
  endfunction

  // Read a big-endian value of the packet
  function automatic logic [31:0] bytes_at(const ref bytes_t q, input int offset, input int width);
    logic [31:0] value;
    value = '0;
    for (int i = 0; i < width; i++) begin
      value = {value[23:0], (offset + i < q.size()) ? q[offset+i] : 8'h00};
    end
    return value;
  endfunction

  // Expected parse result, written from the parse rules
  class expectation;
    bit             fail;
    reason_t        reason;
    int             parse_end;
    int             transitions;
    logic    [31:0] value[int];
    bit             check_phv;

    function new();
      fail = 0;
      reason = RSN_NONE;
      parse_end = 0;
      transitions = 0;
      check_phv = 1;
    endfunction

    function void set(int container, const ref bytes_t q, input int offset);
      value[container] = bytes_at(q, offset, int'(container_bytes(container_t'(container))));
    endfunction

    function void failed(reason_t r, int t);
      fail = 1;
      reason = r;
      transitions = t;
      parse_end = 0;
      value.delete();
    endfunction

    function void eth(const ref bytes_t q, input int b);
      set(c32(0), q, b);
      set(c16(0), q, b + 4);
      set(c32(1), q, b + 6);
      set(c16(1), q, b + 10);
      set(c16(2), q, b + 12);
    endfunction

    function void vlan(const ref bytes_t q, input int b);
      set(c16(3), q, b);
      set(c16(4), q, b + 2);
    endfunction

    function void ipv4(const ref bytes_t q, input int b, input int ihl);
      set(c8(0), q, b);
      set(c16(5), q, b + 2);
      set(c8(1), q, b + 8);
      set(c8(2), q, b + 9);
      set(c32(3), q, b + 12);
      set(c32(4), q, b + 16);
      for (int i = 0; i < ihl - 5 && i < 10; i++) begin
        set(c32(5 + i), q, b + 20 + 4 * i);
      end
    endfunction

    function void ipv6(const ref bytes_t q, input int b);
      set(c32(15), q, b);
      set(c16(6), q, b + 4);
      set(c8(3), q, b + 6);
      set(c8(4), q, b + 7);
      for (int i = 0; i < 4; i++) begin
        set(c32(16 + i), q, b + 8 + 4 * i);
        set(c32(20 + i), q, b + 24 + 4 * i);
      end
    endfunction

    function void udp(const ref bytes_t q, input int b);
      for (int i = 0; i < 4; i++) begin
        set(c16(7 + i), q, b + 2 * i);
      end
    endfunction

    function void tcp(const ref bytes_t q, input int b, input int data_offset);
      set(c16(11), q, b);
      set(c16(12), q, b + 2);
      set(c32(24), q, b + 4);
      set(c32(25), q, b + 8);
      set(c16(13), q, b + 12);
      for (int i = 0; i < data_offset - 5 && i < 6; i++) begin
        set(c32(26 + i), q, b + 20 + 4 * i);
      end
    endfunction

    function void vxlan(const ref bytes_t q, input int b);
      set(c8(5), q, b);
      set(c16(14), q, b + 4);
      set(c8(6), q, b + 6);
    endfunction

    function void accepted(int end_offset, int t);
      fail = 0;
      reason = RSN_NONE;
      parse_end = end_offset;
      transitions = t;
    endfunction
  endclass

  // One packet to send
  class packet;
    bytes_t        data;
    bit            epoch;
    int            gap_before;
    int            beat_gap      [HDR_REGION_BEATS];
    expectation    expect_result;
    parse_result_t model_result;
    bit            use_model;
    string         label;

    function new(string label = "");
      this.label = label;
      epoch = 0;
      gap_before = 0;
      foreach (beat_gap[i]) beat_gap[i] = 0;
      use_model = 0;
      expect_result = null;
    endfunction

    function void random_gaps(int max_gap);
      gap_before = $urandom_range(0, max_gap);
      foreach (beat_gap[i]) beat_gap[i] = $urandom_range(0, max_gap);
    endfunction
  endclass

endpackage
