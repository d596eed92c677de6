// Pipe entry arbiter testbench

module tb_dtx_pipe_entry;
  import dtx_pkg::*;

  localparam int unsigned PERIOD = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  // Give the asynchronous reset a falling edge before the first clock edge
  initial #1 rst_n = 1'b0;

  logic [NUM_SOURCES-1:0] head_valid = '0;
  slot_t [NUM_SOURCES-1:0] head = '0;
  logic [NUM_SOURCES-1:0] head_pop;
  logic token_valid = 1'b0;
  token_t token = '0;
  logic token_pop;
  logic [MAX_STAGES-1:0] maint_req = '0;
  bank_regs_t [1:0] bank_regs = '0;
  slot_t slot;

  dtx_pipe_entry dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .head_valid_i (head_valid),
      .head_i       (head),
      .head_pop_o   (head_pop),
      .token_valid_i(token_valid),
      .token_i      (token),
      .token_pop_o  (token_pop),
      .maint_req_i  (maint_req),
      .bank_regs_i  (bank_regs),
      .slot_o       (slot)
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

  // Source behaviour per test, in percent
  int offer_rate[NUM_SOURCES];
  int token_rate;
  int maint_rate;

  // Reference arbiter state, written from the arbitration rules
  int cycle;
  bit last_was_ch1;
  seq_t next_seq[NUM_SOURCES];
  int served[NUM_SOURCES];
  int tokens_served;
  int maint_slots;
  int empty_slots;
  int token_wait;
  int max_token_wait;
  int cpu_wait;
  int max_cpu_wait;
  slot_t expected_slot;
  bit expected_known;
  int stats_reserved_cpu;
  int taken;

  task automatic reset_all();
    @(negedge clk);
    rst_n = 1'b0;
    head_valid = '0;
    token_valid = 1'b0;
    maint_req = '0;
    repeat (3) @(negedge clk);
    cycle = 0;
    last_was_ch1 = 1;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      next_seq[s] = '0;
      served[s]   = 0;
    end
    tokens_served = 0;
    maint_slots = 0;
    empty_slots = 0;
    token_wait = 0;
    max_token_wait = 0;
    cpu_wait = 0;
    max_cpu_wait = 0;
    expected_known = 0;
    stats_reserved_cpu = 0;
    taken = -1;
    rst_n = 1'b1;
  endtask

  function automatic slot_t make_head(input int source, input seq_t seq);
    slot_t s;
    s = '0;
    s.kind = SLOT_PACKET;
    s.meta.flags.src = 2'(source);
    s.meta.flags.epoch = 1'($urandom);
    s.meta.seq = seq;
    s.meta.pkt_len = 16'($urandom_range(64, 1518));
    s.meta.next_table = 8'($urandom);
    s.meta.timestamp = $urandom;
    s.phv.data.c32[0] = $urandom;
    s.phv.valid = {$urandom, $urandom, $urandom, $urandom};
    return s;
  endfunction

  // Run the arbiter and compare every cycle
  task automatic run(input int cycles);
    for (int c = 0; c < cycles; c++) begin
      bit reserved;
      int expected_pick;  // 0..2 source, 3 token, 4 empty
      bit [NUM_SOURCES-1:0] expected_pop;

      // Check the slot formed in the previous cycle
      #1;
      if (expected_known) begin
        check(slot == expected_slot, $sformatf(
              "cycle %0d slot kind %0d src %0d seq %0d, expected kind %0d src %0d seq %0d",
              cycle - 1,
              slot.kind,
              slot.meta.flags.src,
              slot.meta.seq,
              expected_slot.kind,
              expected_slot.meta.flags.src,
              expected_slot.meta.seq
              ));
      end

      // Retire what was taken at the last clock edge
      if (taken >= 0 && taken < NUM_SOURCES) head_valid[taken] = 1'b0;
      if (taken == 3) token_valid = 1'b0;
      taken = -1;

      // Offer heads, keeping an offered head until it is taken
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (!head_valid[s] && $urandom_range(99) < offer_rate[s]) begin
          head_valid[s] = 1'b1;
          head[s] = make_head(s, next_seq[s]);
        end
      end
      if (!token_valid && $urandom_range(99) < token_rate) begin
        token_valid = 1'b1;
        token = '0;
        token.stage = stage_t'($urandom_range(7));
        token.op = TOK_COUNTER_READ;
        token.tag = 8'($urandom);
        token.data[63:0] = {$urandom, $urandom};
      end
      maint_req = ($urandom_range(99) < maint_rate) ? MAX_STAGES'(1 << $urandom_range(7)) : '0;
      #1;

      // Reference choice
      reserved = (cycle % PERIOD) == PERIOD - 1;
      if (reserved && maint_req != '0) begin
        expected_pick = 4;
      end else if (reserved && token_valid) begin
        expected_pick = 3;
      end else if (reserved && head_valid[SRC_CPU]) begin
        expected_pick = SRC_CPU;
      end else if (head_valid[SRC_CH0] && head_valid[SRC_CH1]) begin
        expected_pick = last_was_ch1 ? SRC_CH0 : SRC_CH1;
      end else if (head_valid[SRC_CH0]) begin
        expected_pick = SRC_CH0;
      end else if (head_valid[SRC_CH1]) begin
        expected_pick = SRC_CH1;
      end else if (head_valid[SRC_CPU]) begin
        expected_pick = SRC_CPU;
      end else begin
        expected_pick = 4;
      end
      expected_pop = '0;
      if (expected_pick < NUM_SOURCES) expected_pop[expected_pick] = 1'b1;
      check(head_pop == expected_pop && token_pop == (expected_pick == 3), $sformatf(
            "cycle %0d pops %b token %0d, expected pick %0d",
            cycle,
            head_pop,
            token_pop,
            expected_pick
            ));

      // Expected slot for the next cycle
      expected_slot = '0;
      expected_slot.kind = SLOT_EMPTY;
      if (expected_pick < NUM_SOURCES) begin
        expected_slot = head[expected_pick];
        expected_slot.meta.timestamp = 32'(cycle);
        expected_slot.meta.next_table = bank_regs[head[expected_pick].meta.flags.epoch].first_table;
      end else if (expected_pick == 3) begin
        expected_slot.kind  = SLOT_TOKEN;
        expected_slot.token = token;
      end
      expected_known = 1;

      // Statistics and waits
      if (token_valid && expected_pick != 3) token_wait++;
      else token_wait = 0;
      if (token_wait > max_token_wait) max_token_wait = token_wait;
      if (head_valid[SRC_CPU] && expected_pick != SRC_CPU) cpu_wait++;
      else cpu_wait = 0;
      if (cpu_wait > max_cpu_wait) max_cpu_wait = cpu_wait;
      if (reserved && maint_req != '0) maint_slots++;
      if (expected_pick == 4) empty_slots++;
      if (expected_pick == SRC_CPU && reserved) stats_reserved_cpu++;

      // Retire what was taken
      if (expected_pick == SRC_CH0) last_was_ch1 = 0;
      if (expected_pick == SRC_CH1) last_was_ch1 = 1;
      if (expected_pick < NUM_SOURCES) begin
        served[expected_pick]++;
        next_seq[expected_pick]++;
      end
      if (expected_pick == 3) tokens_served++;
      taken = expected_pick;
      @(negedge clk);
      cycle++;
    end
  endtask

  task automatic set_rates(input int ch0, input int ch1, input int cpu, input int tok,
                           input int maint);
    offer_rate[SRC_CH0] = ch0;
    offer_rate[SRC_CH1] = ch1;
    offer_rate[SRC_CPU] = cpu;
    token_rate = tok;
    maint_rate = maint;
  endtask

  task automatic test_random();
    begin_test("random_against_reference");
    reset_all();
    bank_regs[0].first_table = 8'h10;
    bank_regs[1].first_table = 8'h21;
    for (int phase = 0; phase < 8; phase++) begin
      set_rates($urandom_range(100), $urandom_range(100), $urandom_range(100), $urandom_range(30),
                $urandom_range(20));
      run(1000);
    end
    $display("    served %0d/%0d/%0d packets, %0d tokens, %0d empty", served[0], served[1],
             served[2], tokens_served, empty_slots);
    end_test();
  endtask

  // Saturated channels and CPU: the CPU gets exactly the reserved slots
  task automatic test_fairness();
    begin_test("fairness_and_one_in_sixteen");
    reset_all();
    set_rates(100, 100, 100, 0, 0);
    run(1600);
    check(served[SRC_CPU] == 100, $sformatf("CPU got %0d of 1600 slots", served[SRC_CPU]));
    check(served[SRC_CH0] == 750 && served[SRC_CH1] == 750, $sformatf(
          "channels got %0d and %0d", served[SRC_CH0], served[SRC_CH1]));
    check(max_cpu_wait <= PERIOD - 1, $sformatf("CPU waited %0d cycles", max_cpu_wait));
    // One channel saturated, the other idle
    reset_all();
    set_rates(100, 0, 100, 0, 0);
    run(1600);
    check(served[SRC_CPU] == 100 && served[SRC_CH0] == 1500, $sformatf(
          "one channel: CPU %0d, channel %0d", served[SRC_CPU], served[SRC_CH0]));
    end_test();
  endtask

  // Tokens and maintenance take the reserved slot ahead of the CPU
  task automatic test_reserved_priority();
    begin_test("reserved_slot_priority");
    reset_all();
    set_rates(100, 100, 100, 100, 0);
    run(1600);
    check(tokens_served == 100 && served[SRC_CPU] == 0, $sformatf(
          "tokens %0d, CPU %0d", tokens_served, served[SRC_CPU]));
    check(max_token_wait <= PERIOD - 1, $sformatf("token waited %0d cycles", max_token_wait));
    reset_all();
    set_rates(100, 100, 0, 100, 100);
    run(1600);
    check(tokens_served == 0 && maint_slots == 100 && empty_slots == 100, $sformatf(
          "maintenance %0d, empty %0d, tokens %0d", maint_slots, empty_slots, tokens_served));
    // A waiting token is served within 16 cycles whatever the channels do
    reset_all();
    set_rates(100, 100, 100, 5, 0);
    run(4000);
    check(max_token_wait <= PERIOD - 1 && tokens_served > 0, $sformatf(
          "token waited %0d cycles, %0d served", max_token_wait, tokens_served));
    end_test();
  endtask

  // A CPU injecting back to back takes only reserved or idle slots
  task automatic test_cpu_starvation_rule();
    begin_test("cpu_starvation_rule");
    reset_all();
    set_rates(60, 60, 100, 0, 0);
    run(3200);
    check(served[SRC_CPU] >= 200, $sformatf("CPU got %0d slots", served[SRC_CPU]));
    check(max_cpu_wait <= PERIOD - 1, $sformatf("CPU waited %0d cycles", max_cpu_wait));
    reset_all();
    set_rates(0, 0, 100, 0, 0);
    run(320);
    check(served[SRC_CPU] == 320, $sformatf("idle channels: CPU got %0d of 320", served[SRC_CPU]));
    end_test();
  endtask

  initial begin
    repeat (2) @(negedge clk);
    test_random();
    test_fairness();
    test_reserved_priority();
    test_cpu_starvation_rule();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "pipe entry tests failed");
    $finish;
  end

  initial begin
    #100ms;
    $display("watchdog expired in %s", test_name);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "timeout");
  end

endmodule
