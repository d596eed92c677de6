// Exact-match table and insertion engine testbench

module tb_exact;
  import dtx_pkg::*;

  localparam stage_t STAGE = 4'd3;
  localparam int unsigned LOOKUP_LATENCY = 3;
  localparam int unsigned RESERVED_PERIOD = 16;
  localparam int unsigned TABLE_ENTRIES = EXACT_WAYS * EXACT_WAY_DEPTH;

  logic                                        clk;
  logic                                        rst_n;

  // Hash unit
  cfg_write_t                                  cfg_write;
  logic                                        pipe_valid;
  key_t                                        pipe_key;
  epoch_t                                      pipe_epoch;
  logic         [  NUM_HASHES-1:0][HASH_W-1:0] pipe_hash;
  logic                                        engine_valid;
  key_t                                        engine_key;
  epoch_t                                      engine_epoch;
  logic         [  NUM_HASHES-1:0][HASH_W-1:0] engine_hash;
  logic                                        hash_busy;
  logic                                        banks_differ;
  logic                                        hash_init_done;

  // Exact table
  logic                                        lookup_valid;
  logic         [ EXACT_KEY_W-1:0]             lookup_key;
  epoch_t                                      lookup_epoch;
  logic                                        result_valid;
  logic                                        hit;
  action_id_t                                  action_id;
  action_data_t                                action_data;
  logic                                        token_valid;
  token_t                                      token;
  logic                                        read_valid;
  logic         [TOKEN_DATA_W-1:0]             read_data;
  logic                                        maint_req;
  logic                                        command_done;
  response_t                                   response;
  logic                                        response_ready;
  logic         [             1:0]             live;
  logic                                        exact_busy;
  logic                                        init_done;

  dtx_stage_hash u_hash (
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
      .busy_o        (hash_busy),
      .banks_differ_o(banks_differ),
      .init_done_o   (hash_init_done)
  );

  dtx_exact_match dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .stage_i         (STAGE),
      .lookup_valid_i  (lookup_valid),
      .lookup_key_i    (lookup_key),
      .lookup_epoch_i  (lookup_epoch),
      .lookup_hash_i   (pipe_hash),
      .result_valid_o  (result_valid),
      .hit_o           (hit),
      .action_id_o     (action_id),
      .action_data_o   (action_data),
      .token_valid_i   (token_valid),
      .token_i         (token),
      .read_valid_o    (read_valid),
      .read_data_o     (read_data),
      .engine_valid_o  (engine_valid),
      .engine_key_o    (engine_key),
      .engine_epoch_o  (engine_epoch),
      .engine_hash_i   (engine_hash),
      .banks_differ_i  (banks_differ),
      .maint_req_o     (maint_req),
      .command_done_o  (command_done),
      .response_o      (response),
      .response_ready_i(response_ready),
      .live_o          (live),
      .busy_o          (exact_busy),
      .init_done_o     (init_done)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------------------------
  // Reference hash and golden table
  // ---------------------------------------------------------------------------------------------

  hash_cfg_t model_cfg[2][NUM_HASHES];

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

  function automatic logic [EXACT_INDEX_W-1:0] position(logic [EXACT_KEY_W-1:0] key, int bank,
                                                        int way);
    return crc_serial(
        {key, {(KEY_W - EXACT_KEY_W) {1'b0}}},
        model_cfg[bank][way].byte_mask,
        model_cfg[bank][way].polynomial
    ) & 32'h7FF;
  endfunction

  function automatic logic model_banks_differ();
    for (int h = 0; h < NUM_HASHES; h++) begin
      if (model_cfg[0][h] != model_cfg[1][h]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Entries per key, built from commands and statuses only
  exact_entry_t golden[logic [EXACT_KEY_W-1:0]][$];
  logic [EXACT_KEY_W-1:0] key_list[$];
  logic [EXACT_KEY_W-1:0] live_keys[$];
  int pending_keys[logic [EXACT_KEY_W-1:0]];
  token_t pending_commands[$];
  int ways_used;
  int stash_used;

  function automatic logic golden_lookup(logic [EXACT_KEY_W-1:0] key, epoch_t epoch,
                                         output exact_entry_t found);
    found = '0;
    if (!golden.exists(key)) return 1'b0;
    foreach (golden[key][i]) begin
      if (golden[key][i].epoch_mask[epoch]) begin
        found = golden[key][i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int golden_overlap(logic [EXACT_KEY_W-1:0] key, logic [1:0] mask);
    int count = 0;
    if (!golden.exists(key)) return 0;
    foreach (golden[key][i]) begin
      if ((golden[key][i].epoch_mask & mask) != 0) count++;
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Scoreboard counters
  // ---------------------------------------------------------------------------------------------

  int tests_passed = 0;
  int tests_failed = 0;
  int errors = 0;
  int lookups_checked = 0;
  int lookups_uncertain = 0;
  int status_count[status_e];
  status_e last_status;
  int first_stash_entries = -1;
  int first_full_entries = -1;
  int engine_writes = 0;
  int delete_returns = 0;
  int refill_returns = 0;
  int abandons = 0;

  // Stop a run that no longer makes progress, at about three times the cycles of a passing run
  localparam longint unsigned WATCHDOG_CYCLES = 64'd20_000_000;
  longint unsigned watchdog_count = 0;

  always @(posedge clk) begin
    watchdog_count <= watchdog_count + 1;
    if (watchdog_count == WATCHDOG_CYCLES) begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_exact: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  task automatic error(string message);
    errors++;
    if (errors <= 12) $display("  ERROR @%0t %s", $time, message);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Slot driver: positions 1 to 3 of the stage
  // ---------------------------------------------------------------------------------------------

  typedef enum int {
    KIND_EMPTY,
    KIND_LOOKUP,
    KIND_TOKEN
  } kind_e;

  typedef struct {
    kind_e                  kind;
    logic [EXACT_KEY_W-1:0] key;
    epoch_t                 epoch;
    token_t                 token;
  } slot_t;

  typedef struct {
    logic                   check;
    logic                   hit;
    action_id_t             action_id;
    action_data_t           action_data;
    logic [EXACT_KEY_W-1:0] key;
  } expect_t;

  // Slots after the hash input (position 1), at positions 2 and 3
  slot_t                      position1_q;
  slot_t                      position2;
  slot_t                      position3;
  expect_t                    lookup_expect   [$];
  logic    [TOKEN_ADDR_W-1:0] read_expect     [$];
  logic    [TOKEN_DATA_W-1:0] read_results    [logic [TOKEN_ADDR_W-1:0]];
  logic    [TOKEN_ADDR_W-1:0] read_log_addr   [$];
  logic    [TOKEN_DATA_W-1:0] read_log_data   [$];
  token_t                     token_queue     [$];
  int                         credits;
  int                         cycle;
  logic                       driver_on;

  // Traffic knobs
  int                         lookup_percent;
  logic                       full_rate;
  int                         hot_key_percent;
  logic    [ EXACT_KEY_W-1:0] hot_key;
  int                         ready_percent;
  logic                       forced_lookup;
  // Rotate the reserved slot between tokens and maintenance when both wait
  logic                       rotate_reserved;
  logic                       maintenance_turn;
  logic    [ EXACT_KEY_W-1:0] forced_key;
  epoch_t                     forced_epoch;
  // Lookups recorded for one key, in slot order
  logic                       watch_on;
  logic    [ EXACT_KEY_W-1:0] watch_key;
  logic                       watch_hits      [$];

  function automatic logic [EXACT_KEY_W-1:0] random_key();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic logic [EXACT_KEY_W-1:0] lookup_key_choice();
    if (hot_key_percent > 0 && $urandom_range(0, 99) < hot_key_percent) return hot_key;
    if (key_list.size() > 0 && $urandom_range(0, 99) < 75) begin
      return key_list[$urandom_range(0, key_list.size()-1)];
    end
    return random_key();
  endfunction

  function automatic slot_t next_slot();
    slot_t slot;
    logic  token_ready;
    logic  reserved;
    slot.kind = KIND_EMPTY;
    slot.key = '0;
    slot.epoch = 1'b0;
    slot.token = '0;
    token_ready = (token_queue.size() > 0) && (!token_is_command(token_queue[0].op) || credits > 0);
    reserved = full_rate && (cycle % RESERVED_PERIOD == RESERVED_PERIOD - 1);
    if (forced_lookup) begin
      slot.kind  = KIND_LOOKUP;
      slot.key   = forced_key;
      slot.epoch = forced_epoch;
      return slot;
    end
    if (reserved && rotate_reserved) begin
      maintenance_turn = !maintenance_turn;
      if (maint_req && (!token_ready || maintenance_turn)) return slot;
      if (token_ready) slot.kind = KIND_TOKEN;
      else slot.kind = KIND_LOOKUP;
    end else if (reserved) begin
      if (maint_req) return slot;
      if (token_ready) slot.kind = KIND_TOKEN;
      else slot.kind = KIND_LOOKUP;
    end else if (full_rate || $urandom_range(0, 99) < lookup_percent) begin
      slot.kind = KIND_LOOKUP;
    end else if (token_ready) begin
      slot.kind = KIND_TOKEN;
    end
    if (slot.kind == KIND_LOOKUP) begin
      slot.key   = lookup_key_choice();
      slot.epoch = epoch_t'($urandom_range(0, 1));
    end else if (slot.kind == KIND_TOKEN) begin
      slot.token = token_queue.pop_front();
    end
    return slot;
  endfunction

  // Classify a lookup reaching position 3 against the golden table
  function automatic expect_t lookup_expectation(slot_t slot);
    expect_t      e;
    exact_entry_t found;
    e.key = slot.key;
    e.check = !pending_keys.exists(slot.key);
    e.hit = golden_lookup(slot.key, slot.epoch, found);
    e.action_id = found.action_id;
    e.action_data = found.action_data;
    return e;
  endfunction

  always @(negedge clk) begin
    if (!rst_n || !driver_on) begin
      position1_q = '{kind: KIND_EMPTY, key: '0, epoch: 1'b0, token: '0};
      position2 = position1_q;
      position3 = position1_q;
      pipe_valid = 1'b0;
      lookup_valid = 1'b0;
      token_valid = 1'b0;
      response_ready = 1'b0;
      cycle = 0;
    end else begin
      slot_t position1;
      position3 = position2;
      position2 = position1_q;
      if (init_done && !cfg_write.valid) position1 = next_slot();
      else position1 = '{kind: KIND_EMPTY, key: '0, epoch: 1'b0, token: '0};
      position1_q = position1;
      cycle++;

      // Position 1: the hash input
      pipe_valid = (position1.kind == KIND_LOOKUP);
      pipe_key   = {position1.key, {(KEY_W - EXACT_KEY_W) {1'b0}}};
      pipe_epoch = position1.epoch;
      if (position1.kind == KIND_TOKEN && token_is_command(position1.token.op)) begin
        credits--;
        pending_commands.push_back(position1.token);
        begin
          exact_entry_t entry;
          entry = exact_entry_t'(position1.token.data[$bits(exact_entry_t)-1:0]);
          if (pending_keys.exists(entry.key)) pending_keys[entry.key]++;
          else pending_keys[entry.key] = 1;
        end
      end

      // Position 3: the table
      lookup_valid = (position3.kind == KIND_LOOKUP);
      lookup_key = position3.key;
      lookup_epoch = position3.epoch;
      token_valid = (position3.kind == KIND_TOKEN);
      token = position3.token;
      if (position3.kind == KIND_LOOKUP) begin
        lookup_expect.push_back(lookup_expectation(position3));
      end
      if (position3.kind == KIND_TOKEN && position3.token.op == TOK_EXACT_READ) begin
        read_expect.push_back(position3.token.addr);
      end
      response_ready = ($urandom_range(0, 99) < ready_percent);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------------------------

  task automatic take_response(response_t r);
    token_t       command;
    exact_entry_t entry;
    status_e      status;
    int           overlap;
    logic         banks_equal;
    if (pending_commands.size() == 0) begin
      error("response without a command");
      return;
    end
    command = pending_commands.pop_front();
    entry   = exact_entry_t'(command.data[$bits(exact_entry_t)-1:0]);
    status  = r.status;
    last_status = status;
    status_count[status]++;
    if (r.tag != command.tag || r.stage != STAGE) begin
      error($sformatf("response tag %0d stage %0d, expected tag %0d", r.tag, r.stage, command.tag));
    end
    overlap = golden_overlap(entry.key, entry.epoch_mask);
    banks_equal = !model_banks_differ();
    case (command.op)
      TOK_EXACT_INSERT: begin
        if (entry.epoch_mask == 2'b00) begin
          if (status != STATUS_BAD_COMMAND)
            error($sformatf("insert mask 0 gave %s", status.name()));
        end else if (entry.epoch_mask == 2'b11 && !banks_equal) begin
          if (status != STATUS_HASH_MISMATCH)
            error($sformatf("insert mask 11 with different banks gave %s", status.name()));
        end else if (overlap != 0) begin
          if (status != STATUS_EXISTS)
            error($sformatf("insert of a present key gave %s", status.name()));
        end else if (status == STATUS_OK || status == STATUS_STASHED) begin
          golden[entry.key].push_back(entry);
          key_list.push_back(entry.key);
          live_keys.push_back(entry.key);
          if (status == STATUS_OK) ways_used++;
          else stash_used++;
          if (status == STATUS_STASHED && first_stash_entries < 0) first_stash_entries = ways_used;
        end else if (status == STATUS_FULL) begin
          if (first_full_entries < 0) first_full_entries = ways_used;
          if (stash_used < EXACT_STASH) error("FULL with a free stash entry");
        end else begin
          error($sformatf("insert gave %s", status.name()));
        end
      end
      TOK_EXACT_DELETE, TOK_EXACT_MODIFY: begin
        if (entry.epoch_mask == 2'b11 && !banks_equal) begin
          if (status != STATUS_HASH_MISMATCH)
            error($sformatf(
                  "%s mask 11 with different banks gave %s", command.op.name(), status.name()));
        end else if (overlap == 0) begin
          if (status != STATUS_NOT_FOUND)
            error($sformatf("%s of an absent key gave %s", command.op.name(), status.name()));
        end else if (status != STATUS_OK) begin
          error($sformatf("%s of a present key gave %s", command.op.name(), status.name()));
        end else begin
          exact_entry_t kept[$];
          foreach (golden[entry.key][i]) begin
            if ((golden[entry.key][i].epoch_mask & entry.epoch_mask) == 0) begin
              kept.push_back(golden[entry.key][i]);
            end
          end
          if (command.op == TOK_EXACT_MODIFY) kept.push_back(entry);
          golden[entry.key] = kept;
        end
      end
      default: error("unexpected command");
    endcase
    pending_keys[entry.key]--;
    if (pending_keys[entry.key] == 0) pending_keys.delete(entry.key);
  endtask

  always @(posedge clk) begin
    if (rst_n && driver_on) begin
      if (result_valid) begin
        expect_t e;
        if (lookup_expect.size() == 0) begin
          error("lookup result without a lookup");
        end else begin
          e = lookup_expect.pop_front();
          if (watch_on && e.key == watch_key) watch_hits.push_back(hit);
          if (!e.check) begin
            lookups_uncertain++;
          end else begin
            lookups_checked++;
            if (hit !== e.hit || (e.hit && (action_id !== e.action_id ||
                                            action_data !== e.action_data))) begin
              error($sformatf(
                    "lookup %h: hit %0b data %h, expected hit %0b data %h",
                    e.key,
                    hit,
                    action_data,
                    e.hit,
                    e.action_data
                    ));
            end
          end
        end
      end
      if (read_valid) begin
        if (read_expect.size() == 0) error("read data without a read token");
        else begin
          read_log_addr.push_back(read_expect[0]);
          read_log_data.push_back(read_data);
          read_results[read_expect.pop_front()] = read_data;
        end
      end
      if (command_done) credits++;
      if (dut.engine_grant && dut.engine_write && (|dut.engine_request)) engine_writes++;
      if (dut.u_insert.abandon) abandons++;
      if (dut.u_insert.stash_return) begin
        if (dut.u_insert.refill_q) refill_returns++;
        else delete_returns++;
      end
      if (response.valid && response_ready) take_response(response);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------------------------

  int next_tag = 0;

  function automatic token_t make_command(token_op_e op, logic [EXACT_KEY_W-1:0] key,
                                          logic [1:0] mask);
    token_t       t;
    exact_entry_t entry;
    entry.key = key;
    entry.epoch_mask = mask;
    entry.action_id = action_id_t'($urandom());
    entry.action_data = {$urandom(), $urandom()};
    t = '0;
    t.stage = STAGE;
    t.op = op;
    t.tag = TAG_W'(next_tag);
    next_tag++;
    t.data = TOKEN_DATA_W'(entry);
    return t;
  endfunction

  function automatic token_t make_read(int way, int index);
    token_t t;
    t = '0;
    t.stage = STAGE;
    t.op = TOK_EXACT_READ;
    t.tag = TAG_W'(next_tag);
    next_tag++;
    t.addr = TOKEN_ADDR_W'((way << EXACT_INDEX_W) | index);
    return t;
  endfunction

  task automatic write_hash(int bank, int hash, logic [HASH_W-1:0] polynomial,
                            logic [KEY_BYTES-1:0] mask);
    hash_cfg_t cfg;
    @(negedge clk);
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
    @(negedge clk);
    cfg_write.valid = 1'b0;
  endtask

  logic [HASH_W-1:0] standard[NUM_HASHES];

  task automatic program_hashes(logic [KEY_BYTES-1:0] mask = {48'h0, 16'hFFFF});
    for (int b = 0; b < 2; b++) begin
      for (int h = 0; h < NUM_HASHES; h++) write_hash(b, h, standard[h], mask);
    end
    do @(negedge clk); while (hash_busy);
    repeat (2) @(negedge clk);
  endtask

  task automatic wait_quiet(int limit = 2000000);
    int cycles = 0;
    while ((token_queue.size() > 0 || pending_commands.size() > 0 || exact_busy) &&
           cycles < limit) begin
      @(negedge clk);
      cycles++;
    end
    if (cycles >= limit) error("commands did not complete");
    repeat (LOOKUP_LATENCY + 4) @(negedge clk);
  endtask

  task automatic reset_dut();
    driver_on = 1'b0;
    rst_n = 1'b0;
    cfg_write = '0;
    golden.delete();
    key_list.delete();
    live_keys.delete();
    pending_keys.delete();
    pending_commands.delete();
    lookup_expect.delete();
    read_expect.delete();
    token_queue.delete();
    credits = EXACT_CMD_DEPTH;
    ways_used = 0;
    stash_used = 0;
    first_stash_entries = -1;
    first_full_entries = -1;
    status_count.delete();
    for (int b = 0; b < 2; b++) for (int h = 0; h < NUM_HASHES; h++) model_cfg[b][h] = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (init_done) error("init_done before the ways are cleared");
    while (!init_done) @(negedge clk);
    driver_on = 1'b1;
  endtask

  task automatic finish_test(string name, string figures = "");
    set_traffic(0, 1'b0, 100);
    hot_key_percent = 0;
    wait_quiet();
    if (lookup_expect.size() != 0 || read_expect.size() != 0) error("results missing");
    if (errors == 0) begin
      tests_passed++;
      $display("PASS %s %s (%0d lookups checked, %0d skipped)", name, figures, lookups_checked,
               lookups_uncertain);
    end else begin
      tests_failed++;
      $display("FAIL %s %s (%0d errors)", name, figures, errors);
    end
    errors = 0;
    lookups_checked = 0;
    lookups_uncertain = 0;
  endtask

  task automatic set_traffic(int percent, logic full, int ready);
    lookup_percent = percent;
    full_rate = full;
    ready_percent = ready;
  endtask

  // Look one key up in every epoch with nothing else in flight
  task automatic expect_lookup(logic [EXACT_KEY_W-1:0] key);
    for (int e = 0; e < 2; e++) begin
      @(negedge clk);
      forced_lookup = 1'b1;
      forced_key = key;
      forced_epoch = epoch_t'(e);
    end
    @(negedge clk);
    forced_lookup = 1'b0;
  endtask

  // Directed: hits and misses per epoch, delete and modify
  task automatic test_epochs();
    logic [EXACT_KEY_W-1:0] keys[4];
    set_traffic(0, 1'b0, 100);
    foreach (keys[i]) keys[i] = random_key();
    token_queue.push_back(make_command(TOK_EXACT_INSERT, keys[0], 2'b01));
    token_queue.push_back(make_command(TOK_EXACT_INSERT, keys[1], 2'b10));
    token_queue.push_back(make_command(TOK_EXACT_INSERT, keys[2], 2'b11));
    token_queue.push_back(make_command(TOK_EXACT_INSERT, keys[3], 2'b01));
    token_queue.push_back(make_command(TOK_EXACT_INSERT, keys[3], 2'b10));
    token_queue.push_back(make_command(TOK_EXACT_INSERT, keys[3], 2'b01));
    token_queue.push_back(make_command(TOK_EXACT_INSERT, random_key(), 2'b00));
    wait_quiet();
    foreach (keys[i]) expect_lookup(keys[i]);
    expect_lookup(random_key());
    if (live != 2'b11) error($sformatf("live %b after inserts in both epochs", live));
    token_queue.push_back(make_command(TOK_EXACT_MODIFY, keys[2], 2'b10));
    token_queue.push_back(make_command(TOK_EXACT_DELETE, keys[3], 2'b01));
    token_queue.push_back(make_command(TOK_EXACT_DELETE, keys[0], 2'b10));
    token_queue.push_back(make_command(TOK_EXACT_MODIFY, random_key(), 2'b01));
    wait_quiet();
    foreach (keys[i]) expect_lookup(keys[i]);
    token_queue.push_back(make_command(TOK_EXACT_DELETE, keys[0], 2'b01));
    wait_quiet();
    if (live != 2'b10) error($sformatf("live %b with only epoch 1 entries", live));
    token_queue.push_back(make_command(TOK_EXACT_DELETE, keys[1], 2'b11));
    token_queue.push_back(make_command(TOK_EXACT_DELETE, keys[2], 2'b10));
    token_queue.push_back(make_command(TOK_EXACT_DELETE, keys[3], 2'b10));
    wait_quiet();
    foreach (keys[i]) expect_lookup(keys[i]);
    if (live != 2'b00) error($sformatf("live %b with an empty table", live));
    wait_quiet();
    finish_test("epochs_delete_modify");
  endtask

  // Read an entry back by token at each of its positions and in the stash
  task automatic test_token_read();
    logic         [EXACT_KEY_W-1:0] key;
    exact_entry_t                   entry;
    int                             copies;
    set_traffic(50, 1'b0, 100);
    for (int round = 0; round < 8; round++) begin
      key = random_key();
      token_queue.push_back(make_command(TOK_EXACT_INSERT, key, 2'b01));
      wait_quiet();
      read_results.delete();
      for (int w = 0; w < EXACT_WAYS; w++) token_queue.push_back(make_read(w, position(key, 0, w)));
      for (int s = 0; s < EXACT_STASH; s++) token_queue.push_back(make_read(EXACT_WAYS, s));
      wait_quiet();
      copies = 0;
      void'(golden_lookup(key, 1'b0, entry));
      foreach (read_results[addr]) begin
        exact_entry_t got;
        got = exact_entry_t'(read_results[addr][$bits(exact_entry_t)-1:0]);
        if (got.key == key && got.epoch_mask != 0) begin
          copies++;
          if (got != entry) error($sformatf("read entry %h, expected %h", got, entry));
        end
      end
      if (read_results.size() != EXACT_WAYS + EXACT_STASH) error("read results missing");
      if (copies != 1) error($sformatf("key found %0d times by read tokens", copies));
    end
    finish_test("token_read");
  endtask

  // A command between back-to-back lookups of its own key never makes the key flicker
  task automatic test_token_between_lookups();
    set_traffic(0, 1'b0, 100);
    for (int round = 0; round < 6; round++) begin
      logic [EXACT_KEY_W-1:0] key;
      int changes;
      key = random_key();
      watch_on = 1'b1;
      watch_key = key;
      watch_hits.delete();
      hot_key = key;
      hot_key_percent = 100;
      set_traffic(100, 1'b1, 100);
      repeat (5) @(negedge clk);
      token_queue.push_back(make_command(TOK_EXACT_INSERT, key, 2'b11));
      wait_quiet();
      repeat (20) @(negedge clk);
      token_queue.push_back(make_command(TOK_EXACT_DELETE, key, 2'b11));
      wait_quiet();
      repeat (20) @(negedge clk);
      set_traffic(0, 1'b0, 100);
      hot_key_percent = 0;
      wait_quiet();
      watch_on = 1'b0;
      changes  = 0;
      for (int i = 1; i < watch_hits.size(); i++) begin
        if (watch_hits[i] != watch_hits[i-1]) changes++;
      end
      if (changes != 2 || watch_hits[0] != 1'b0 || watch_hits[watch_hits.size()-1] != 1'b0) begin
        error($sformatf("hit sequence of %0d lookups changed %0d times", watch_hits.size(), changes
              ));
      end
    end
    finish_test("token_between_lookups");
  endtask

  // Stash and FULL: a zero mask sends every key of bank 1 to index 0 of each way
  task automatic test_stash();
    logic [EXACT_KEY_W-1:0] keys[14];
    reset_dut();
    program_hashes();
    for (int h = 0; h < NUM_HASHES; h++) write_hash(1, h, standard[h], '0);
    do @(negedge clk); while (hash_busy);
    repeat (2) @(negedge clk);
    set_traffic(40, 1'b0, 70);
    foreach (keys[i]) begin
      keys[i] = random_key();
      token_queue.push_back(make_command(TOK_EXACT_INSERT, keys[i], 2'b10));
    end
    // Mask 11 needs equal banks
    token_queue.push_back(make_command(TOK_EXACT_INSERT, random_key(), 2'b11));
    token_queue.push_back(make_command(TOK_EXACT_DELETE, keys[0], 2'b11));
    wait_quiet();
    foreach (keys[i]) expect_lookup(keys[i]);
    if (stash_used != EXACT_STASH) error($sformatf("%0d stashed, expected 8", stash_used));
    if (status_count[STATUS_FULL] < 2) error("no FULL status with the stash full");
    // Free a stash entry and a way entry, then refill them
    token_queue.push_back(make_command(TOK_EXACT_DELETE, keys[10], 2'b10));
    token_queue.push_back(make_command(TOK_EXACT_DELETE, keys[1], 2'b10));
    token_queue.push_back(make_command(TOK_EXACT_INSERT, random_key(), 2'b10));
    token_queue.push_back(make_command(TOK_EXACT_INSERT, random_key(), 2'b10));
    token_queue.push_back(make_command(TOK_EXACT_MODIFY, keys[11], 2'b10));
    wait_quiet();
    foreach (keys[i]) expect_lookup(keys[i]);
    if (status_count[STATUS_HASH_MISMATCH] < 2) error("HASH_MISMATCH not returned");
    finish_test("stash_full_hash_mismatch", $sformatf(
                "(stashed %0d, FULL %0d, HASH_MISMATCH %0d)",
                status_count[STATUS_STASHED],
                status_count[STATUS_FULL],
                status_count[STATUS_HASH_MISMATCH]
                ));
  endtask

  // Random commands streamed under lookups
  task automatic test_stream(string name, int commands, logic full);
    int inserts = 0;
    status_count.delete();
    set_traffic(70, full, 60);
    for (int i = 0; i < commands; i++) begin
      int choice;
      logic [1:0] mask;
      logic [EXACT_KEY_W-1:0] key;
      choice = $urandom_range(0, 99);
      mask   = 2'($urandom_range(1, 3));
      if (choice < 55 || key_list.size() == 0) begin
        key = random_key();
        token_queue.push_back(make_command(TOK_EXACT_INSERT, key, mask));
        inserts++;
      end else begin
        key = key_list[$urandom_range(0, key_list.size()-1)];
        if (choice < 80) token_queue.push_back(make_command(TOK_EXACT_DELETE, key, mask));
        else if (choice < 95) token_queue.push_back(make_command(TOK_EXACT_MODIFY, key, mask));
        else token_queue.push_back(make_command(TOK_EXACT_INSERT, key, mask));
      end
      while (token_queue.size() > 4) @(negedge clk);
    end
    wait_quiet();
    finish_test(name, $sformatf(
                "(%0d commands, OK %0d, EXISTS %0d, NOT_FOUND %0d)",
                commands,
                status_count[STATUS_OK],
                status_count[STATUS_EXISTS],
                status_count[STATUS_NOT_FOUND]
                ));
  endtask

  // Fill the table with inserts until the first FULL
  task automatic test_fill(int seed, int lookups);
    int  inserts = 0;
    real stash_occupancy;
    real full_occupancy;
    void'($urandom(seed));
    reset_dut();
    program_hashes();
    set_traffic(lookups, 1'b0, 100);
    engine_writes = 0;
    while (first_full_entries < 0 && inserts < TABLE_ENTRIES + 2 * EXACT_STASH) begin
      token_queue.push_back(make_command(TOK_EXACT_INSERT, random_key(), 2'b01));
      inserts++;
      while (token_queue.size() > 2) @(negedge clk);
    end
    wait_quiet();
    stash_occupancy = 100.0 * first_stash_entries / TABLE_ENTRIES;
    full_occupancy  = 100.0 * first_full_entries / TABLE_ENTRIES;
    if (first_stash_entries < 0 || stash_occupancy < 90.0) begin
      error($sformatf("first stash at %0.2f%% occupancy", stash_occupancy));
    end
    finish_test($sformatf("fill_seed_%0d", seed), $sformatf(
                "(first stash at %0d entries, %0.2f%%; first FULL at %0d entries, %0.2f%%; %0d moves)",
                first_stash_entries,
                stash_occupancy,
                first_full_entries,
                full_occupancy,
                engine_writes - status_count[STATUS_OK]
                ));
  endtask

  // Entries of the keys that a round changes, as they were before it
  exact_entry_t touched[logic [EXACT_KEY_W-1:0]][$];

  function automatic void touch(logic [EXACT_KEY_W-1:0] key);
    exact_entry_t none[$];
    if (touched.exists(key)) return;
    if (golden.exists(key)) touched[key] = golden[key];
    else touched[key] = none;
  endfunction

  function automatic logic entry_known(exact_entry_t entry);
    if (golden.exists(entry.key)) begin
      foreach (golden[entry.key][i]) if (golden[entry.key][i] == entry) return 1'b1;
    end
    if (touched.exists(entry.key)) begin
      foreach (touched[entry.key][i]) if (touched[entry.key][i] == entry) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Check every logged read: a live row holds a known entry at one of its own positions
  task automatic check_read_log();
    foreach (read_log_addr[r]) begin
      int           way;
      int           index;
      exact_entry_t entry;
      way   = int'(read_log_addr[r] >> EXACT_INDEX_W);
      index = int'(read_log_addr[r] & TOKEN_ADDR_W'(EXACT_WAY_DEPTH - 1));
      entry = exact_entry_t'(read_log_data[r][$bits(exact_entry_t)-1:0]);
      if (entry.epoch_mask != 2'b00) begin
        if (way < EXACT_WAYS &&
            int'(position(entry.key, (entry.epoch_mask == 2'b10) ? 1 : 0, way)) != index) begin
          error($sformatf("read of way %0d row %0d returned key %h of another row", way, index,
                          entry.key));
        end
        if (!entry_known(entry)) begin
          error($sformatf("read of way %0d row %0d returned unknown entry %h", way, index, entry));
        end
      end
    end
  endtask

  function automatic int live_entries();
    int count = 0;
    foreach (golden[key]) count += golden[key].size();
    return count;
  endfunction

  function automatic int copies_in_log(logic [EXACT_KEY_W-1:0] key);
    int copies = 0;
    foreach (read_log_data[r]) begin
      exact_entry_t entry;
      entry = exact_entry_t'(read_log_data[r][$bits(exact_entry_t)-1:0]);
      if (entry.epoch_mask != 2'b00 && entry.key == key) copies++;
    end
    return copies;
  endfunction

  task automatic push_reads(logic [EXACT_KEY_W-1:0] key);
    for (int w = 0; w < EXACT_WAYS; w++) token_queue.push_back(make_read(w, position(key, 0, w)));
  endtask

  task automatic push_stash_reads();
    for (int s = 0; s < EXACT_STASH; s++) token_queue.push_back(make_read(EXACT_WAYS, s));
  endtask

  // Exact read tokens and commands of one stage back to back, in both orders
  task automatic test_slot_sharing(int fill, int rounds);
    int moves_before;
    reset_dut();
    program_hashes();
    set_traffic(0, 1'b0, 100);
    $display("  slot_sharing: filling %0d entries", fill);
    for (int i = 0; i < fill; i++) begin
      token_queue.push_back(make_command(TOK_EXACT_INSERT, random_key(), 2'b01));
      while (token_queue.size() > 2) @(negedge clk);
    end
    wait_quiet();
    engine_writes = 0;
    moves_before  = status_count[STATUS_OK];
    for (int round = 0; round < rounds; round++) begin
      logic [EXACT_KEY_W-1:0] kept;
      logic [EXACT_KEY_W-1:0] victim;
      logic [EXACT_KEY_W-1:0] added;
      kept  = key_list[$urandom_range(0, key_list.size() - 1)];
      do victim = key_list[$urandom_range(0, key_list.size() - 1)]; while (victim == kept);
      added = random_key();

      // Alternate back-to-back tokens with tokens under lookups
      if (round % 2 == 0) begin
        set_traffic(0, 1'b0, 100);
        hot_key_percent = 0;
      end else begin
        set_traffic(50, 1'b0, 80);
        hot_key = victim;
        hot_key_percent = 20;
      end

      // Queue a command, reads, a command, reads
      touched.delete();
      touch(kept);
      touch(victim);
      touch(added);
      read_log_addr.delete();
      read_log_data.delete();
      token_queue.push_back(make_command(TOK_EXACT_INSERT, added, 2'b01));
      push_reads(kept);
      push_stash_reads();
      token_queue.push_back(make_command(TOK_EXACT_DELETE, victim, 2'b01));
      push_reads(victim);
      token_queue.push_back(make_command(TOK_EXACT_MODIFY, kept, 2'b01));
      push_reads(kept);
      wait_quiet();
      check_read_log();

      // Read the settled rows of the three keys
      read_log_addr.delete();
      read_log_data.delete();
      push_reads(kept);
      push_reads(victim);
      push_reads(added);
      push_stash_reads();
      wait_quiet();
      check_read_log();
      foreach (touched[key]) begin
        int expected;
        expected = (golden.exists(key) && golden[key].size() > 0) ? 1 : 0;
        if (copies_in_log(key) != expected) begin
          error($sformatf("key %h found %0d times by read tokens, expected %0d", key,
                          copies_in_log(key), expected));
        end
      end
      if (round % 10 == 9) $display("  slot_sharing: %0d rounds", round + 1);
    end
    finish_test("slot_sharing", $sformatf(
                "(%0d entries, %0d rounds, %0d way writes, OK %0d, STASHED %0d)",
                live_entries(),
                rounds,
                engine_writes,
                status_count[STATUS_OK] - moves_before,
                status_count[STATUS_STASHED]
                ));
  endtask

  // Churn above the first-failure occupancy with the stash full, under full-rate lookups. The
  // reserved slot (one in 16) is the only spare slot. Tokens and maintenance take it in turn, and
  // it stays empty when neither waits, as a spare slot at the top level does.
  task automatic test_churn(int seed, int commands);
    int  start_cycle;
    int  cycles;
    int  full_before;
    int  churn_returns;
    int  churn_refills;
    int  copies[logic [EXACT_KEY_W-1:0]];
    real per_second;
    real per_spare;
    void'($urandom(seed));
    reset_dut();
    program_hashes();

    // Fill until the first FULL
    set_traffic(0, 1'b0, 100);
    $display("  churn: filling to the first FULL");
    while (status_count[STATUS_FULL] == 0) begin
      token_queue.push_back(make_command(TOK_EXACT_INSERT, random_key(), 2'b01));
      while (token_queue.size() > 2) @(negedge clk);
    end
    wait_quiet();
    $display("  churn: %0d entries (%0.2f%%) after the first FULL", live_entries(),
             100.0 * live_entries() / TABLE_ENTRIES);

    // Alternate inserts of new keys with deletes of present ones
    delete_returns = 0;
    refill_returns = 0;
    full_before = status_count[STATUS_FULL];
    rotate_reserved = 1'b1;
    set_traffic(100, 1'b1, 100);
    start_cycle = cycle;
    for (int i = 0; i < commands; i++) begin
      if (i % 2 == 0) begin
        token_queue.push_back(make_command(TOK_EXACT_INSERT, random_key(), 2'b01));
      end else begin
        int                     pick;
        logic [EXACT_KEY_W-1:0] key;
        pick = $urandom_range(0, live_keys.size() - 1);
        key  = live_keys[pick];
        live_keys[pick] = live_keys[live_keys.size()-1];
        live_keys.pop_back();
        token_queue.push_back(make_command(TOK_EXACT_DELETE, key, 2'b01));
      end
      while (token_queue.size() > 2) @(negedge clk);
      if (i % 4000 == 3999) begin
        $display("  churn: %0d commands, %0d entries, %0d returns on delete, %0d by refill", i + 1,
                 live_entries(), delete_returns, refill_returns);
      end
    end
    while (token_queue.size() > 0 || pending_commands.size() > 0) @(negedge clk);
    cycles = cycle - start_cycle;
    churn_returns = delete_returns;
    churn_refills = refill_returns;
    rotate_reserved = 1'b0;
    per_second = 320.0e6 * commands / cycles;
    per_spare = 1.0 * commands * RESERVED_PERIOD / cycles;
    if (churn_returns + churn_refills == 0) error("no stash entry returned to the ways");

    // Read every row back: each reference entry once, nothing else. Let the last sweep of the
    // stash end first, so that no refill moves an entry between two reads.
    set_traffic(0, 1'b0, 100);
    wait_quiet();
    wait_sweep();
    $display("  churn: reading back all %0d rows", TABLE_ENTRIES + EXACT_STASH);
    touched.delete();
    read_log_addr.delete();
    read_log_data.delete();
    for (int w = 0; w < EXACT_WAYS; w++) begin
      for (int i = 0; i < EXACT_WAY_DEPTH; i++) begin
        token_queue.push_back(make_read(w, i));
        while (token_queue.size() > 32) @(negedge clk);
      end
    end
    push_stash_reads();
    wait_quiet();
    check_read_log();
    foreach (read_log_data[r]) begin
      exact_entry_t entry;
      entry = exact_entry_t'(read_log_data[r][$bits(exact_entry_t)-1:0]);
      if (entry.epoch_mask != 2'b00) begin
        if (copies.exists(entry.key)) copies[entry.key]++;
        else copies[entry.key] = 1;
      end
    end
    foreach (golden[key]) begin
      int expected;
      int found;
      expected = golden[key].size();
      found = copies.exists(key) ? copies[key] : 0;
      if (found != expected) error($sformatf("key %h stored %0d times, expected %0d", key, found,
                                             expected));
    end
    finish_test($sformatf("churn_seed_%0d", seed), $sformatf(
                "(%0d commands in %0d cycles: %0.2f M commands/s at 320 MHz, %0.3f per spare slot; %0d entries, %0.2f%%; %0d returns on delete, %0d by refill, %0d by refill after the churn; FULL %0d)",
                commands,
                cycles,
                per_second / 1.0e6,
                per_spare,
                live_entries(),
                100.0 * live_entries() / TABLE_ENTRIES,
                churn_returns,
                churn_refills,
                refill_returns - churn_refills,
                status_count[STATUS_FULL] - full_before
                ));
  endtask

  // Build a key from two chosen bytes (bytes 0 and 1) and random others
  function automatic logic [EXACT_KEY_W-1:0] shaped_key(logic [7:0] first, logic [7:0] second);
    logic [EXACT_KEY_W-1:0] key;
    key = random_key();
    key[EXACT_KEY_W-1-:16] = {first, second};
    return key;
  endfunction

  task automatic expect_status(status_e status, string what);
    wait_quiet();
    if (last_status != status) begin
      error($sformatf("%s gave %s, expected %s", what, last_status.name(), status.name()));
    end
  endtask

  task automatic wait_sweep();
    int cycles = 0;
    while ((dut.u_insert.sweep_q || dut.u_insert.refill_q) && cycles < 200000) begin
      @(negedge clk);
      cycles++;
    end
    if (cycles >= 200000) error("the stash sweep did not end");
  endtask

  task automatic wait_refill();
    int cycles = 0;
    while (!dut.u_insert.refill_q && cycles < 1000) begin
      @(negedge clk);
      cycles++;
    end
    if (cycles >= 1000) error("no refill started");
  endtask

  // Count the copies of a key at its bank 1 positions and in the stash
  task automatic count_copies(logic [EXACT_KEY_W-1:0] key, output int in_ways,
                              output int in_stash);
    read_log_addr.delete();
    read_log_data.delete();
    for (int w = 0; w < EXACT_WAYS; w++) token_queue.push_back(make_read(w, position(key, 1, w)));
    push_stash_reads();
    wait_quiet();
    check_read_log();
    in_ways  = 0;
    in_stash = 0;
    foreach (read_log_data[r]) begin
      exact_entry_t entry;
      entry = exact_entry_t'(read_log_data[r][$bits(exact_entry_t)-1:0]);
      if (entry.epoch_mask != 2'b00 && entry.key == key) begin
        if (r < EXACT_WAYS) in_ways++;
        else in_stash++;
      end
    end
  endtask

  // Stash return on a delete and by a refill. Bank 1 hashes byte 0 of the key for way 0 and
  // byte 1 for way 1, and sends every key to row 0 of ways 2 and 3, so that the test can
  // place keys. Keys c1, c2, c3, c4 and d fill the five rows of (a, c) and (a, d), which leaves
  // the sixth key s with no path.
  task automatic test_stash_return();
    logic [7:0] a;
    logic [7:0] c;
    logic [7:0] d;
    logic [EXACT_KEY_W-1:0] c1, d1, d2, c2, c3, c4, s1, s2;
    int in_ways;
    int in_stash;
    reset_dut();
    program_hashes();
    write_hash(1, 0, standard[0], 64'h1);
    write_hash(1, 1, standard[1], 64'h2);
    write_hash(1, 2, standard[2], '0);
    write_hash(1, 3, standard[3], '0);
    do @(negedge clk); while (hash_busy);
    repeat (2) @(negedge clk);
    a = 8'h5A;
    c = 8'h11;
    d = 8'h22;
    while (position(shaped_key(a, c), 1, 1) == position(shaped_key(a, d), 1, 1)) d++;
    c1 = shaped_key(a, d);
    d1 = shaped_key(a, d);
    d2 = shaped_key(a, d);
    c2 = shaped_key(a, c);
    c3 = shaped_key(a, c);
    c4 = shaped_key(a, c);
    s1 = shaped_key(a, c);
    s2 = shaped_key(a, c);
    set_traffic(40, 1'b0, 100);
    hot_key_percent = 30;

    // Fill the five rows, then stash s1
    token_queue.push_back(make_command(TOK_EXACT_INSERT, c1, 2'b10));
    expect_status(STATUS_OK, "insert c1");
    token_queue.push_back(make_command(TOK_EXACT_INSERT, d1, 2'b10));
    expect_status(STATUS_OK, "insert d1");
    token_queue.push_back(make_command(TOK_EXACT_INSERT, c2, 2'b10));
    expect_status(STATUS_OK, "insert c2");
    token_queue.push_back(make_command(TOK_EXACT_INSERT, c3, 2'b10));
    expect_status(STATUS_OK, "insert c3");
    token_queue.push_back(make_command(TOK_EXACT_INSERT, c4, 2'b10));
    expect_status(STATUS_OK, "insert c4");
    hot_key = s1;
    token_queue.push_back(make_command(TOK_EXACT_INSERT, s1, 2'b10));
    expect_status(STATUS_STASHED, "insert s1");

    // Delete d1, whose row is no kept row of s1, and send a command as the refill starts. The
    // command abandons the search, and the next sweep moves c1 into that row and s1 into way 0.
    refill_returns = 0;
    delete_returns = 0;
    abandons = 0;
    token_queue.push_back(make_command(TOK_EXACT_DELETE, d1, 2'b10));
    expect_status(STATUS_OK, "delete d1");
    wait_refill();
    token_queue.push_back(make_command(TOK_EXACT_INSERT, random_key(), 2'b01));
    expect_status(STATUS_OK, "insert during a refill search");
    repeat (400) @(negedge clk);
    if (refill_returns != 1 || delete_returns != 0 || abandons == 0) begin
      error($sformatf("%0d refills, %0d returns on delete, %0d abandons, expected 1, 0, 1 or more",
                      refill_returns, delete_returns, abandons));
    end
    count_copies(s1, in_ways, in_stash);
    if (in_ways != 1 || in_stash != 0) begin
      error($sformatf("s1 in %0d ways and %0d stash places after its refill", in_ways, in_stash));
    end
    count_copies(c1, in_ways, in_stash);
    if (in_ways != 1 || in_stash != 0) error("c1 lost or duplicated by its move");

    // Stash d2 and delete c2. Send a command when the refill has its path, which must not
    // abandon it: s1 moves to the row of c2 and d2 takes way 0.
    hot_key = d2;
    token_queue.push_back(make_command(TOK_EXACT_INSERT, d2, 2'b10));
    expect_status(STATUS_STASHED, "insert d2");
    abandons = 0;
    token_queue.push_back(make_command(TOK_EXACT_DELETE, c2, 2'b10));
    expect_status(STATUS_OK, "delete c2");
    while (!(dut.u_insert.refill_q && dut.u_insert.way_write_o)) @(negedge clk);
    token_queue.push_back(make_command(TOK_EXACT_INSERT, random_key(), 2'b01));
    expect_status(STATUS_OK, "insert during refill writes");
    repeat (400) @(negedge clk);
    if (refill_returns != 2 || abandons != 0) begin
      error($sformatf("%0d refills and %0d abandons, expected 2 and 0", refill_returns, abandons));
    end
    count_copies(d2, in_ways, in_stash);
    if (in_ways != 1 || in_stash != 0) error("d2 not returned once by its refill");
    count_copies(s1, in_ways, in_stash);
    if (in_ways != 1 || in_stash != 0) error("s1 lost or duplicated by its move");

    // Stash s2, then delete c3: s2 returns to row 0 of way 2 in the delete's own write
    hot_key = s2;
    token_queue.push_back(make_command(TOK_EXACT_INSERT, s2, 2'b10));
    expect_status(STATUS_STASHED, "insert s2");
    token_queue.push_back(make_command(TOK_EXACT_DELETE, c3, 2'b10));
    expect_status(STATUS_OK, "delete c3");
    if (delete_returns != 1) error($sformatf("%0d returns on delete, expected 1", delete_returns));
    count_copies(s2, in_ways, in_stash);
    if (in_ways != 1 || in_stash != 0) begin
      error($sformatf("s2 in %0d ways and %0d stash places after its return", in_ways, in_stash));
    end
    count_copies(c3, in_ways, in_stash);
    if (in_ways != 0 || in_stash != 0) error("c3 still stored after its delete");
    foreach (golden[key]) expect_lookup(key);
    finish_test("stash_return", $sformatf("(%0d returns on delete, %0d by refill)", delete_returns,
                                          refill_returns));
  endtask

  initial begin
    int seed;
    int fill_seeds;
    int churn_commands;
    string only;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("fill_seeds=%d", fill_seeds)) fill_seeds = 3;
    if (!$value$plusargs("churn_commands=%d", churn_commands)) churn_commands = 20000;
    void'($urandom(seed));
    $display("tb_exact seed %0d", seed);
    standard = '{32'h04C11DB7, 32'h1EDC6F41, 32'h741B8CD7, 32'h814141AB};
    forced_lookup = 1'b0;
    rotate_reserved = 1'b0;
    maintenance_turn = 1'b0;
    watch_on = 1'b0;
    hot_key_percent = 0;
    pipe_valid = 1'b0;
    lookup_valid = 1'b0;
    token_valid = 1'b0;
    response_ready = 1'b0;
    set_traffic(0, 1'b0, 100);

    // Run every test, or only the one named by +only=
    if (!$value$plusargs("only=%s", only)) only = "";
    if (only == "") begin
      reset_dut();
      program_hashes();
      finish_test("init");
      test_epochs();
      test_token_read();
      test_token_between_lookups();
      test_stream("stream_idle_slots", 1500, 1'b0);
      test_stream("stream_full_rate", 600, 1'b1);
      test_stash();
    end
    if (only == "" || only == "stash_return") test_stash_return();
    if (only == "" || only == "slot_sharing") test_slot_sharing(6900, 40);
    if (only == "" || only == "fill") begin
      for (int i = 0; i < fill_seeds; i++) test_fill(11 + i, (i == 0) ? 50 : 0);
    end
    if (only == "" || only == "churn") test_churn(21, churn_commands);

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "tb_exact failed");
    $finish;
  end

endmodule
