// Ternary table testbench

module tb_ternary;
  import dtx_pkg::*;
  import dtx_lpm_pkg::*;

  localparam stage_t STAGE = 4'd2;
  localparam int unsigned LATENCY = TERNARY_LATENCY;
  localparam int unsigned TIMEOUT_CYCLES = 2000;
  localparam int unsigned BASE_KEYS = 8;

  typedef enum int {
    SLOT_IDLE,
    SLOT_LOOKUP,
    SLOT_WRITE,
    SLOT_READ
  } slot_e;

  // Expected outputs of one slot
  typedef struct {
    bit             lookup;
    bit             hit;
    action_id_t     action_id;
    action_data_t   action_data;
    int             index;
    bit             read;
    ternary_entry_t entry;
  } expect_t;

  logic                            clk;
  logic                            rst_n;
  logic                            lookup_valid;
  ternary_key_t                    lookup_key;
  epoch_t                          lookup_epoch;
  logic                            result_valid;
  logic                            hit;
  action_id_t                      action_id;
  action_data_t                    action_data;
  logic                            token_valid;
  token_t                          token;
  logic                            read_valid;
  logic         [TOKEN_DATA_W-1:0] read_data;
  logic                            init_done;

  dtx_ternary dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .stage_i       (STAGE),
      .lookup_valid_i(lookup_valid),
      .lookup_key_i  (lookup_key),
      .lookup_epoch_i(lookup_epoch),
      .result_valid_o(result_valid),
      .hit_o         (hit),
      .action_id_o   (action_id),
      .action_data_o (action_data),
      .token_valid_i (token_valid),
      .token_i       (token),
      .read_valid_o  (read_valid),
      .read_data_o   (read_data),
      .init_done_o   (init_done)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reference table, searched linearly
  ternary_entry_t model            [TERNARY_DEPTH];
  ternary_key_t   base_key         [    BASE_KEYS];
  expect_t        pending          [            $];
  int             errors = 0;
  int             checks = 0;
  int             tests_passed = 0;
  int             tests_failed = 0;

  function automatic ternary_key_t random_key();
    ternary_key_t key;
    for (int w = 0; w < TERNARY_KEY_W / 32; w++) begin
      key[32*w+:32] = $urandom();
    end
    return key;
  endfunction

  function automatic void search(input ternary_key_t key, input epoch_t epoch, output expect_t exp);
    exp = '{default: 0};
    exp.lookup = 1'b1;
    exp.index = -1;
    for (int i = 0; i < TERNARY_DEPTH; i++) begin
      if (model[i].valid && model[i].epoch_mask[epoch] &&
          ((key & model[i].care) == (model[i].value & model[i].care))) begin
        exp.hit = 1'b1;
        exp.action_id = model[i].action_id;
        exp.action_data = model[i].action_data;
        exp.index = i;
        return;
      end
    end
  endfunction

  function automatic void clear_model();
    for (int i = 0; i < TERNARY_DEPTH; i++) begin
      model[i] = '0;
    end
  endfunction

  // Compare the outputs with the oldest pending slot
  task automatic check_outputs();
    expect_t exp;
    exp = pending.pop_front();
    checks++;
    if (result_valid !== exp.lookup || read_valid !== exp.read) begin
      errors++;
      $display("ERROR %0t: result_valid %b (exp %b) read_valid %b (exp %b)", $time, result_valid,
               exp.lookup, read_valid, exp.read);
      return;
    end
    if (exp.lookup && (hit !== exp.hit || (exp.hit && (action_id !== exp.action_id ||
        action_data !== exp.action_data)))) begin
      errors++;
      $display("ERROR %0t: hit %b id %0d data %h, expected hit %b index %0d id %0d data %h", $time,
               hit, action_id, action_data, exp.hit, exp.index, exp.action_id, exp.action_data);
    end
    if (exp.read && (read_data !== TOKEN_DATA_W'(exp.entry))) begin
      errors++;
      $display("ERROR %0t: read data %h, expected %h", $time, read_data, TOKEN_DATA_W'(exp.entry));
    end
  endtask

  // Drive one slot for one cycle and predict its outputs
  task automatic slot(input slot_e kind, input ternary_key_t key = '0, input epoch_t epoch = 1'b0,
                      input int index = 0, input ternary_entry_t entry = '0);
    expect_t exp;
    @(negedge clk);
    if (pending.size() == LATENCY) begin
      check_outputs();
    end
    exp = '{default: 0};
    lookup_valid = 1'b0;
    token_valid = 1'b0;
    token = '0;
    case (kind)
      SLOT_LOOKUP: begin
        lookup_valid = 1'b1;
        lookup_key   = key;
        lookup_epoch = epoch;
        search(key, epoch, exp);
      end
      SLOT_WRITE: begin
        token_valid = 1'b1;
        token.stage = STAGE;
        token.op = TOK_TERNARY_WRITE;
        token.tag = 8'($urandom());
        token.addr = TOKEN_ADDR_W'(index);
        token.data = TOKEN_DATA_W'(entry);
        model[index] = entry;
      end
      SLOT_READ: begin
        token_valid = 1'b1;
        token.stage = STAGE;
        token.op = TOK_TERNARY_READ;
        token.addr = TOKEN_ADDR_W'(index);
        exp.read = 1'b1;
        exp.entry = model[index];
      end
      default: begin
        lookup_key = random_key();
      end
    endcase
    pending.push_back(exp);
  endtask

  task automatic drain();
    repeat (LATENCY + 1) slot(SLOT_IDLE);
  endtask

  // Apply reset, wait for the init and return the cycles it took
  task automatic reset_and_init(output int cycles);
    expect_t idle;
    idle = '{default: 0};
    @(negedge clk);
    rst_n = 1'b0;
    lookup_valid = 1'b0;
    token_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    clear_model();
    pending.delete();
    cycles = 0;
    while (!init_done && cycles < TIMEOUT_CYCLES) begin
      if (result_valid !== 1'b0 || read_valid !== 1'b0) begin
        errors++;
        $display("ERROR %0t: output valid during init", $time);
      end
      @(negedge clk);
      cycles++;
    end
    if (!init_done) begin
      errors++;
      $display("ERROR: init did not finish within %0d cycles", TIMEOUT_CYCLES);
    end
    repeat (LATENCY) pending.push_back(idle);
  endtask

  task automatic finish_test(input string name, input int start_errors);
    drain();
    if (errors == start_errors) begin
      tests_passed++;
      $display("PASS %s (%0d checks so far)", name, checks);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors)", name, errors - start_errors);
    end
  endtask

  function automatic ternary_entry_t make_entry(input ternary_key_t value, input ternary_key_t care,
                                                input logic [1:0] mask);
    ternary_entry_t entry;
    entry.valid = 1'b1;
    entry.epoch_mask = mask;
    entry.action_id = action_id_t'($urandom());
    entry.action_data = {$urandom(), $urandom()};
    entry.value = value;
    entry.care = care;
    return entry;
  endfunction

  // A key near one of the base keys, so that random entries overlap
  function automatic ternary_key_t near_key();
    ternary_key_t key;
    key = base_key[$urandom_range(BASE_KEYS-1)];
    for (int n = $urandom_range(3); n > 0; n--) begin
      key[$urandom_range(TERNARY_KEY_W-1)] ^= 1'b1;
    end
    return key;
  endfunction

  function automatic ternary_key_t random_care();
    ternary_key_t care;
    case ($urandom_range(
        3
    ))
      0: care = '0;
      1: care = random_key() & random_key() & random_key();
      2: care = random_key();
      default: care = '1;
    endcase
    return care;
  endfunction

  function automatic ternary_entry_t random_entry();
    ternary_entry_t entry;
    entry = make_entry(near_key(), random_care(), 2'($urandom()));
    entry.valid = ($urandom_range(7) != 0);
    if ($urandom_range(3) == 0) begin
      entry.value = random_key();
    end
    return entry;
  endfunction

  // Tests
  task automatic test_init();
    int start_errors = errors;
    int cycles;
    reset_and_init(cycles);
    $display("init took %0d cycles", cycles);
    if (cycles > TERNARY_INIT_CYCLES + 2) begin
      errors++;
      $display("ERROR: init took %0d cycles, limit %0d", cycles, TERNARY_INIT_CYCLES);
    end
    for (int i = 0; i < TERNARY_DEPTH; i++) begin
      slot(SLOT_READ, .index(i));
    end
    for (int i = 0; i < 64; i++) begin
      slot(SLOT_LOOKUP, random_key(), 1'($urandom()));
      slot(SLOT_LOOKUP, '0, 1'($urandom()));
    end
    finish_test("init", start_errors);
  endtask

  task automatic test_priority();
    int start_errors = errors;
    ternary_key_t key = random_key();
    int order[$];
    // Match everything in all 512 entries, then remove the winner one at a time
    for (int i = TERNARY_DEPTH - 1; i >= 0; i--) begin
      slot(SLOT_WRITE, .index(i), .entry(make_entry(random_key(), '0, 2'b11)));
    end
    for (int i = 0; i < TERNARY_DEPTH; i++) begin
      order.push_back(i);
    end
    order.shuffle();
    foreach (order[n]) begin
      slot(SLOT_LOOKUP, random_key(), 1'($urandom()));
      slot(SLOT_WRITE, .index(order[n]), .entry('0));
      slot(SLOT_LOOKUP, random_key(), 1'($urandom()));
    end
    // Overlapping entries at scattered indices for one key
    for (int round = 0; round < 200; round++) begin
      int index = $urandom_range(TERNARY_DEPTH - 1);
      ternary_key_t care = random_care();
      slot(SLOT_WRITE, .index(index),
           .entry(make_entry(key ^ (random_key() & ~care), care, 2'b11)));
      slot(SLOT_LOOKUP, key, 1'($urandom()));
      slot(SLOT_LOOKUP, key ^ (ternary_key_t'(1) << $urandom_range(TERNARY_KEY_W - 1)), 1'b0);
    end
    finish_test("priority", start_errors);
  endtask

  task automatic test_epoch();
    int start_errors = errors;
    ternary_key_t key = random_key();
    logic [1:0] masks[4] = '{2'b00, 2'b01, 2'b10, 2'b11};
    for (int i = 0; i < TERNARY_DEPTH; i++) begin
      slot(SLOT_WRITE, .index(i), .entry('0));
    end
    // Every order of the four masks over four consecutive entries
    for (int round = 0; round < 64; round++) begin
      int base = 4 * $urandom_range(TERNARY_DEPTH / 4 - 1);
      masks.shuffle();
      for (int e = 0; e < 4; e++) begin
        slot(SLOT_WRITE, .index(base + e), .entry(make_entry(key, '1, masks[e])));
      end
      slot(SLOT_LOOKUP, key, 1'b0);
      slot(SLOT_LOOKUP, key, 1'b1);
      slot(SLOT_LOOKUP, ~key, 1'b1);
      for (int e = 0; e < 4; e++) begin
        slot(SLOT_WRITE, .index(base + e), .entry('0));
      end
      slot(SLOT_LOOKUP, key, 1'b0);
      slot(SLOT_LOOKUP, key, 1'b1);
    end
    // Mask changes on one entry between back-to-back lookups
    for (int round = 0; round < 256; round++) begin
      slot(SLOT_WRITE, .index(7), .entry(make_entry(key, random_care(), 2'($urandom()))));
      slot(SLOT_LOOKUP, key, 1'($urandom()));
    end
    finish_test("epoch masks", start_errors);
  endtask

  task automatic test_back_to_back();
    int start_errors = errors;
    ternary_key_t key = random_key();
    for (int i = 0; i < TERNARY_DEPTH; i++) begin
      slot(SLOT_WRITE, .index(i), .entry('0));
    end
    slot(SLOT_WRITE, .index(300), .entry(make_entry(key, '1, 2'b11)));
    // Lookups immediately ahead of and behind each write of a better entry
    for (int round = 0; round < 500; round++) begin
      int index = $urandom_range(TERNARY_DEPTH - 1);
      bit valid = ($urandom_range(1) == 1);
      ternary_entry_t entry = make_entry(key, random_care(), 2'b11);
      entry.valid = valid;
      slot(SLOT_LOOKUP, key, 1'($urandom()));
      slot(SLOT_WRITE, .index(index), .entry(entry));
      slot(SLOT_LOOKUP, key, 1'($urandom()));
      slot(SLOT_READ, .index(index));
      slot(SLOT_LOOKUP, key, 1'($urandom()));
      if ($urandom_range(3) == 0) begin
        slot(SLOT_WRITE, .index(index), .entry('0));
      end
    end
    finish_test("back-to-back writes", start_errors);
  endtask

  task automatic test_random(input int cycles);
    int start_errors = errors;
    for (int i = 0; i < TERNARY_DEPTH; i++) begin
      slot(SLOT_WRITE, .index(i), .entry(random_entry()));
    end
    for (int n = 0; n < cycles; n++) begin
      int pick = $urandom_range(99);
      if (pick < 60) begin
        slot(SLOT_LOOKUP, ($urandom_range(7) == 0) ? random_key() : near_key(), 1'($urandom()));
      end else if (pick < 80) begin
        slot(SLOT_WRITE, .index($urandom_range(TERNARY_DEPTH - 1)), .entry(random_entry()));
      end else if (pick < 90) begin
        slot(SLOT_READ, .index($urandom_range(TERNARY_DEPTH - 1)));
      end else begin
        slot(SLOT_IDLE);
      end
      if (n % 10000 == 9999) begin
        $display("  random: %0d slots, %0d errors", n + 1, errors - start_errors);
      end
    end
    finish_test("random", start_errors);
  endtask

  task automatic test_reset_in_traffic();
    int start_errors = errors;
    int cycles;
    for (int n = 0; n < 200; n++) begin
      slot($urandom_range(1) ? SLOT_LOOKUP : SLOT_WRITE, near_key(), 1'($urandom()), $urandom_range(
           TERNARY_DEPTH - 1), random_entry());
    end
    // Reset with lookups and writes in flight, then use the table in the first cycle after init
    reset_and_init(cycles);
    slot(SLOT_LOOKUP, near_key(), 1'b0);
    slot(SLOT_READ, .index(0));
    slot(SLOT_WRITE, .index(0), .entry(make_entry('0, '0, 2'b11)));
    slot(SLOT_LOOKUP, near_key(), 1'b1);
    for (int n = 0; n < 2000; n++) begin
      slot($urandom_range(1) ? SLOT_LOOKUP : SLOT_WRITE, near_key(), 1'($urandom()), $urandom_range(
           TERNARY_DEPTH - 1), random_entry());
    end
    finish_test("reset in traffic", start_errors);
  endtask

  initial begin
    int seed = 1;
    int random_cycles = 60000;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", random_cycles));
    void'($urandom(seed));
    $display("tb_ternary: seed %0d", seed);
    for (int b = 0; b < BASE_KEYS; b++) begin
      base_key[b] = random_key();
    end
    rst_n = 1'b0;
    lookup_valid = 1'b0;
    lookup_key = '0;
    lookup_epoch = 1'b0;
    token_valid = 1'b0;
    token = '0;

    test_init();
    test_priority();
    test_epoch();
    test_back_to_back();
    test_random(random_cycles);
    test_reset_in_traffic();

    $display("%0d checks", checks);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) begin
      $fatal(1, "tb_ternary failed");
    end
    $finish;
  end

endmodule
