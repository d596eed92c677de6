// Stage unit testbench

`timescale 1ns / 1ps

module tb_stage;
  import dtx_pkg::*;
  import stage_tb_pkg::*;

  localparam stage_t STAGE_MAIN = 4'd3;
  localparam stage_t STAGE_LPM = 4'd1;
  localparam stage_features_t FEATURES_MAIN = '{
      exact: 1'b1,
      ternary: 1'b0,
      lpm: 1'b0,
      stateful: 1'b1
  };
  localparam stage_features_t FEATURES_LPM = '{
      exact: 1'b1,
      ternary: 1'b0,
      lpm: 1'b1,
      stateful: 1'b1
  };
  localparam int MAIN_LATENCY = 11;
  localparam int LPM_LATENCY = 15;

  // Expected output of one slot, with alternatives where the design may pick either
  class expect_c;
    slot_t slot[$];
    bit    ignore_data;
    string category;
    slot_t input_slot;
  endclass

  logic clk;
  logic rst_n;
  slot_t slot_in;
  cfg_write_t cfg_in;
  slot_t slot_main;
  slot_t slot_lpm;
  logic hash_busy[2];
  logic [1:0] live[2];
  logic exact_busy[2];
  logic maint_req[2];
  logic command_done[2];
  response_t response[2];
  logic init_done[2];

  dtx_stage #(
      .STAGE   (STAGE_MAIN),
      .FEATURES(FEATURES_MAIN)
  ) dut_main (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .slot_i          (slot_in),
      .slot_o          (slot_main),
      .cfg_write_i     (cfg_in),
      .hash_busy_o     (hash_busy[0]),
      .exact_live_o    (live[0]),
      .exact_busy_o    (exact_busy[0]),
      .maint_req_o     (maint_req[0]),
      .command_done_o  (command_done[0]),
      .response_o      (response[0]),
      .response_ready_i(1'b1),
      .init_done_o     (init_done[0])
  );

  dtx_stage #(
      .STAGE   (STAGE_LPM),
      .FEATURES(FEATURES_LPM)
  ) dut_lpm (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .slot_i          (slot_in),
      .slot_o          (slot_lpm),
      .cfg_write_i     (cfg_in),
      .hash_busy_o     (hash_busy[1]),
      .exact_live_o    (live[1]),
      .exact_busy_o    (exact_busy[1]),
      .maint_req_o     (maint_req[1]),
      .command_done_o  (command_done[1]),
      .response_o      (response[1]),
      .response_ready_i(1'b1),
      .init_done_o     (init_done[1])
  );

  stage_model model_main;
  stage_model model_lpm;

  // Driver and monitor state
  int cycle;
  slot_t slot_queue[$];
  string category_queue[$];
  bit ignore_queue[$];
  slot_t alternative_queue[$];
  bit has_alternative_queue[$];
  cfg_write_t cfg_queue[$];
  expect_c expect_main[int];
  expect_c expect_lpm[int];
  key_t key_expect[int];
  int errors[string];
  int checked[string];
  int total_errors;
  int total_checked;
  int xbar_checked;
  int xbar_errors;
  logic [TOKEN_DATA_W-1:0] read_results[$];
  int alternative_chosen[$];
  response_t responses[2][$];
  int passed;
  int failed;

  initial begin
    clk = 1'b0;
    forever #1.5625 clk = ~clk;
  end

  // Return a slot with every bit random
  function automatic slot_t random_slot();
    logic [$bits(slot_t)-1:0] bits;
    for (int i = 0; i < $bits(slot_t); i += 32) bits[i+:32] = $urandom;
    return slot_t'(bits);
  endfunction

  function automatic string describe(slot_t s);
    return $sformatf(
        "kind %0d next %02x flags %02x reason %0d port %02x",
        s.kind,
        s.meta.next_table,
        s.meta.flags,
        s.meta.reason,
        s.meta.egress_port
    );
  endfunction

  // Compare one output slot with its expected values
  function automatic int match_expect(slot_t actual, expect_c e);
    for (int i = 0; i < e.slot.size(); i++) begin
      slot_t want;
      slot_t got;
      want = e.slot[i];
      got  = actual;
      if (e.ignore_data) begin
        want.token.data = '0;
        got.token.data  = '0;
      end
      if (got === want) return i;
    end
    return -1;
  endfunction

  task automatic check_output(slot_t actual, ref expect_c table_expect[int], input int latency,
                              input string name);
    expect_c e;
    int which;
    if (!table_expect.exists(cycle - latency)) return;
    e = table_expect[cycle-latency];
    table_expect.delete(cycle - latency);
    which = match_expect(actual, e);
    checked[e.category]++;
    total_checked++;
    if (which < 0) begin
      errors[e.category]++;
      total_errors++;
      if (total_errors <= 10) begin
        $display("  %s mismatch at cycle %0d (%s)", name, cycle, e.category);
        $display("    got  %s", describe(actual));
        $display("    want %s", describe(e.slot[0]));
        for (int c = 0; c < 112; c++) begin
          if (get_container(
                  actual.phv.data, c
              ) !== get_container(
                  e.slot[0].phv.data, c
              ) || actual.phv.valid[c] !== e.slot[0].phv.valid[c]) begin
            $display("    container %0d got %0x/%0b want %0x/%0b (in %0x)", c, get_container(
                     actual.phv.data, c), actual.phv.valid[c], get_container(e.slot[0].phv.data, c
                     ), e.slot[0].phv.valid[c], get_container(e.input_slot.phv.data, c));
          end
        end
        if (actual.meta !== e.slot[0].meta) $display("    meta differs");
        if (actual.token !== e.slot[0].token) $display("    token differs");
      end
    end else if (name == "main") begin
      if (e.ignore_data) read_results.push_back(actual.token.data);
      if (e.slot.size() > 1) alternative_chosen.push_back(which);
    end
  endtask

  // Drive one slot and one configuration write per cycle, and check the outputs
  always @(negedge clk) begin
    if (rst_n) begin
      slot_t s;
      string category;
      bit ignore;
      expect_c e_main;
      expect_c e_lpm;
      key_t key;
      slot_t alternative;

      cycle++;
      alternative = '0;
      check_output(slot_main, expect_main, MAIN_LATENCY, "main");
      check_output(slot_lpm, expect_lpm, LPM_LATENCY, "lpm");

      // Check the crossbar key of the slot sent one cycle ago
      if (key_expect.exists(cycle - 1)) begin
        xbar_checked++;
        if (dut_main.xbar_key !== key_expect[cycle-1]) begin
          xbar_errors++;
          if (xbar_errors <= 5) $display("  crossbar key mismatch at cycle %0d", cycle);
        end
        key_expect.delete(cycle - 1);
      end

      if (slot_queue.size() > 0) begin
        s = slot_queue.pop_front();
        category = category_queue.pop_front();
        ignore = ignore_queue.pop_front();
        if (has_alternative_queue.pop_front()) alternative = alternative_queue.pop_front();
        else alternative = '0;
      end else begin
        s = random_slot();
        s.kind = SLOT_EMPTY;
        category = "idle";
        ignore = 0;
      end
      slot_in = s;

      e_main = new();
      e_main.category = category;
      e_main.ignore_data = ignore;
      e_main.input_slot = s;
      key = '0;
      e_main.slot.push_back(model_main.run(s, key));
      if (model_main.applies(s)) key_expect[cycle] = key;
      if (alternative.kind != SLOT_EMPTY) e_main.slot.push_back(alternative);
      expect_main[cycle] = e_main;

      e_lpm = new();
      e_lpm.category = category;
      e_lpm.ignore_data = ignore;
      e_lpm.slot.push_back(model_lpm.run(s, key));
      expect_lpm[cycle] = e_lpm;

      // Apply a configuration write after the models used the old configuration
      if (cfg_queue.size() > 0) begin
        cfg_in = cfg_queue.pop_front();
        model_main.write(cfg_in);
        model_lpm.write(cfg_in);
      end else begin
        cfg_in = '0;
      end
    end
  end

  // Collect command responses
  always @(posedge clk) begin
    for (int d = 0; d < 2; d++) begin
      if (rst_n && response[d].valid) responses[d].push_back(response[d]);
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic drain();
    while (slot_queue.size() > 0 || cfg_queue.size() > 0) @(negedge clk);
    wait_cycles(LPM_LATENCY + 2);
  endtask

  task automatic send(slot_t s, string category, bit ignore = 0);
    has_alternative_queue.push_back(1'b0);
    slot_queue.push_back(s);
    category_queue.push_back(category);
    ignore_queue.push_back(ignore);
  endtask

  // Send a packet that may leave as either of two expected slots
  task automatic send_either(slot_t s, slot_t alternative, string category);
    has_alternative_queue.push_back(1'b1);
    alternative_queue.push_back(alternative);
    slot_queue.push_back(s);
    category_queue.push_back(category);
    ignore_queue.push_back(1'b0);
  endtask

  task automatic config_write(bit bank, cfg_target_e target, stage_t stage, int index,
                              logic [CFG_DATA_W-1:0] data);
    cfg_write_t w;
    w = '0;
    w.valid = 1'b1;
    w.bank = bank;
    w.target = target;
    w.stage = stage;
    w.index = CFG_INDEX_W'(index);
    w.data = data;
    cfg_queue.push_back(w);
  endtask

  function automatic void report(string name, bit ok, string detail = "");
    if (ok) begin
      passed++;
      $display("PASS %s %s", name, detail);
    end else begin
      failed++;
      $display("FAIL %s %s", name, detail);
    end
  endfunction

  function automatic int errors_in(string category);
    return errors.exists(category) ? errors[category] : 0;
  endfunction

  function automatic int checked_in(string category);
    return checked.exists(category) ? checked[category] : 0;
  endfunction

  // Random configuration
  function automatic alu_instr_t random_alu(int c);
    alu_instr_t ins;
    int cls;
    cls = container_class(c);
    ins.op = alu_op_e'($urandom_range(0, 11));
    ins.src = operand_src_e'($urandom_range(0, 6));
    ins.select = ($urandom_range(0, 3) == 0) ? 7'($urandom) :
        7'($urandom_range(0, class_count(cls) - 1));
    ins.imm = 16'($urandom);
    return ins;
  endfunction

  function automatic meta_op_t random_meta_op();
    meta_op_t op;
    op.enable = 1'($urandom);
    op.from_data = 1'($urandom);
    op.data_byte = 3'($urandom);
    op.imm = 16'($urandom);
    return op;
  endfunction

  // Write random programs for every action of one bank of a stage
  task automatic program_actions(bit bank, stage_t stage);
    for (int a = 0; a < NUM_ACTIONS; a++) begin
      alu_instr_t  ins[112];
      meta_instr_t mi;
      for (int c = 0; c < 112; c++) ins[c] = random_alu(c);
      mi.next.kind = pred_kind_e'(($urandom_range(0, 1) == 0) ? 3 : $urandom_range(0, 2));
      mi.next.container = ($urandom_range(0, 7) == 0) ? 7'($urandom_range(112, 127)) :
          7'($urandom_range(0, 111));
      mi.next.bit_index = 5'($urandom);
      mi.next.compare = compare_e'($urandom_range(0, 6));
      mi.next.next_true = 8'($urandom);
      mi.next.next_false = 8'($urandom);
      // Make some comparisons land on a known value so that both outcomes occur
      case ($urandom_range(
          0, 3
      ))
        0, 2: begin
          int c;
          c = int'(mi.next.container) % 112;
          mi.next.container = 7'(c);
          ins[c].op = ALU_SET;
          ins[c].src = OPD_IMM;
          mi.next.imm = 32'(ins[c].imm & width_mask(c)) + 32'($urandom_range(0, 2)) - 32'd1;
        end
        1: mi.next.imm = 32'h1 << (8 * width_bytes(int'(mi.next.container) % 112) - 1);
        default: mi.next.imm = $urandom;
      endcase
      // Give the first twelve actions every comparison on both sides of its value
      if (a < 12) begin
        int c;
        c = int'(mi.next.container) % 112;
        mi.next.kind = PRED_COMPARE;
        mi.next.container = 7'(c);
        mi.next.compare = compare_e'(a % 6);
        ins[c].op = ALU_SET;
        ins[c].src = OPD_IMM;
        ins[c].imm = 16'($urandom_range(2, 200));
        mi.next.imm = (a < 6) ? 32'(ins[c].imm & width_mask(c)) - 32'd1 :
            32'(ins[c].imm & width_mask(c)) + 32'd1;
      end
      mi.stateful = '0;
      mi.disposition = disposition_e'($urandom_range(0, 3));
      mi.reason = 6'($urandom);
      mi.egress_port = random_meta_op();
      mi.egress_queue = random_meta_op();
      mi.mirror_session = random_meta_op();
      mi.trunc_len = random_meta_op();
      mi.scratch = random_meta_op();
      for (int s = 0; s < ACTION_META_SLICE; s++) begin
        alu_slice_t slice;
        for (int j = 0; j < 16; j++) slice[j] = ins[16*s+j];
        config_write(bank, CFG_ACTION, stage, a * 8 + s, CFG_DATA_W'(slice));
      end
      config_write(bank, CFG_ACTION, stage, a * 8 + 7, CFG_DATA_W'(mi));
    end
  endtask

  task automatic program_table(bit bank, stage_t stage, int kind, bit enable);
    table_cfg_t t;
    t = '0;
    t.enable = enable;
    t.default_action = 5'($urandom);
    t.default_data = {$urandom, $urandom};
    config_write(bank, CFG_TABLE, stage, kind, CFG_DATA_W'(t));
  endtask

  task automatic program_xbar(bit bank, stage_t stage, int kind);
    for (int slice = 0; slice < 2; slice++) begin
      xbar_slice_t x;
      for (int j = 0; j < 32; j++) begin
        case ($urandom_range(
            0, 9
        ))
          0, 1, 2, 3, 4, 5: x[j] = 9'($urandom_range(0, 255));
          6, 7: x[j] = 9'($urandom_range(256, 287));
          default: x[j] = 9'($urandom_range(288, 511));
        endcase
      end
      config_write(bank, CFG_XBAR, stage, kind * 2 + slice, CFG_DATA_W'(x));
    end
  endtask

  // Flows: packets whose keys are in the exact table
  slot_t flows[$];

  function automatic slot_t flow_packet(stage_t stage, bit epoch);
    slot_t s;
    s = random_slot();
    s.kind = SLOT_PACKET;
    s.meta.flags.parse_fail = 1'b0;
    s.meta.flags.epoch = epoch;
    s.meta.next_table = {stage, 4'(TABLE_EXACT)};
    return s;
  endfunction

  function automatic slot_t token_slot(stage_t stage, token_op_e op, logic [23:0] addr,
                                       logic [TOKEN_DATA_W-1:0] data, logic [7:0] tag);
    slot_t s;
    s = random_slot();
    s.kind = SLOT_TOKEN;
    s.token.stage = stage;
    s.token.op = op;
    s.token.addr = addr;
    s.token.data = data;
    s.token.tag = tag;
    return s;
  endfunction

  // Send an exact command and wait for its response
  task automatic exact_command(stage_t stage, token_op_e op, exact_entry_t entry,
                               output status_e status);
    int d;
    int timeout;
    d = (stage == STAGE_MAIN) ? 0 : 1;
    responses[d].delete();
    send(token_slot(stage, op, '0, TOKEN_DATA_W'(entry), 8'($urandom)), "token");
    timeout = 0;
    while (responses[d].size() == 0 && timeout < 5000) begin
      @(negedge clk);
      timeout++;
    end
    if (responses[d].size() == 0) status = STATUS_BAD_COMMAND;
    else status = responses[d][0].status;
  endtask

  task automatic insert_flow(slot_t s, stage_t stage, ref stage_model model, output bit ok);
    exact_entry_t entry;
    key_t key;
    status_e status;
    key = model.make_key(s);
    entry.key = key[511-:128];
    entry.epoch_mask = 2'b01 << s.meta.flags.epoch;
    entry.action_id = 5'($urandom);
    entry.action_data = {$urandom, $urandom};
    exact_command(stage, TOK_EXACT_INSERT, entry, status);
    ok = (status == STATUS_OK || status == STATUS_STASHED);
    if (ok) model.entries.push_back(entry);
  endtask

  // Random packet of a traffic mix
  task automatic send_mixed(int count, bit alternate_epochs);
    for (int i = 0; i < count; i++) begin
      slot_t s;
      int pick;
      pick = $urandom_range(0, 99);
      if (alternate_epochs) begin
        do
        s = flows[$urandom_range(0, flows.size()-1)];
        while (s.meta.flags.epoch != 1'(i) || s.meta.next_table[7:4] != STAGE_MAIN);
        if (pick < 50) s.phv = random_slot().phv;
        s.token = random_slot().token;
        send(s, "epoch");
      end else if (pick < 35) begin
        s = flows[$urandom_range(0, flows.size()-1)];
        s.token = random_slot().token;
        send(s, "applied");
      end else if (pick < 55) begin
        s = flow_packet($urandom_range(0, 1) ? STAGE_MAIN : STAGE_LPM, 1'($urandom));
        send(s, "applied");
      end else if (pick < 70) begin
        s = random_slot();
        s.kind = SLOT_PACKET;
        s.meta.flags.parse_fail = 1'b0;
        if (s.meta.next_table[7:4] == STAGE_MAIN) s.meta.next_table[3:0] = 4'(TABLE_TERNARY);
        send(s, "pass");
      end else if (pick < 80) begin
        s = flow_packet(STAGE_MAIN, 1'($urandom));
        s.meta.flags.parse_fail = 1'b1;
        send(s, "parse_fail");
      end else if (pick < 88) begin
        s = random_slot();
        s.kind = SLOT_TOKEN;
        if (s.token.stage == STAGE_MAIN || s.token.stage == STAGE_LPM) s.token.stage = 4'd7;
        send(s, "pass");
      end else begin
        s = random_slot();
        s.kind = slot_kind_e'($urandom_range(0, 1) ? SLOT_EMPTY : 2'd3);
        send(s, "pass");
      end
    end
  endtask

  int exact_ways_read;

  initial begin
    bit ok;
    int inserted;
    int failures;
    status_e status;
    int timeout;

    model_main = new(STAGE_MAIN, 1'b0, 1'b0);
    model_lpm = new(STAGE_LPM, 1'b1, 1'b0);
    cfg_in = '0;
    slot_in = '0;
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;

    // Reset and init
    $display("TEST reset and init");
    timeout = 0;
    while (!(init_done[0] && init_done[1]) && timeout < 20000) begin
      @(negedge clk);
      timeout++;
    end
    report("init_done", init_done[0] && init_done[1], $sformatf("after %0d cycles", timeout));

    // Nothing is configured, so every slot passes unchanged
    $display("TEST unconfigured stage passes every slot");
    for (int i = 0; i < 300; i++) begin
      slot_t s;
      s = random_slot();
      if (i % 2 == 0) s = flow_packet(STAGE_MAIN, 1'($urandom));
      // Keep random tokens away from the exact units under test
      if (s.token.stage == STAGE_MAIN || s.token.stage == STAGE_LPM) s.token.stage = 4'd7;
      send(s, "unconfigured");
    end
    drain();
    report("unconfigured_pass", errors_in("unconfigured") == 0 && checked_in("unconfigured") > 0,
           $sformatf("%0d slots", checked_in("unconfigured")));

    // Configure both stages and both banks
    $display("TEST configure");
    for (int b = 0; b < 2; b++) begin
      for (int h = 0; h < 4; h++) begin
        hash_cfg_t hc;
        logic [31:0] polys[4] = '{32'h04C11DB7, 32'h1EDC6F41, 32'h741B8CD7, 32'h814141AB};
        hc.polynomial = polys[h];
        // The insertion engine hashes the 16-byte exact key alone, so masks cover bytes 0 to 15
        hc.byte_mask = '0;
        hc.byte_mask[15:0] = 16'($urandom);
        if (b == 1) hc = model_main.hcfg[0][h];
        config_write(1'(b), CFG_HASH, STAGE_MAIN, h, CFG_DATA_W'(hc));
        config_write(1'(b), CFG_HASH, STAGE_LPM, h, CFG_DATA_W'(hc));
        drain();
      end
      program_xbar(1'(b), STAGE_MAIN, TABLE_EXACT);
      program_xbar(1'(b), STAGE_LPM, TABLE_EXACT);
      program_table(1'(b), STAGE_MAIN, TABLE_EXACT, 1'b1);
      program_table(1'(b), STAGE_LPM, TABLE_EXACT, 1'b1);
      program_actions(1'(b), STAGE_MAIN);
      program_actions(1'(b), STAGE_LPM);
    end
    drain();
    timeout = 0;
    while ((hash_busy[0] || hash_busy[1]) && timeout < 20000) begin
      @(negedge clk);
      timeout++;
    end
    report("hash_idle_after_config", !hash_busy[0] && !hash_busy[1]);

    // Insert flows
    $display("TEST insert flows");
    inserted = 0;
    failures = 0;
    for (int i = 0; i < 48; i++) begin
      slot_t  s;
      stage_t stage;
      stage = (i < 36) ? STAGE_MAIN : STAGE_LPM;
      s = flow_packet(stage, 1'(i));
      if (stage == STAGE_MAIN) insert_flow(s, stage, model_main, ok);
      else insert_flow(s, stage, model_lpm, ok);
      if (ok) begin
        inserted++;
        flows.push_back(s);
      end else begin
        failures++;
      end
    end
    drain();
    report("exact_insert_responses", failures == 0, $sformatf("%0d inserted", inserted));

    // Random programs, rerun with new instructions each round
    for (int round = 0; round < 6; round++) begin
      $display("TEST traffic round %0d", round);
      if (round > 0) begin
        for (int b = 0; b < 2; b++) begin
          program_table(1'(b), STAGE_MAIN, TABLE_EXACT, 1'b1);
          program_table(1'(b), STAGE_LPM, TABLE_EXACT, 1'b1);
          program_actions(1'(b), STAGE_MAIN);
          program_actions(1'(b), STAGE_LPM);
        end
        drain();
      end
      send_mixed(1500, 1'b0);
      drain();
      $display("  %0d slots checked, %0d errors so far", total_checked, total_errors);
    end

    // Back-to-back packets of alternating epochs
    $display("TEST alternating epochs");
    send_mixed(600, 1'b1);
    drain();

    // A disabled table passes its packets
    $display("TEST disabled table");
    program_table(1'b1, STAGE_MAIN, TABLE_EXACT, 1'b0);
    drain();
    for (int i = 0; i < 100; i++) send(flow_packet(STAGE_MAIN, 1'b1), "disabled");
    drain();
    program_table(1'b1, STAGE_MAIN, TABLE_EXACT, 1'b1);
    drain();

    // Read back the four positions of an inserted key
    $display("TEST exact read token");
    begin
      slot_t f;
      key_t key;
      hashes_t h;
      exact_entry_t expected;
      int found;
      int empty;
      f   = flows[0];
      key = model_main.make_key(f);
      h   = model_main.hashes(key, int'(f.meta.flags.epoch));
      foreach (model_main.entries[i])
      if (model_main.entries[i].key == key[511-:128]) expected = model_main.entries[i];
      read_results.delete();
      for (int w = 0; w < 4; w++) begin
        send(token_slot(
             STAGE_MAIN, TOK_EXACT_READ, 24'({3'(w), h[w][10:0]}), TOKEN_DATA_W'($urandom), 8'(w)),
             "read", 1'b1);
      end
      drain();
      found = 0;
      empty = 0;
      foreach (read_results[i]) begin
        if (read_results[i] == TOKEN_DATA_W'(expected)) found++;
        else if (read_results[i][$bits(exact_entry_t)-1-:2] == 2'b00) empty++;
        else begin
          // Another key may share one of the four positions
          foreach (model_main.entries[k]) begin
            if (read_results[i] == TOKEN_DATA_W'(model_main.entries[k])) empty++;
          end
        end
      end
      report("exact_read_token", read_results.size() == 4 && errors_in("read"
             ) == 0 && ((found == 1 && empty == 3) || (found == 0 && empty == 4)), $sformatf(
             "%0d reads, %0d hold the entry, %0d empty or other keys",
             read_results.size(),
             found,
             empty
             ));
      if (found == 0)
        report("exact_read_token_found_in_way", 1'b0, "entry not in a way (stashed?)");
    end

    // Modify an entry between two back-to-back packets
    $display("TEST token write between back-to-back packets");
    begin
      slot_t f;
      key_t key;
      exact_entry_t old_entry;
      exact_entry_t new_entry;
      int index;
      slot_t expect_old[$];
      slot_t expect_new[$];
      bit monotonic;
      bit saw_new;
      int old_count;
      int new_count;
      f   = flows[1];
      key = model_main.make_key(f);
      foreach (model_main.entries[i]) if (model_main.entries[i].key == key[511-:128]) index = i;
      old_entry = model_main.entries[index];
      new_entry = old_entry;
      new_entry.action_id = old_entry.action_id + 5'd1;
      new_entry.action_data = ~old_entry.action_data;
      // Model both outcomes for the packets behind the token
      for (int i = 0; i < 40; i++) begin
        slot_t p;
        p = f;
        p.phv.data = random_slot().phv.data;
        p.token = random_slot().token;
        expect_old.push_back(p);
      end
      drain();
      responses[0].delete();
      alternative_chosen.delete();
      send(expect_old[0], "before_token");
      send(token_slot(STAGE_MAIN, TOK_EXACT_MODIFY, '0, TOKEN_DATA_W'(new_entry), 8'hA5), "token");
      for (int i = 1; i < 40; i++) begin
        slot_t expected_new;
        key_t  unused_key;
        model_main.entries[index] = new_entry;
        expected_new = model_main.run(expect_old[i], unused_key);
        model_main.entries[index] = old_entry;
        // The monitor takes the first expectation from the model with the old entry
        send_either(expect_old[i], expected_new, "after_token");
      end
      timeout = 0;
      while (responses[0].size() == 0 && timeout < 5000) begin
        @(negedge clk);
        timeout++;
      end
      drain();
      model_main.entries[index] = new_entry;
      for (int i = 0; i < 20; i++) begin
        slot_t p;
        p = f;
        p.phv.data = random_slot().phv.data;
        send(p, "after_completion");
      end
      drain();
      monotonic = 1;
      saw_new   = 0;
      old_count = 0;
      new_count = 0;
      foreach (alternative_chosen[i]) begin
        if (alternative_chosen[i] == 1) begin
          saw_new = 1;
          new_count++;
        end else begin
          old_count++;
          if (saw_new) monotonic = 0;
        end
      end
`ifdef STAGE_STUBS
      report("token_write_between_packets", 1'b0, "not run: needs the real exact unit");
`else
      report("token_write_between_packets", errors_in("before_token") == 0 && errors_in(
             "after_token") == 0 && monotonic && errors_in("after_completion") == 0 && checked_in(
             "after_completion"
             ) > 0 && responses[0].size() > 0 && responses[0][0].status == STATUS_OK, $sformatf(
             "%0d back-to-back packets saw the old entry, %0d the new", old_count, new_count));
      // An exact command takes effect when the insertion engine completes it, and the engine
      // gets no free slot while packets arrive back to back, so the next packet sees the old entry
      report("token_write_next_packet_sees_old_until_completion",
             alternative_chosen.size() > 0 && alternative_chosen[0] == 0,
             "packet right behind the token");
`endif
    end

    // Results
    $display("TEST summary");
    report("crossbar_phv_and_metadata_bytes",
           xbar_errors == 0 && xbar_checked > 1000 &&
           model_main.cov_xbar[0] > 0 && model_main.cov_xbar[1] > 0 && model_main.cov_xbar[2] > 0,
           $sformatf("%0d keys checked", xbar_checked));
    begin
      int missing;
      missing = 0;
      for (int cls = 0; cls < 3; cls++) begin
        for (int op = 1; op <= 8; op++) begin
          for (int src = 0; src <= 5; src++) begin
            if (model_main.cov_alu[cls][op][src] + model_lpm.cov_alu[cls][op][src] == 0) missing++;
          end
        end
        for (int op = 9; op <= 10; op++)
        if (model_main.cov_alu[cls][op][0] + model_main.cov_alu[cls][op][1] == 0) missing++;
      end
      report("alu_ops_sources_classes", errors_in("applied") == 0 && missing == 0, $sformatf(
             "%0d applied packets, %0d combinations missing", checked_in("applied"), missing));
    end
    begin
      int missing;
      missing = 0;
      for (int i = 0; i < NUM_META_OPS; i++)
      for (int d = 0; d < 2; d++) if (model_main.cov_meta[i][d] == 0) missing++;
      report("metadata_ops", errors_in("applied") == 0 && missing == 0, $sformatf(
             "%0d combinations missing", missing));
    end
    report("drop_and_punt", errors_in("applied"
           ) == 0 && model_main.cov_disp[DISP_DROP] > 0 && model_main.cov_disp[DISP_PUNT] > 0,
           $sformatf(
           "%0d drops, %0d punts", model_main.cov_disp[DISP_DROP], model_main.cov_disp[DISP_PUNT]));
    begin
      int missing;
      missing = 0;
      for (int k = 0; k < 4; k++) begin
        for (int r = 0; r < 2; r++) begin
          if ((k != 0 || r == 1) && model_main.cov_pred[k][r] == 0) begin
            missing++;
            $display("  predicate kind %0d never gave %0d", k, r);
          end
        end
      end
      for (int c = 0; c < 6; c++) begin
        for (int r = 0; r < 2; r++) begin
          if (model_main.cov_cmp[c][r] == 0) begin
            missing++;
            $display("  compare %0d never gave %0d", c, r);
          end
        end
      end
      report("next_table_predicates", errors_in("applied") == 0 && missing == 0, $sformatf(
             "%0d outcomes missing", missing));
    end
    report("hit_and_default_on_miss", errors_in("applied"
           ) == 0 && model_main.hits > 100 && model_main.misses > 100 && model_lpm.hits > 10,
           $sformatf("%0d hits, %0d misses", model_main.hits, model_main.misses));
    report("slots_not_for_stage_unchanged", errors_in("pass") == 0 && errors_in("disabled"
           ) == 0 && errors_in("idle") == 0 && checked_in("pass") > 0 && checked_in("disabled") > 0,
           $sformatf("%0d slots", checked_in("pass") + checked_in("disabled")));
    report("parse_failed_untouched", errors_in("parse_fail") == 0 && checked_in("parse_fail") > 0,
           $sformatf("%0d packets", checked_in("parse_fail")));
    report("epochs_back_to_back", errors_in("epoch") == 0 && checked_in("epoch") > 0, $sformatf(
           "%0d packets", checked_in("epoch")));
    report(
        "latency_every_slot",
        total_errors == 0 && expect_main.size() <= MAIN_LATENCY && expect_lpm.size() <= LPM_LATENCY,
        $sformatf("%0d slots checked at 11 and 15 cycles", total_checked));

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
