// Reorder queue testbench

module tb_dtx_reorder;
  import dtx_pkg::*;

  localparam int unsigned QUEUE_DEPTH = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  // Give the asynchronous reset a falling edge before the first clock edge
  initial #1 rst_n = 1'b0;

  logic [NUM_SOURCES-1:0] admit = '0;
  pkt_tail_t [NUM_SOURCES-1:0] tail = '0;
  parse_result_t [NUM_SOURCES-1:0] result = '0;
  logic [NUM_REASONS-1:0] punt_mask = '0;
  logic [NUM_SOURCES-1:0] ready;
  logic [NUM_SOURCES-1:0] head_valid;
  slot_t [NUM_SOURCES-1:0] head;
  logic [NUM_SOURCES-1:0] head_pop = '0;

  dtx_reorder dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .admit_i     (admit),
      .tail_i      (tail),
      .result_i    (result),
      .punt_mask_i (punt_mask),
      .ready_o     (ready),
      .head_valid_o(head_valid),
      .head_o      (head),
      .head_pop_i  (head_pop)
  );

  // Test bookkeeping
  int passed = 0;
  int failed = 0;
  int errors = 0;
  string test_name;

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors < 20) $display("    FAIL %s: %s", test_name, message);
    end
  endtask

  task automatic begin_test(input string name);
    test_name = name;
    errors = 0;
    $display("[%0t] test %s", $time, name);
  endtask

  task automatic end_test();
    if (errors == 0) begin
      passed++;
      $display("    pass %s", test_name);
    end else begin
      failed++;
      $display("    fail %s (%0d errors)", test_name, errors);
    end
  endtask

  // One generated packet
  typedef struct {
    seq_t        seq;
    int          tail_cycle;
    int          result_cycle;
    pkt_len_t    length;
    bit          runt;
    bit          oversize;
    bit          rx_error;
    bit          out_channel;
    logic [7:0]  egress_port;
    logic [7:0]  egress_queue;
    logic [7:0]  mirror_session;
    bit          epoch;
    bit          fail;
    reason_t     reason;
    hdr_offset_t parse_end;
    logic [7:0]  transitions;
    phv_t        phv;
  } packet_t;

  function automatic packet_t random_packet(input seq_t seq, input int now, input int tail_spread,
                                            input int result_min, input int result_spread);
    packet_t p;
    p.seq = seq;
    p.tail_cycle = now + $urandom_range(tail_spread);
    p.result_cycle = now + result_min + $urandom_range(result_spread);
    p.runt = ($urandom_range(9) == 0);
    p.length = p.runt ? pkt_len_t'($urandom_range(13)) : pkt_len_t'(14 + $urandom_range(9202));
    p.oversize = ($urandom_range(15) == 0);
    p.rx_error = p.oversize || ($urandom_range(15) == 0);
    p.out_channel = 1'($urandom);
    p.egress_port = 8'($urandom);
    p.egress_queue = 8'($urandom);
    p.mirror_session = 8'($urandom);
    p.epoch = 1'($urandom);
    p.fail = ($urandom_range(5) == 0);
    p.reason = p.fail ? reason_t'(4 + $urandom_range(4)) : RSN_NONE;
    if (p.fail && $urandom_range(2) == 0) p.reason = reason_t'(16 + $urandom_range(15));
    p.parse_end   = p.fail ? '0 : hdr_offset_t'($urandom_range(256));
    p.transitions = 8'(1 + $urandom_range(15));
    for (int w = 0; w < $bits(phv_data_t) / 32; w++) p.phv.data[32*w+:32] = $urandom;
    p.phv.valid = p.fail ? '0 : {$urandom, $urandom, $urandom, $urandom};
    return p;
  endfunction

  // Expected head of a packet, written from the reorder description
  function automatic slot_t expected_slot(input packet_t p, input int source);
    slot_t s;
    bit failed_parse;
    reason_t reason;
    failed_parse = p.fail || p.runt;
    reason = p.runt ? RSN_RUNT : p.reason;
    s = '0;
    s.kind = SLOT_PACKET;
    s.phv.data = p.phv.data;
    s.phv.valid = failed_parse ? '0 : p.phv.valid;
    s.meta.egress_port = p.egress_port;
    s.meta.egress_queue = p.egress_queue;
    s.meta.mirror_session = p.mirror_session;
    s.meta.reason = failed_parse ? reason : RSN_NONE;
    s.meta.flags.src = 2'(source);
    s.meta.flags.epoch = p.epoch;
    s.meta.flags.parse_fail = failed_parse;
    s.meta.flags.punt = failed_parse && punt_mask[reason];
    s.meta.flags.drop = failed_parse && !punt_mask[reason];
    s.meta.flags.rx_error = p.rx_error;
    s.meta.flags.oversize = p.oversize;
    s.meta.out_channel = (source == SRC_CPU) ? p.out_channel : source[0];
    s.meta.transitions = p.transitions;
    s.meta.parse_end = failed_parse ? 16'd0 : 16'(p.parse_end);
    s.meta.pkt_len = 16'(p.length);
    s.meta.seq = p.seq;
    return s;
  endfunction

  // Traffic state per source
  packet_t pending[NUM_SOURCES][$];
  packet_t outstanding[NUM_SOURCES][$];
  seq_t next_seq[NUM_SOURCES];
  int last_tail_cycle[NUM_SOURCES];
  int admitted[NUM_SOURCES];
  int popped[NUM_SOURCES];
  int cycle;

  task automatic reset_all();
    @(negedge clk);
    rst_n = 1'b0;
    admit = '0;
    tail = '0;
    result = '0;
    head_pop = '0;
    repeat (3) @(negedge clk);
    for (int s = 0; s < NUM_SOURCES; s++) begin
      pending[s].delete();
      outstanding[s].delete();
      next_seq[s] = '0;
      last_tail_cycle[s] = -1;
      admitted[s] = 0;
      popped[s] = 0;
    end
    cycle = 0;
    rst_n = 1'b1;
  endtask

  // Run traffic: admit_rate and pop_rate in percent
  task automatic run_traffic(input int packets, input int admit_rate, input int pop_rate,
                             input int tail_spread, input int result_min, input int result_spread,
                             input int max_cycles, output int pop_cycles, output int busy_cycles);
    pop_cycles  = 0;
    busy_cycles = 0;
    while (cycle < max_cycles) begin
      bit done;
      #1;
      admit = '0;
      tail = '0;
      result = '0;
      head_pop = '0;
      for (int s = 0; s < NUM_SOURCES; s++) begin
        // Ready follows the number of packets admitted and not popped
        check(ready[s] == ((admitted[s] - popped[s]) < QUEUE_DEPTH), $sformatf(
              "src %0d ready %0d with %0d outstanding", s, ready[s], admitted[s] - popped[s]));

        // Pop and compare the head
        if (head_valid[s]) begin
          busy_cycles++;
          if ($urandom_range(99) < pop_rate) begin
            slot_t expected;
            head_pop[s] = 1'b1;
            pop_cycles++;
            if (outstanding[s].size() == 0) begin
              check(0, $sformatf("src %0d head with nothing outstanding", s));
            end else begin
              expected = expected_slot(outstanding[s].pop_front(), s);
              check(head[s] == expected, $sformatf(
                    "src %0d seq %0d head differs (seq %0d, len %0d/%0d, reason %0d/%0d)",
                    s,
                    expected.meta.seq,
                    head[s].meta.seq,
                    head[s].meta.pkt_len,
                    expected.meta.pkt_len,
                    head[s].meta.reason,
                    expected.meta.reason
                    ));
            end
            popped[s]++;
          end
        end

        // Admit a new packet
        if (admitted[s] < packets && ready[s] && $urandom_range(99) < admit_rate) begin
          packet_t p;
          p = random_packet(next_seq[s], cycle, tail_spread, result_min, result_spread);
          if (p.tail_cycle <= last_tail_cycle[s]) p.tail_cycle = last_tail_cycle[s] + 1;
          last_tail_cycle[s] = p.tail_cycle;
          admit[s] = 1'b1;
          admitted[s]++;
          next_seq[s]++;
          pending[s].push_back(p);
          outstanding[s].push_back(p);
        end

        // Deliver tails in order and results in any order, one of each per cycle
        foreach (pending[s][i]) begin
          if (pending[s][i].tail_cycle == cycle) begin
            tail[s].valid = 1'b1;
            tail[s].seq = pending[s][i].seq;
            tail[s].length = pending[s][i].length;
            tail[s].runt = pending[s][i].runt;
            tail[s].oversize = pending[s][i].oversize;
            tail[s].rx_error = pending[s][i].rx_error;
            tail[s].out_channel = pending[s][i].out_channel;
            tail[s].egress_port = pending[s][i].egress_port;
            tail[s].egress_queue = pending[s][i].egress_queue;
            tail[s].mirror_session = pending[s][i].mirror_session;
          end
        end
        foreach (pending[s][i]) begin
          if (!result[s].valid && pending[s][i].result_cycle <= cycle && pending[s][i].result_cycle >= 0) begin
            result[s].valid = 1'b1;
            result[s].seq = pending[s][i].seq;
            result[s].epoch = pending[s][i].epoch;
            result[s].phv = pending[s][i].phv;
            result[s].parse_end = pending[s][i].parse_end;
            result[s].transitions = pending[s][i].transitions;
            result[s].fail = pending[s][i].fail;
            result[s].reason = pending[s][i].reason;
            pending[s][i].result_cycle = -1;
          end
        end
        for (int i = pending[s].size() - 1; i >= 0; i--) begin
          if (pending[s][i].result_cycle < 0 && pending[s][i].tail_cycle <= cycle)
            pending[s].delete(i);
        end
      end
      @(negedge clk);
      cycle++;
      done = 1;
      for (int s = 0; s < NUM_SOURCES; s++) if (popped[s] < packets) done = 0;
      if (done) break;
    end
    admit = '0;
    tail = '0;
    result = '0;
    head_pop = '0;
  endtask

  // Random completion order and random tails on every source
  task automatic test_random_order(input int pop_rate, input string name);
    int pop_cycles;
    int busy_cycles;
    begin_test(name);
    reset_all();
    punt_mask = {$urandom, $urandom};
    run_traffic(1500, 60, pop_rate, 40, 3, 150, 200000, pop_cycles, busy_cycles);
    for (int s = 0; s < NUM_SOURCES; s++) begin
      check(popped[s] == 1500, $sformatf("src %0d popped %0d", s, popped[s]));
    end
    $display("    %0d packets popped in %0d cycles", popped[0] + popped[1] + popped[2], cycle);
    end_test();
  endtask

  // A slow head holds 31 packets behind it, then every entry leaves on consecutive cycles
  task automatic test_deep_head();
    int pop_cycles;
    int busy_cycles;
    int first_pop;
    int last_pop;
    begin_test("deep_head_and_full_rate");
    reset_all();
    punt_mask = '0;
    // Admit 32 packets on source 1 only, with the first result late
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      packet_t p;
      #1;
      check(ready[1], "ready while fewer than 32 outstanding");
      p = random_packet(seq_t'(i), cycle, 0, 2, 10);
      if (i == 0) p.result_cycle = cycle + 200;
      p.tail_cycle = cycle;
      admit = 3'b010;
      admitted[1]++;
      pending[1].push_back(p);
      outstanding[1].push_back(p);
      tail = '0;
      tail[1].valid = 1'b1;
      tail[1].seq = p.seq;
      tail[1].length = p.length;
      tail[1].runt = p.runt;
      tail[1].oversize = p.oversize;
      tail[1].rx_error = p.rx_error;
      tail[1].out_channel = p.out_channel;
      tail[1].egress_port = p.egress_port;
      tail[1].egress_queue = p.egress_queue;
      tail[1].mirror_session = p.mirror_session;
      @(negedge clk);
      cycle++;
    end
    admit = '0;
    tail  = '0;
    #1;
    check(!ready[1], "not ready with 32 outstanding");
    check(ready[0] && ready[2], "other sources stay ready");
    // Deliver every result, the first one last, and pop whenever a head is offered
    first_pop = -1;
    last_pop  = -1;
    for (int c = 0; c < 400 && popped[1] < QUEUE_DEPTH; c++) begin
      #1;
      result   = '0;
      head_pop = '0;
      if (head_valid[1]) begin
        slot_t expected;
        expected = expected_slot(outstanding[1].pop_front(), 1);
        check(head[1] == expected, $sformatf("seq %0d head differs", expected.meta.seq));
        head_pop[1] = 1'b1;
        popped[1]++;
        if (first_pop < 0) first_pop = c;
        last_pop = c;
      end
      begin
        int pick;
        pick = -1;
        foreach (pending[1][i]) begin
          if (pick < 0 && pending[1][i].result_cycle >= 0 &&
              (i != 0 || pending[1].size() == 1 || c >= 150)) begin
            pick = i;
          end
        end
        if (pick >= 0) begin
          result[1].valid = 1'b1;
          result[1].seq = pending[1][pick].seq;
          result[1].epoch = pending[1][pick].epoch;
          result[1].phv = pending[1][pick].phv;
          result[1].parse_end = pending[1][pick].parse_end;
          result[1].transitions = pending[1][pick].transitions;
          result[1].fail = pending[1][pick].fail;
          result[1].reason = pending[1][pick].reason;
          pending[1].delete(pick);
        end
      end
      if (c == 100) check(!head_valid[1], "no head before the first result");
      @(negedge clk);
      cycle++;
    end
    result   = '0;
    head_pop = '0;
    check(popped[1] == QUEUE_DEPTH, $sformatf("popped %0d", popped[1]));
    check(last_pop - first_pop == QUEUE_DEPTH - 1, $sformatf(
          "32 heads took %0d cycles", last_pop - first_pop + 1));
    #1;
    check(ready[1], "ready again");
    end_test();
  endtask

  // Full rate on all sources with short parse times
  task automatic test_full_rate();
    int pop_cycles;
    int busy_cycles;
    begin_test("full_rate");
    reset_all();
    punt_mask = '1;
    run_traffic(2000, 100, 100, 2, 2, 6, 100000, pop_cycles, busy_cycles);
    for (int s = 0; s < NUM_SOURCES; s++)
      check(popped[s] == 2000, $sformatf("src %0d popped %0d", s, popped[s]));
    check(pop_cycles == busy_cycles, "a head waited with pop asserted");
    $display("    %0d pops in %0d cycles", pop_cycles, cycle);
    check(cycle < 2000 + 200, "sources kept up with one packet per cycle");
    end_test();
  endtask

  // Reset in mid-traffic, then run again from sequence zero
  task automatic test_reset_mid_traffic();
    int pop_cycles;
    int busy_cycles;
    begin_test("reset_mid_traffic");
    reset_all();
    punt_mask = {$urandom, $urandom};
    run_traffic(1000, 70, 50, 30, 3, 60, 400, pop_cycles, busy_cycles);
    reset_all();
    #1;
    check(ready == '1 && head_valid == '0, "empty after reset");
    run_traffic(300, 70, 70, 30, 3, 60, 50000, pop_cycles, busy_cycles);
    for (int s = 0; s < NUM_SOURCES; s++)
      check(popped[s] == 300, $sformatf("src %0d popped %0d", s, popped[s]));
    end_test();
  endtask

  initial begin
    repeat (2) @(negedge clk);
    test_random_order(70, "random_order");
    test_random_order(15, "random_order_slow_pop");
    test_deep_head();
    test_full_rate();
    test_reset_mid_traffic();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "reorder tests failed");
    $finish;
  end

  initial begin
    #100ms;
    $display("watchdog expired in %s", test_name);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "timeout");
  end

endmodule
