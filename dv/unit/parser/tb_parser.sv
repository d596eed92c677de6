// Parser unit testbench

`include "dtx_assert.svh"

module tb_parser;

  import dtx_pkg::*;
  import tb_parser_pkg::*;
`ifdef DTX_HAVE_MODEL
  import dtx_model_pkg::*;
`endif

  localparam int unsigned TIMEOUT_CYCLES = 200000;

  logic                            clk_i;
  logic                            rst_ni;
  logic          [NUM_SOURCES-1:0] context_ready;
  context_t      [NUM_SOURCES-1:0] context_id;
  context_take_t [NUM_SOURCES-1:0] take;
  hdr_beat_t     [NUM_SOURCES-1:0] beat;
  cfg_write_t                      cfg_write;
  parse_start_t  [            1:0] parse_start;
  parse_result_t [NUM_SOURCES-1:0] result;
  logic                            init_done;

  dtx_parser u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .context_ready_o(context_ready),
      .context_id_o   (context_id),
      .context_take_i (take),
      .hdr_beat_i     (beat),
      .cfg_write_i    (cfg_write),
      .parse_start_i  (parse_start),
      .result_o       (result),
      .init_done_o    (init_done)
  );

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  // Bookkeeping
  string  test_name;
  int     seed;
  int     errors;
  int     checked;
  longint cycle;
  seq_t   next_seq         [NUM_SOURCES];
  packet  pending          [NUM_SOURCES] [seq_t];
  packet  send_queue       [NUM_SOURCES] [    $];
  longint transitions_seen;
  int     reason_count     [   reason_t];
  bit     abort;
  int     sources_done;

`ifdef DTX_HAVE_MODEL
  dtx_parse_model model;
`endif

  always @(posedge clk_i) cycle <= cycle + 1;

  // Keep the handshake rules of the front end
  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_tb_check
    `DTX_ASSERT(tb_take_offered_a,
                take[s].valid |-> (context_ready[s] && (take[s].context_id == context_id[s])))
    `DTX_ASSERT(tb_result_known_a, !$isunknown(result[s].valid))
  end

  function automatic void fail_check(string message);
    errors++;
    $display("[%0d] ERROR %s: %s", cycle, test_name, message);
  endfunction

  // Write one configuration word
  task automatic cfg(bit bank, cfg_target_e target, int index, logic [CFG_DATA_W-1:0] data);
    @(negedge clk_i);
    cfg_write.valid  = 1'b1;
    cfg_write.bank   = bank;
    cfg_write.target = target;
    cfg_write.stage  = '0;
    cfg_write.index  = CFG_INDEX_W'(index);
    cfg_write.data   = data;
    @(negedge clk_i);
    cfg_write = '0;
  endtask

  task automatic load_program(bit bank, parse_program p);
    $display("[%0d] loading program %s into bank %0d (%0d entries)", cycle, p.name, bank, p.used);
    for (int i = 0; i < PARSE_TABLE_DEPTH; i++) begin
      if (i < p.used || p.tcam[i].valid) begin
        cfg(bank, CFG_PARSE_TCAM, i, CFG_DATA_W'(p.tcam[i]));
        cfg(bank, CFG_PARSE_ACTION, i, CFG_DATA_W'(p.action[i]));
      end
    end
    parse_start[bank] = p.start;
`ifdef DTX_HAVE_MODEL
    for (int i = 0; i < PARSE_TABLE_DEPTH; i++) begin
      model.write_tcam(bank, i, p.tcam[i]);
      model.write_action(bank, i, p.action[i]);
    end
    model.set_start(bank, p.start);
