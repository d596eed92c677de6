// Stage hash unit testbench

module tb_hash;
  import dtx_pkg::*;

  localparam stage_t STAGE = 4'd2;
  localparam int unsigned LATENCY = 2;

  logic                                    clk;
  logic                                    rst_n;
  cfg_write_t                              cfg_write;
  logic                                    pipe_valid;
  key_t                                    pipe_key;
  epoch_t                                  pipe_epoch;
  logic       [NUM_HASHES-1:0][HASH_W-1:0] pipe_hash;
  logic                                    engine_valid;
  key_t                                    engine_key;
  epoch_t                                  engine_epoch;
  logic       [NUM_HASHES-1:0][HASH_W-1:0] engine_hash;
  logic                                    busy;
  logic                                    banks_differ;
  logic                                    init_done;

  dtx_stage_hash dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .stage_i       (STAGE),
      .cfg_write_i   (cfg_write),
      .pipe_valid_i  (pipe_valid),
      .pipe_key_i    (pipe_key),
      .pipe_epoch_i  (pipe_epoch),
      .pipe_hash_o   (pipe_hash),
      .engine_valid_i(engine_valid),
      .engine_key_i  (engine_key),
      .engine_epoch_i(engine_epoch),
      .engine_hash_o (engine_hash),
      .busy_o        (busy),
      .banks_differ_o(banks_differ),
      .init_done_o   (init_done)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reference configuration, updated when a write is driven
  hash_cfg_t model_cfg        [2] [NUM_HASHES];
  // A bank is settled once the constant engine has finished after its last write
  logic      settled          [2];

  int        tests_passed = 0;
  int        tests_failed = 0;
  int        errors = 0;
  int        checks = 0;

  typedef struct {
    logic                              check;
    logic [NUM_HASHES-1:0][HASH_W-1:0] expected;
    key_t                              key;
    epoch_t                            epoch;
  } expect_t;

  expect_t pipe_expect[$];
  expect_t engine_expect[$];
  logic    pipe_valid_delay[LATENCY];
  logic    engine_valid_delay[LATENCY];

  // Compute the CRC bit by bit, message bit 511 first
  function automatic logic [HASH_W-1:0] crc_serial(key_t key, logic [KEY_BYTES-1:0] mask,
                                                   logic [HASH_W-1:0] polynomial);
    logic [HASH_W-1:0] crc;
    key_t              message;
    message = '0;
    for (int i = 0; i < KEY_BYTES; i++) begin
      if (mask[i]) message[KEY_W-1-8*i-:8] = key[KEY_W-1-8*i-:8];
    end
    crc = '0;
    for (int b = KEY_W - 1; b >= 0; b--) begin
      logic feedback;
      feedback = crc[HASH_W-1] ^ message[b];
      crc = {crc[HASH_W-2:0], 1'b0};
      if (feedback) crc = crc ^ polynomial;
    end
    return crc;
  endfunction

  function automatic logic [NUM_HASHES-1:0][HASH_W-1:0] expected_hashes(key_t key, epoch_t epoch);
    logic [NUM_HASHES-1:0][HASH_W-1:0] result;
    for (int h = 0; h < NUM_HASHES; h++) begin
      result[h] = crc_serial(key, model_cfg[epoch][h].byte_mask, model_cfg[epoch][h].polynomial);
    end
    return result;
  endfunction

  function automatic key_t random_key();
    key_t key;
    for (int i = 0; i < KEY_W / 32; i++) key[32*i+:32] = $urandom();
    return key;
  endfunction

  function automatic logic [KEY_BYTES-1:0] random_mask();
    logic [KEY_BYTES-1:0] mask;
    mask = {$urandom(), $urandom()};
    case ($urandom_range(
        0, 3
    ))
      0: mask = '1;
      1: mask = {{(KEY_BYTES - 16) {1'b0}}, 16'hFFFF} << (KEY_BYTES - 16);
      default: ;
    endcase
    return mask;
  endfunction

  // Compare results two cycles after each valid input
  always @(posedge clk) begin
    if (rst_n) begin
      if (pipe_valid_delay[LATENCY-1] && pipe_expect.size() == 0) begin
        errors++;
        $display("  ERROR pipe hash valid with nothing expected");
      end else if (pipe_valid_delay[LATENCY-1]) begin
        expect_t e;
        e = pipe_expect.pop_front();
        if (e.check) begin
          checks++;
          if (pipe_hash !== e.expected) begin
            errors++;
            if (errors < 10)
              $display(
                  "  ERROR pipe epoch %0d key %h: got %h expected %h",
                  e.epoch,
                  e.key,
                  pipe_hash,
                  e.expected
              );
          end
        end
      end
      if (engine_valid_delay[LATENCY-1] && engine_expect.size() == 0) begin
        errors++;
        $display("  ERROR engine hash valid with nothing expected");
      end else if (engine_valid_delay[LATENCY-1]) begin
        expect_t e;
        e = engine_expect.pop_front();
        if (e.check) begin
          checks++;
          if (engine_hash !== e.expected) begin
            errors++;
            if (errors < 10)
              $display(
                  "  ERROR engine epoch %0d key %h: got %h expected %h",
                  e.epoch,
                  e.key,
                  engine_hash,
                  e.expected
              );
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    pipe_valid_delay[0]   <= pipe_valid;
    engine_valid_delay[0] <= engine_valid;
    for (int i = 1; i < LATENCY; i++) begin
      pipe_valid_delay[i]   <= pipe_valid_delay[i-1];
      engine_valid_delay[i] <= engine_valid_delay[i-1];
    end
  end

  // Drive one cycle of random keys on both ports, inputs change on the falling edge
  task automatic drive_keys(input int pipe_bank = -1, input int engine_bank = -1);
    expect_t e;
    @(negedge clk);
    cfg_write.valid = 1'b0;
    pipe_valid = ($urandom_range(0, 3) != 0);
    engine_valid = ($urandom_range(0, 1) != 0);
    e.key = random_key();
    e.epoch = (pipe_bank < 0) ? epoch_t'($urandom_range(0, 1)) : epoch_t'(pipe_bank);
    pipe_key = e.key;
    pipe_epoch = e.epoch;
    if (pipe_valid) begin
      e.expected = expected_hashes(e.key, e.epoch);
      e.check = settled[e.epoch];
      pipe_expect.push_back(e);
    end
    e.key = '0;
    e.key[KEY_W-1-:EXACT_KEY_W] = {$urandom(), $urandom(), $urandom(), $urandom()};
    e.epoch = (engine_bank < 0) ? epoch_t'($urandom_range(0, 1)) : epoch_t'(engine_bank);
    engine_key = e.key;
    engine_epoch = e.epoch;
    if (engine_valid) begin
      e.expected = expected_hashes(e.key, e.epoch);
      e.check = settled[e.epoch];
      engine_expect.push_back(e);
    end
  endtask

  // Write one hash configuration to one bank
  task automatic write_cfg(int bank, int hash, logic [HASH_W-1:0] polynomial,
                           logic [KEY_BYTES-1:0] mask);
    hash_cfg_t cfg;
    @(negedge clk);
    pipe_valid = 1'b0;
    engine_valid = 1'b0;
    cfg.polynomial = polynomial;
    cfg.byte_mask = mask;
    cfg_write = '0;
    cfg_write.valid = 1'b1;
    cfg_write.bank = bank[0];
    cfg_write.target = CFG_HASH;
    cfg_write.stage = STAGE;
    cfg_write.index = CFG_INDEX_W'(hash);
    cfg_write.data = CFG_DATA_W'(cfg);
    model_cfg[bank][hash] = cfg;
    settled[bank] = 1'b0;
  endtask

  task automatic idle_cycle();
    @(negedge clk);
    cfg_write.valid = 1'b0;
    pipe_valid = 1'b0;
    engine_valid = 1'b0;
  endtask

  task automatic wait_settled(int limit = 20000);
    int cycles = 0;
    idle_cycle();
    while (busy && cycles < limit) begin
      idle_cycle();
      cycles++;
    end
    if (busy) begin
      errors++;
      $display("  ERROR constant engine still busy after %0d cycles", limit);
    end
    settled[0] = 1'b1;
    settled[1] = 1'b1;
  endtask

  task automatic finish_test(string name);
    repeat (LATENCY + 2) idle_cycle();
    if (errors == 0) begin
      tests_passed++;
      $display("PASS %s (%0d compares)", name, checks);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors in %0d compares)", name, errors, checks);
    end
    errors = 0;
    checks = 0;
  endtask

  // Program both banks, then hash random keys
  task automatic test_polynomials(string name, logic [HASH_W-1:0] fixed[NUM_HASHES], int rounds);
    for (int round = 0; round < rounds; round++) begin
      for (int b = 0; b < 2; b++) begin
        for (int h = 0; h < NUM_HASHES; h++) begin
          logic [HASH_W-1:0] polynomial;
          polynomial = (round == 0) ? fixed[(h+b)%NUM_HASHES] : $urandom();
          write_cfg(b, h, polynomial, random_mask());
          idle_cycle();
        end
      end
      wait_settled();
      repeat (300) drive_keys();
    end
    finish_test(name);
  endtask

  // Write the shadow bank while the other bank hashes every cycle
  task automatic test_write_under_traffic();
    logic [HASH_W-1:0] polynomial;
    for (int round = 0; round < 4; round++) begin
      int shadow;
      int cycles;
      shadow = round % 2;
      for (int h = 0; h < NUM_HASHES; h++) begin
        write_cfg(shadow, h, $urandom(), random_mask());
        pipe_valid = 1'b1;
        pipe_key   = random_key();
        pipe_epoch = epoch_t'(1 - shadow);
        begin
          expect_t e;
          e.key = pipe_key;
          e.epoch = pipe_epoch;
          e.expected = expected_hashes(e.key, e.epoch);
          e.check = 1'b1;
          pipe_expect.push_back(e);
        end
        engine_valid = 1'b0;
        drive_keys(1 - shadow, 1 - shadow);
      end
      // Check that busy and the bank difference are visible at once
      @(posedge clk);
      if (!busy || !banks_differ) begin
        errors++;
        $display("  ERROR busy %0b banks_differ %0b after a shadow write", busy, banks_differ);
      end
      cycles = 0;
      while (busy && cycles < 5000) begin
        drive_keys(1 - shadow, 1 - shadow);
        cycles++;
      end
      settled[shadow] = 1'b1;
      // Hash the new bank in the first cycle after busy falls
      repeat (50) drive_keys(shadow, shadow);
      repeat (50) drive_keys();
    end
    finish_test("write_under_traffic");
  endtask

  // Make the banks equal, then differ in one mask bit
  task automatic test_banks_differ();
    logic [KEY_BYTES-1:0] mask;
    for (int h = 0; h < NUM_HASHES; h++) begin
      mask = random_mask();
      polynomial_pair(h, mask);
    end
    wait_settled();
    repeat (2) idle_cycle();
    if (banks_differ) begin
      errors++;
      $display("  ERROR banks_differ set for equal banks");
    end
    write_cfg(1, 3, model_cfg[1][3].polynomial, model_cfg[1][3].byte_mask ^ 64'h1);
    idle_cycle();
    wait_settled();
    repeat (2) idle_cycle();
    if (!banks_differ) begin
      errors++;
      $display("  ERROR banks_differ clear for different masks");
    end
    repeat (200) drive_keys();
    finish_test("banks_differ");
  endtask

  task automatic polynomial_pair(int h, logic [KEY_BYTES-1:0] mask);
    logic [HASH_W-1:0] polynomial;
    polynomial = $urandom();
    write_cfg(0, h, polynomial, mask);
    idle_cycle();
    write_cfg(1, h, polynomial, mask);
    idle_cycle();
  endtask

  logic [HASH_W-1:0] standard[NUM_HASHES];

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_hash seed %0d", seed);

    rst_n        = 1'b0;
    cfg_write    = '0;
    pipe_valid   = 1'b0;
    engine_valid = 1'b0;
    pipe_key     = '0;
    engine_key   = '0;
    pipe_epoch   = 1'b0;
    engine_epoch = 1'b0;
    for (int b = 0; b < 2; b++) begin
      settled[b] = 1'b1;
      for (int h = 0; h < NUM_HASHES; h++) model_cfg[b][h] = '0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Hash with the reset configuration
    repeat (20) drive_keys();
    if (!init_done) begin
      errors++;
      $display("  ERROR init_done low after reset");
    end
    finish_test("reset_config");

    standard = '{32'h04C11DB7, 32'h1EDC6F41, 32'h741B8CD7, 32'h814141AB};
    test_polynomials("crc32_crc32c_koopman_q", standard, 1);
    test_polynomials("random_polynomials", standard, 12);
    test_write_under_traffic();
    test_banks_differ();

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "tb_hash failed");
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #50ms;
    $display("TIMEOUT");
    $display("%0d passed, %0d failed", tests_passed, tests_failed + 1);
    $fatal(1, "tb_hash timeout");
  end

endmodule
