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
  int offer_rate [NUM_SOURCES];
  int token_rate;
  int maint_rate;

  // Side classes of the reference arbiter
  localparam int unsigned NUM_SIDE = 3;
  localparam int unsigned SIDE_CPU = 0;
  localparam int unsigned SIDE_TOKEN = 1;
  localparam int unsigned SIDE_MAINT = 2;
  localparam int unsigned MAX_SIDE_WAIT = 48;

  // Picks: 0 to 2 a source, then token, maintenance and empty
  localparam int PICK_TOKEN = 3;
  localparam int PICK_MAINT = 4;
  localparam int PICK_EMPTY = 5;

  // Reference arbiter state, written from the arbitration rules
  int cycle;
  bit last_was_ch1;
  int last_side;
  seq_t next_seq[NUM_SOURCES];
  int served[NUM_SOURCES];
  int tokens_served;
  int maint_slots;
  int empty_slots;
  int side_wait[NUM_SIDE];
  int max_side_wait[NUM_SIDE];
  int side_served[NUM_SIDE];
  slot_t expected_slot;
  bit expected_known;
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
    last_side = SIDE_MAINT;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      next_seq[s] = '0;
      served[s]   = 0;
    end
    for (int c = 0; c < NUM_SIDE; c++) begin
      side_wait[c] = 0;
      max_side_wait[c] = 0;
      side_served[c] = 0;
    end
    tokens_served = 0;
    maint_slots = 0;
    empty_slots = 0;
    expected_known = 0;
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
      bit side_slot;
      bit waiting[NUM_SIDE];
      int expected_pick;
      int side_pick;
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
      if (taken == PICK_TOKEN) token_valid = 1'b0;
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
      waiting[SIDE_CPU] = head_valid[SRC_CPU];
      waiting[SIDE_TOKEN] = token_valid;
      waiting[SIDE_MAINT] = (maint_req != '0);
      side_slot = (waiting[0] || waiting[1] || waiting[2]) &&
          (reserved || (!head_valid[SRC_CH0] && !head_valid[SRC_CH1]));
      side_pick = -1;
      if (side_slot) begin
        for (int k = 1; k <= NUM_SIDE; k++) begin
          if (side_pick < 0 && waiting[(last_side+k)%NUM_SIDE])
            side_pick = (last_side + k) % NUM_SIDE;
        end
        last_side = side_pick;
        case (side_pick)
          SIDE_CPU: expected_pick = SRC_CPU;
          SIDE_TOKEN: expected_pick = PICK_TOKEN;
          default: expected_pick = PICK_MAINT;
        endcase
      end else if (head_valid[SRC_CH0] && head_valid[SRC_CH1]) begin
        expected_pick = last_was_ch1 ? SRC_CH0 : SRC_CH1;
      end else if (head_valid[SRC_CH0]) begin
        expected_pick = SRC_CH0;
      end else if (head_valid[SRC_CH1]) begin
        expected_pick = SRC_CH1;
      end else begin
        expected_pick = PICK_EMPTY;
      end
      expected_pop = '0;
      if (expected_pick < NUM_SOURCES) expected_pop[expected_pick] = 1'b1;
      check(head_pop == expected_pop && token_pop == (expected_pick == PICK_TOKEN), $sformatf(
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
      end else if (expected_pick == PICK_TOKEN) begin
        expected_slot.kind  = SLOT_TOKEN;
        expected_slot.token = token;
      end
      expected_known = 1;

      // Longest wait of each side class, in cycles waited before its slot
      for (int k = 0; k < NUM_SIDE; k++) begin
        if (waiting[k] && side_pick == k) begin
          side_served[k]++;
          if (side_wait[k] > max_side_wait[k]) max_side_wait[k] = side_wait[k];
          side_wait[k] = 0;
        end else if (waiting[k]) begin
          side_wait[k]++;
          if (side_wait[k] > max_side_wait[k]) max_side_wait[k] = side_wait[k];
        end else begin
          side_wait[k] = 0;
        end
      end
      if (expected_pick == PICK_MAINT) maint_slots++;
      if (expected_pick == PICK_MAINT || expected_pick == PICK_EMPTY) empty_slots++;

      // Retire what was taken
      if (expected_pick == SRC_CH0) last_was_ch1 = 0;
      if (expected_pick == SRC_CH1) last_was_ch1 = 1;
      if (expected_pick < NUM_SOURCES) begin
        served[expected_pick]++;
        next_seq[expected_pick]++;
      end
      if (expected_pick == PICK_TOKEN) tokens_served++;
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

  function automatic string wait_summary();
    return $sformatf(
        "longest wait CPU %0d, token %0d, maintenance %0d cycles",
        max_side_wait[SIDE_CPU],
        max_side_wait[SIDE_TOKEN],
        max_side_wait[SIDE_MAINT]
    );
  endfunction

  task automatic check_wait_bound();
    for (int k = 0; k < NUM_SIDE; k++) begin
      check(max_side_wait[k] < MAX_SIDE_WAIT, $sformatf(
            "side class %0d waited %0d cycles", k, max_side_wait[k]));
    end
  endtask

  task automatic test_random();
    begin_test("spare_slots_against_reference");
    reset_all();
    bank_regs[0].first_table = 8'h10;
    bank_regs[1].first_table = 8'h21;
    for (int phase = 0; phase < 12; phase++) begin
      set_rates($urandom_range(100), $urandom_range(100), $urandom_range(100), $urandom_range(100),
                $urandom_range(100));
      run(1000);
    end
    check_wait_bound();
    $display("    served %0d/%0d/%0d packets, %0d tokens, %0d maintenance, %0d empty", served[0],
             served[1], served[2], tokens_served, maint_slots, empty_slots);
    $display("    %s", wait_summary());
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
    check(max_side_wait[SIDE_CPU] <= PERIOD - 1, $sformatf(
          "CPU waited %0d cycles", max_side_wait[SIDE_CPU]));
    // One channel saturated, the other idle
    reset_all();
    set_rates(100, 0, 100, 0, 0);
    run(1600);
    check(served[SRC_CPU] == 100 && served[SRC_CH0] == 1500, $sformatf(
          "one channel: CPU %0d, channel %0d", served[SRC_CPU], served[SRC_CH0]));
    end_test();
  endtask

  // Every side class waits while both channel heads are always ready
  task automatic test_side_saturated();
    int slots;
    begin_test("side_classes_saturated");
    reset_all();
    set_rates(100, 100, 100, 100, 100);
    slots = 4800;
    run(slots);
    $display(
        "    channels %0d and %0d of %0d slots (%0d.%02d%%), CPU %0d, token %0d, maintenance %0d",
        served[SRC_CH0], served[SRC_CH1], slots, 100 * (served[SRC_CH0] + served[SRC_CH1]) / slots,
        (10000 * (served[SRC_CH0] + served[SRC_CH1]) / slots) % 100, served[SRC_CPU],
        tokens_served, maint_slots);
    $display("    %s", wait_summary());
    check(served[SRC_CH0] + served[SRC_CH1] == slots * 15 / 16, "channels keep 15 slots in 16");
    check(served[SRC_CH0] == served[SRC_CH1], "channels share evenly");
    check(served[SRC_CPU] == slots / 48 && tokens_served == slots / 48 && maint_slots == slots / 48,
          "each side class gets one slot in 48");
    check_wait_bound();

    // Tokens and maintenance only: they alternate in the reserved slot
    reset_all();
    set_rates(100, 100, 0, 100, 100);
    run(1600);
    check(tokens_served == 50 && maint_slots == 50, $sformatf(
          "tokens %0d, maintenance %0d", tokens_served, maint_slots));
    check(max_side_wait[SIDE_TOKEN] < 2 * PERIOD, $sformatf(
          "token waited %0d cycles", max_side_wait[SIDE_TOKEN]));

    // A sparse token is served within 48 cycles whatever the others do
    reset_all();
    set_rates(100, 100, 100, 5, 100);
    run(8000);
    $display("    sparse tokens: %0d served, %s", tokens_served, wait_summary());
    check(tokens_served > 0, "no token served");
    check_wait_bound();
    end_test();
  endtask

  // Side classes rotate through the slots that no channel head takes
  task automatic test_spare_rotation();
    begin_test("spare_slots_rotate");
    reset_all();
    set_rates(0, 0, 100, 100, 100);
    run(300);
    check(served[SRC_CPU] == 100 && tokens_served == 100 && maint_slots == 100, $sformatf(
          "idle channels: CPU %0d, token %0d, maintenance %0d of 300",
          served[SRC_CPU],
          tokens_served,
          maint_slots
          ));
    check(
        max_side_wait[SIDE_CPU] <= 2 && max_side_wait[SIDE_TOKEN] <= 2 &&
              max_side_wait[SIDE_MAINT] <= 2,
        wait_summary());
    // Half-loaded channels leave spare slots that the side classes share
    reset_all();
    set_rates(40, 40, 100, 100, 100);
    run(4800);
    $display("    half load: channels %0d, CPU %0d, token %0d, maintenance %0d, %s",
             served[SRC_CH0] + served[SRC_CH1], served[SRC_CPU], tokens_served, maint_slots,
             wait_summary());
    check(served[SRC_CPU] > 4800 / 48 && tokens_served > 4800 / 48 && maint_slots > 4800 / 48,
          "side classes got spare slots");
    check_wait_bound();
    end_test();
  endtask

  // A CPU injecting back to back takes only reserved or idle slots
  task automatic test_cpu_starvation_rule();
    begin_test("cpu_starvation_rule");
    reset_all();
    set_rates(60, 60, 100, 0, 0);
    run(3200);
    check(served[SRC_CPU] >= 200, $sformatf("CPU got %0d slots", served[SRC_CPU]));
    check(max_side_wait[SIDE_CPU] <= PERIOD - 1, $sformatf(
          "CPU waited %0d cycles", max_side_wait[SIDE_CPU]));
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
    test_side_saturated();
    test_spare_rotation();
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