`endif
  endtask

  // Compare a finished parse with its expectation
  task automatic check_result(int s, parse_result_t r);
    packet p;
    if (!pending[s].exists(r.seq)) begin
      fail_check($sformatf("unexpected result src %0d seq %0d", s, r.seq));
      return;
    end
    p = pending[s][r.seq];
    pending[s].delete(r.seq);
    checked++;
    transitions_seen += r.transitions;
    if (reason_count.exists(r.reason)) reason_count[r.reason]++;
    else reason_count[r.reason] = 1;
    if (r.epoch != p.epoch) fail_check($sformatf("%s: epoch %0d", p.label, r.epoch));
    if (p.use_model) begin
      parse_result_t m;
      m = p.model_result;
      if (r.fail != m.fail || (m.fail && r.reason != m.reason) || r.parse_end != m.parse_end ||
          r.transitions != m.transitions) begin
        fail_check($sformatf(
                   "%s src %0d seq %0d: got fail %0d reason %0d end %0d trans %0d, model fail %0d reason %0d end %0d trans %0d",
                   p.label,
                   s,
                   r.seq,
                   r.fail,
                   r.reason,
                   r.parse_end,
                   r.transitions,
                   m.fail,
                   m.reason,
                   m.parse_end,
                   m.transitions
                   ));
        $display("  packet of %0d bytes: %s", p.data.size(), hex_bytes(p.data));
      end
      if (r.phv.valid != m.phv.valid) begin
        fail_check($sformatf(
                   "%s seq %0d: valid bits %h, model %h", p.label, r.seq, r.phv.valid, m.phv.valid
                   ));
      end else begin
        logic [PHV_BYTES-1:0][7:0] got_bytes, model_bytes;
        got_bytes   = phv_bytes(r.phv.data);
        model_bytes = phv_bytes(m.phv.data);
        for (int c = 0; c < NUM_CONTAINERS; c++) begin
          if (r.phv.valid[c]) begin
            int first = container_first_byte(c);
            for (int k = 0; k < int'(container_bytes(container_t'(c))); k++) begin
              if (got_bytes[first+k] != model_bytes[first+k]) begin
                fail_check($sformatf(
                           "%s seq %0d: container %0d differs from the model", p.label, r.seq, c));
                break;
              end
            end
          end
        end
      end
    end else begin
      expectation e;
      e = p.expect_result;
      if (r.fail != e.fail || r.reason != e.reason || int'(r.parse_end) != e.parse_end ||
          int'(r.transitions) != e.transitions) begin
        fail_check($sformatf(
                   "%s: got fail %0d reason %0d end %0d transitions %0d, expected fail %0d reason %0d end %0d transitions %0d",
                   p.label,
                   r.fail,
                   r.reason,
                   r.parse_end,
                   r.transitions,
                   e.fail,
                   e.reason,
                   e.parse_end,
                   e.transitions
                   ));
      end
      if (e.check_phv) begin
        for (int c = 0; c < NUM_CONTAINERS; c++) begin
          bit          expected_valid;
          logic [31:0] got;
          expected_valid = e.value.exists(c);
          got = container_value(r.phv.data, c);
          if (r.phv.valid[c] != expected_valid) begin
            fail_check($sformatf(
                       "%s: container %0d valid %0d, expected %0d",
                       p.label,
                       c,
                       r.phv.valid[c],
                       expected_valid
                       ));
          end else if (expected_valid && got != e.value[c]) begin
            fail_check($sformatf("%s: container %0d = %h, expected %h", p.label, c, got, e.value[c]
                       ));
          end
        end
        if (r.fail && r.phv != '0) fail_check($sformatf("%s: failed parse left PHV bits", p.label));
      end
    end
  endtask

  function automatic string hex_bytes(bytes_t q);
    string text;
    text = "";
    foreach (q[i]) text = {text, $sformatf("%02x", q[i])};
    return text;
  endfunction

  function automatic int container_first_byte(int c);
    if (c < C16_BASE) return c;
    if (c < C32_BASE) return NUM_C8 + 2 * (c - C16_BASE);
    return NUM_C8 + 2 * NUM_C16 + 4 * (c - C32_BASE);
  endfunction

  function automatic logic [31:0] container_value(phv_data_t d, int c);
    if (c < C16_BASE) return 32'(d.c8[c]);
    if (c < C32_BASE) return 32'(d.c16[c-C16_BASE]);
    return d.c32[c-C32_BASE];
  endfunction

  // Collect results
  always @(negedge clk_i) begin
    if (rst_ni) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (result[s].valid) begin
          check_result(s, result[s]);
        end
      end
    end
  end

  // Fail a frame under 14 bytes as a runt, the parse model follows only the program
  function automatic parse_result_t runt_rule(int length, parse_result_t r);
    parse_result_t result;
    result = r;
    if (length < int'(RUNT_BYTES)) begin
      result.fail      = 1'b1;
      result.reason    = RSN_RUNT;
      result.parse_end = '0;
      result.phv       = '0;
    end
    return result;
  endfunction

  // Take a context and register the expectation, in the cycle after a negedge with ready
  task automatic take_context(int s, packet p, output int ctx, output seq_t seq);
    ctx = -1;
    seq = '0;
    while (!context_ready[s] && !abort) @(negedge clk_i);
    if (abort) return;
    ctx = int'(context_id[s]);
    seq = next_seq[s];
    next_seq[s]++;
`ifdef DTX_HAVE_MODEL
    if (p.use_model) begin
      p.model_result = runt_rule(p.data.size(), model.parse(p.epoch, p.data));
    end
`endif
    pending[s][seq] = p;
    take[s] = '{valid: 1'b1, context_id: context_t'(ctx), seq: seq, epoch: p.epoch};
  endtask

  task automatic drive_beat(int s, int ctx, seq_t seq, packet p, int b);
    int total;
    int nbytes;
    total = p.data.size();
    nbytes = (total - 64 * b > 64) ? 64 : total - 64 * b;
    beat[s].valid = 1'b1;
    beat[s].context_id = context_t'(ctx);
    beat[s].src = src_e'(s);
    beat[s].seq = seq;
    beat[s].beat = 2'(b);
    beat[s].bytes = BEAT_BYTES_W'(nbytes);
    beat[s].last = (total <= 64 * (b + 1));
    beat[s].data = '0;
    for (int k = 0; k < nbytes; k++) begin
      beat[s].data[8*k+:8] = p.data[64*b+k];
    end
  endtask

  // Send one packet: take, header beats with gaps, then the tail of the frame
  task automatic send_packet(int s, packet p);
    int   ctx;
    seq_t seq;
    int   beats;
    int   header_beats;
    repeat (p.gap_before) @(negedge clk_i);
    take_context(s, p, ctx, seq);
    if (ctx < 0) return;
    beats = (p.data.size() + 63) / 64;
    header_beats = (beats > HDR_REGION_BEATS) ? HDR_REGION_BEATS : beats;
    for (int b = 0; b < header_beats; b++) begin
      if (p.beat_gap[b] > 0) begin
        @(negedge clk_i);
        take[s] = '0;
        beat[s] = '0;
        repeat (p.beat_gap[b] - 1) @(negedge clk_i);
      end
      drive_beat(s, ctx, seq, p, b);
      @(negedge clk_i);
      take[s] = '0;
      beat[s] = '0;
    end
    repeat (beats - header_beats) @(negedge clk_i);
  endtask

  task automatic run_source(int s);
    while (send_queue[s].size() > 0 && !abort) begin
      packet p;
      p = send_queue[s].pop_front();
      send_packet(s, p);
    end
  endtask

  // Send every queue and wait for every result
  task automatic run_all(int limit = TIMEOUT_CYCLES);
    longint start;
    int     outstanding;
    start = cycle;
    fork
      run_source(0);
      run_source(1);
      run_source(2);
    join
    do begin
      @(negedge clk_i);
      outstanding = pending[0].size() + pending[1].size() + pending[2].size();
    end while (outstanding > 0 && cycle - start < limit);
    if (outstanding > 0)
      fail_check($sformatf("%0d results missing after %0d cycles", outstanding, limit));
    repeat (8) @(negedge clk_i);
  endtask

  function automatic packet directed(string label, bytes_t data, expectation e, bit epoch = 0);
    packet p;
    p = new(label);
    p.data = data;
    p.expect_result = e;
    p.epoch = epoch;
    p.random_gaps(3);
    return p;
  endfunction

  `include "tb_parser_tests.svh"

  initial begin
    bit ok;
    errors = 0;
    checked = 0;
    cycle = 0;
    transitions_seen = 0;
    take = '0;
    beat = '0;
    abort = 0;
    cfg_write = '0;
    parse_start = '0;
    foreach (next_seq[s]) next_seq[s] = seq_t'(16'hFFF0 + 5 * s);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "eth_ipv4_udp";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
`ifdef DTX_HAVE_MODEL
    model = new();
`endif
    $display("test %s seed %0d", test_name, seed);
    rst_ni = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    @(negedge clk_i);
    if (!init_done) fail_check("init_done low after reset");
    run_test(test_name, ok);
    if (!ok) fail_check("unknown test or check that cannot run");
    foreach (reason_count[r]) $display("reason %0d: %0d results", r, reason_count[r]);
    $display("test %s seed %0d: %0d results checked, %0d errors", test_name, seed, checked, errors);
    if (errors == 0 && checked > 0) $display("PASS %s", test_name);
    else $display("FAIL %s", test_name);
    $finish;
  end

  initial begin
    #(64'd10 * TIMEOUT_CYCLES * 20);
    $display("FAIL %s: global timeout", test_name);
    $finish;
  end

endmodule
