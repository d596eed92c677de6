// Stage unit testbench

`timescale 1ns / 1ps

module tb_stage;
  import dtx_pkg::*;
  import dtx_lpm_pkg::*;
  import stage_tb_pkg::*;

  localparam stage_t STAGE_MAIN = 4'd3;
  localparam stage_t STAGE_LPM = 4'd1;
  localparam stage_t STAGE_TERN = 4'd2;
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
  localparam stage_features_t FEATURES_TERN = '{
      exact: 1'b1,
      ternary: 1'b1,
      lpm: 1'b0,
      stateful: 1'b1
  };
  localparam int MAIN_LATENCY = 11;
  localparam int LPM_LATENCY = 16;
  localparam int NUM_DUTS = 3;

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
  slot_t slot_tern;
  logic hash_busy[NUM_DUTS];
  logic [1:0] live[NUM_DUTS];
  logic exact_busy[NUM_DUTS];
  logic maint_req[NUM_DUTS];
  logic command_done[NUM_DUTS];
  response_t response[NUM_DUTS];
  logic init_done[NUM_DUTS];

  dtx_stage #(
      .FEATURES(FEATURES_MAIN)
  ) dut_main (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .stage_i         (STAGE_MAIN),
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
      .FEATURES(FEATURES_LPM)
  ) dut_lpm (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .stage_i         (STAGE_LPM),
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

  dtx_stage #(
      .FEATURES(FEATURES_TERN)
  ) dut_tern (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .stage_i         (STAGE_TERN),
      .slot_i          (slot_in),
      .slot_o          (slot_tern),
      .cfg_write_i     (cfg_in),
      .hash_busy_o     (hash_busy[2]),
      .exact_live_o    (live[2]),
      .exact_busy_o    (exact_busy[2]),
      .maint_req_o     (maint_req[2]),
      .command_done_o  (command_done[2]),
      .response_o      (response[2]),
      .response_ready_i(1'b1),
      .init_done_o     (init_done[2])
  );

  stage_model model_main;
  stage_model model_lpm;
  stage_model model_tern;

  // Driver and monitor state
  int cycle;
  bit stamp_time;
  slot_t slot_queue[$];
  string category_queue[$];
  bit ignore_queue[$];
  slot_t alternative_queue[$];
  bit has_alternative_queue[$];
  cfg_write_t cfg_queue[$];
  expect_c expect_main[int];
  expect_c expect_lpm[int];
  expect_c expect_tern[int];
  key_t key_expect[int];
  int errors[string];
  int checked[string];
  int total_errors;
  int total_checked;
  int xbar_checked;
  int xbar_errors;
  logic [TOKEN_DATA_W-1:0] read_results[$];
  int alternative_chosen[$];
  response_t responses[NUM_DUTS][$];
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
      expect_c e_tern;
      key_t key;
      slot_t alternative;

      cycle++;
      alternative = '0;
      check_output(slot_main, expect_main, MAIN_LATENCY, "main");
      check_output(slot_lpm, expect_lpm, LPM_LATENCY, "lpm");
      check_output(slot_tern, expect_tern, MAIN_LATENCY, "tern");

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
      // Stamp the pipe-entry time, which meters on one index need to advance by one per slot
      if (stamp_time) s.meta.timestamp = 32'(cycle);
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

      e_tern = new();
      e_tern.category = category;
      e_tern.ignore_data = ignore;
      e_tern.slot.push_back(model_tern.run(s, key));
      expect_tern[cycle] = e_tern;

      // Apply a configuration write after the models used the old configuration
      if (cfg_queue.size() > 0) begin
        cfg_in = cfg_queue.pop_front();
        model_main.write(cfg_in);
        model_lpm.write(cfg_in);
        model_tern.write(cfg_in);
      end else begin
        cfg_in = '0;
      end
    end
  end

  // Collect command responses
  always @(posedge clk) begin
    for (int d = 0; d < NUM_DUTS; d++) begin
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
      // Give the next two an equal value, so that EQ and NE also take their other outcome
      if (a == 12 || a == 13) begin
        int c;
        c = int'(mi.next.container) % 112;
        mi.next.kind = PRED_COMPARE;
        mi.next.container = 7'(c);
        mi.next.compare = (a == 12) ? CMP_EQ : CMP_NE;
        ins[c].op = ALU_SET;
        ins[c].src = OPD_IMM;
        ins[c].imm = 16'($urandom_range(2, 200));
        mi.next.imm = 32'(ins[c].imm & width_mask(c));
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
    d = (stage == STAGE_MAIN) ? 0 : (stage == STAGE_LPM) ? 1 : 2;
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
        if (s.token.stage inside {STAGE_MAIN, STAGE_LPM, STAGE_TERN}) s.token.stage = 4'd7;
        send(s, "pass");
      end else begin
        s = random_slot();
        s.kind = slot_kind_e'($urandom_range(0, 1) ? SLOT_EMPTY : 2'd3);
        send(s, "pass");
      end
    end
  endtask

  // Write one action of a stage from its 112 ALU instructions and its metadata instruction
  task automatic write_action(bit bank, stage_t stage, int action, alu_instr_t ins[112],
                              meta_instr_t mi);
    for (int s = 0; s < ACTION_META_SLICE; s++) begin
      alu_slice_t slice;
      for (int j = 0; j < 16; j++) slice[j] = ins[16*s+j];
      config_write(bank, CFG_ACTION, stage, action * 8 + s, CFG_DATA_W'(slice));
    end
    config_write(bank, CFG_ACTION, stage, action * 8 + 7, CFG_DATA_W'(mi));
  endtask

  // Give every action one stateful operation whose result feeds three ALUs
  task automatic program_stateful_actions(bit bank, stage_t stage);
    for (int a = 0; a < NUM_ACTIONS; a++) begin
      alu_instr_t  ins[112];
      meta_instr_t mi;
      foreach (ins[c]) ins[c] = '0;
      ins[0] = '{op: ALU_SET, src: OPD_IMM, select: 7'd0, imm: 16'(a)};
      ins[4] = '{op: ALU_XOR, src: OPD_STATEFUL, select: 7'd0, imm: 16'd0};
      ins[C16_BASE+3] = '{op: ALU_ADD, src: OPD_STATEFUL, select: 7'd0, imm: 16'd0};
      ins[C32_BASE+5] = '{op: ALU_SET, src: OPD_STATEFUL, select: 7'd0, imm: 16'd0};
      ins[C32_BASE+6] = '{op: ALU_SET, src: OPD_DATA, select: 7'd4, imm: 16'd0};
      mi = '0;
      mi.next.kind = PRED_ALWAYS;
      mi.next.next_true = TABLE_END;
      case (a % 7)
        0: mi.stateful = '{op: SF_REG_ADD, src: OPD_DATA, select: 7'd0};
        1: mi.stateful = '{op: SF_COUNT, src: OPD_IMM, select: 7'd0};
        2: mi.stateful = '{op: SF_REG_ADD, src: OPD_CONTAINER, select: 7'(C32_BASE + 7)};
        3: mi.stateful = '{op: SF_REG_MAX, src: OPD_META, select: 7'd16};
        4: mi.stateful = '{op: SF_REG_WRITE, src: OPD_HASH, select: 7'd1};
        5: mi.stateful = '{op: SF_REG_READ, src: OPD_IMM, select: 7'd0};
        default: mi.stateful = '{op: SF_REG_MIN, src: OPD_IMM, select: 7'h7F};
      endcase
      write_action(bank, stage, a, ins, mi);
    end
  endtask

  // Give every action a meter execution whose color feeds three ALUs
  task automatic program_meter_actions(bit bank, stage_t stage);
    for (int a = 0; a < NUM_ACTIONS; a++) begin
      alu_instr_t  ins[112];
      meta_instr_t mi;
      foreach (ins[c]) ins[c] = '0;
      ins[0] = '{op: ALU_SET, src: OPD_IMM, select: 7'd0, imm: 16'(a)};
      ins[4] = '{op: ALU_XOR, src: OPD_STATEFUL, select: 7'd0, imm: 16'd0};
      ins[C16_BASE+3] = '{op: ALU_ADD, src: OPD_STATEFUL, select: 7'd0, imm: 16'd0};
      ins[C32_BASE+5] = '{op: ALU_SET, src: OPD_STATEFUL, select: 7'd0, imm: 16'd0};
      mi = '0;
      mi.next.kind = PRED_ALWAYS;
      mi.next.next_true = TABLE_END;
      if (a % 2 == 0) mi.stateful = '{op: SF_METER, src: OPD_IMM, select: 7'd0};
      else mi.stateful = '{op: SF_METER_AWARE, src: OPD_CONTAINER, select: 7'd2};
      write_action(bank, stage, a, ins, mi);
    end
  endtask

  task automatic program_table_full(bit bank, stage_t stage, int kind, action_id_t action,
                                    action_data_t data, sf_index_src_e source, logic [1:0] sf_hash,
                                    logic [5:0] lsb);
    table_cfg_t t;
    t.enable = 1'b1;
    t.default_action = action;
    t.default_data = data;
    t.sf_index_src = source;
    t.sf_hash = sf_hash;
    t.sf_data_lsb = lsb;
    config_write(bank, CFG_TABLE, stage, kind, CFG_DATA_W'(t));
  endtask

  // Take key bytes below first from the same PHV bytes, the rest from 32-bit containers
  task automatic program_xbar_direct(bit bank, stage_t stage, int kind, int first);
    for (int slice = 0; slice < 2; slice++) begin
      xbar_slice_t x;
      for (int j = 0; j < 32; j++) begin
        int i;
        i = 32 * slice + j;
        x[j] = (i < first) ? 9'(i) : 9'(128 + i - first);
      end
      config_write(bank, CFG_XBAR, stage, kind * 2 + slice, CFG_DATA_W'(x));
    end
  endtask

  function automatic slot_t packet_for(stage_t stage, table_kind_e kind, bit epoch);
    slot_t s;
    s = random_slot();
    s.kind = SLOT_PACKET;
    s.meta.flags.parse_fail = 1'b0;
    s.meta.flags.epoch = epoch;
    s.meta.next_table = {stage, 4'(kind)};
    return s;
  endfunction

  // Fill PHV bytes 128 to 175 with non-zero values
  function automatic slot_t fill_high_key_bytes(slot_t s);
    slot_t o;
    o = s;
    for (int i = 0; i < 12; i++) o.phv.data.c32[i] = $urandom | 32'h01010101;
    return o;
  endfunction

  function automatic ternary_entry_t ternary_entry(logic [23:0] bytes, int count, bit valid,
                                                   logic [1:0] epoch_mask, action_id_t action);
    ternary_entry_t e;
    e = '0;
    e.valid = valid;
    e.epoch_mask = epoch_mask;
    e.action_id = action;
    e.action_data = {$urandom, $urandom};
    for (int b = 0; b < count; b++) begin
      e.value[TERNARY_KEY_W-1-8*b-:8] = bytes[23-8*b-:8];
      e.care[TERNARY_KEY_W-1-8*b-:8]  = 8'hFF;
    end
    return e;
  endfunction

  // LPM tables built from route lists
  logic [SEGMENT_ROW_W-1:0] segment_rows[int];
  pool_row_t pool_rows[int];

  typedef struct {
    int          level;
    logic [63:0] path;
    int          node;
  } trie_work_t;

  task automatic lpm_write(lpm_memory_e memory, int index, logic [TOKEN_DATA_W-1:0] data);
    lpm_addr_t addr;
    addr.memory = memory;
    addr.index  = LPM_INDEX_W'(index);
    send(token_slot(STAGE_LPM, TOK_LPM_WRITE, 24'(addr), data, 8'($urandom)), "lpm_write");
  endtask

  // Segment entries hold the next hop of a segment, or point at an array of 2^k next hops
  task automatic build_ipv4(route_t routes[$]);
    int segments[int];
    int pool_touched[int];
    int next_block;
    next_block = 8;
    foreach (routes[i]) begin
      if (routes[i].length <= 16) begin
        for (int k = 0; k < (1 << (16 - routes[i].length)); k++) begin
          segments[int'(routes[i].prefix[63:48])+k] = 1;
        end
      end else begin
        segments[int'(routes[i].prefix[63:48])] = 1;
      end
    end
    foreach (segments[segment]) begin
      int longest;
      int best;
      segment_entry_t entry;
      int row;
      longest = 16;
      foreach (routes[i]) begin
        if (routes[i].length > longest && int'(routes[i].prefix[63:48]) == segment) begin
          longest = routes[i].length;
        end
      end
      if (longest == 16) begin
        best = longest_match(routes, {16'(segment), 48'h0}, 16);
        entry = '0;
        entry.hop.next_hop = (best >= 0) ? next_hop_t'(routes[best].record) : '0;
      end else begin
        int k;
        int span;
        int block;
        k = longest - 16;
        span = ((1 << k) + POOL_BLOCK_ENTRIES - 1) / POOL_BLOCK_ENTRIES;
        block = ((next_block + span - 1) / span) * span;
        next_block = block + span;
        entry = '0;
        entry.pointer.is_pointer = 1'b1;
        entry.pointer.offset_length_m1 = 4'(k - 1);
        entry.pointer.block = POOL_BLOCK_W'(block);
        for (int j = 0; j < (1 << k); j++) begin
          int index;
          best  = longest_match(routes, {16'(segment), 16'(j << (16 - k)), 32'h0}, 32);
          index = block * POOL_BLOCK_ENTRIES + j;
          if (!pool_rows.exists(index / POOL_ROW_ENTRIES)) pool_rows[index/POOL_ROW_ENTRIES] = '0;
          pool_rows[index/POOL_ROW_ENTRIES][index%POOL_ROW_ENTRIES] =
              (best >= 0) ? next_hop_t'(routes[best].record) : '0;
          pool_touched[index/POOL_ROW_ENTRIES] = 1;
        end
      end
      row = segment / SEGMENT_ROW_ENTRIES;
      if (!segment_rows.exists(row)) segment_rows[row] = '0;
      segment_rows[row][16*(segment%SEGMENT_ROW_ENTRIES)+:16] = entry;
    end
    foreach (pool_touched[row]) lpm_write(LPM_MEM_POOL, row, TOKEN_DATA_W'(pool_rows[row]));
    foreach (segment_rows[row]) lpm_write(LPM_MEM_SEGMENT, row, TOKEN_DATA_W'(segment_rows[row]));
  endtask

  // Trie entries hold a child node and the best next hop so far
  task automatic build_ipv6(route_t routes[$]);
    trie_work_t work[$];
    int next_node[TRIE_LEVELS];
    foreach (next_node[l]) next_node[l] = 1;
    work.push_back('{level: 0, path: 64'h0, node: 0});
    while (work.size() > 0) begin
      trie_work_t w;
      w = work.pop_front();
      for (int b = 0; b < TRIE_FANOUT; b++) begin
        logic [63:0] address;
        int bits;
        int best;
        bit deeper;
        trie_entry_t entry;
        bits = TRIE_STRIDE * (w.level + 1);
        address = w.path | (64'(b) << (64 - bits));
        best = longest_match(routes, address, bits);
        deeper = 0;
        foreach (routes[i]) begin
          if (routes[i].length > bits && prefix_match(address, routes[i].prefix, bits)) deeper = 1;
        end
        entry = '0;
        entry.next_hop = (best >= 0) ? next_hop_t'(routes[best].record) : '0;
        if (deeper && w.level < TRIE_LEVELS - 1) begin
          entry.child = trie_node_t'(next_node[w.level+1]);
          next_node[w.level+1]++;
          work.push_back('{level: w.level + 1, path: address, node: int'(entry.child)});
        end
        if (entry != '0) begin
          lpm_write(trie_memory(3'(w.level)), w.node * TRIE_FANOUT + b, TOKEN_DATA_W'(entry));
        end
      end
    end
  endtask

  function automatic route_t make_route(logic [63:0] prefix, int length, int record);
    route_t r;
    r.prefix = prefix;
    r.length = length;
    r.record = record;
    r.action_id = 5'($urandom);
    r.action_data = {$urandom, $urandom};
    return r;
  endfunction

  // Return an address inside a route, random below its prefix
  function automatic logic [63:0] address_in(route_t r, int width);
    logic [63:0] address;
    logic [63:0] low;
    low = {$urandom, $urandom};
    if (r.length < 64) low = low & (64'hFFFF_FFFF_FFFF_FFFF >> r.length);
    else low = '0;
    address = r.prefix | low;
    if (width == 32) address[31:0] = '0;
    return address;
  endfunction

  int exact_ways_read;

  initial begin
    bit ok;
    int inserted;
    int failures;
    status_e status;
    int timeout;

    model_main = new(STAGE_MAIN, 1'b0, 1'b0);
    model_lpm = new(STAGE_LPM, 1'b1, 1'b0);
    model_tern = new(STAGE_TERN, 1'b0, 1'b1);
    cfg_in = '0;
    slot_in = '0;
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;

    // Reset and init
    $display("TEST reset and init");
    timeout = 0;
    while (!(init_done[0] && init_done[1] && init_done[2]) && timeout < 20000) begin
      @(negedge clk);
      timeout++;
    end
    report("init_done", init_done[0] && init_done[1] && init_done[2], $sformatf(
           "after %0d cycles", timeout));

    // Nothing is configured, so every slot passes unchanged
    $display("TEST unconfigured stage passes every slot");
    for (int i = 0; i < 300; i++) begin
      slot_t s;
      s = random_slot();
      if (i % 2 == 0) s = flow_packet(STAGE_MAIN, 1'($urandom));
      // Keep random tokens away from the exact units under test
      if (s.token.stage inside {STAGE_MAIN, STAGE_LPM, STAGE_TERN}) s.token.stage = 4'd7;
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

    // Check that exact lookups hash key bytes 0 to 15 alone
    $display("TEST exact hash input zeroing");
    begin
      slot_t zero_flows[$];
      int hits_before;
      int index_ops_before;
      for (int b = 0; b < 2; b++) begin
        for (int h = 0; h < 4; h++) begin
          hash_cfg_t hc;
          hc.polynomial = $urandom | 32'h1;
          hc.byte_mask  = '1;
          if (b == 1) hc = model_tern.hcfg[0][h];
          config_write(1'(b), CFG_HASH, STAGE_TERN, h, CFG_DATA_W'(hc));
          drain();
        end
        program_xbar_direct(1'(b), STAGE_TERN, TABLE_EXACT, 16);
        program_table_full(1'(b), STAGE_TERN, TABLE_EXACT, 5'($urandom), {$urandom, $urandom},
                           SF_INDEX_HASH, 2'd2, 6'd0);
        program_stateful_actions(1'(b), STAGE_TERN);
      end
      drain();
      timeout = 0;
      while (hash_busy[2] && timeout < 20000) begin
        @(negedge clk);
        timeout++;
      end
      inserted = 0;
      for (int i = 0; i < 8; i++) begin
        slot_t f;
        f = fill_high_key_bytes(packet_for(STAGE_TERN, TABLE_EXACT, 1'(i)));
        insert_flow(f, STAGE_TERN, model_tern, ok);
        if (ok) begin
          inserted++;
          zero_flows.push_back(f);
        end
      end
      drain();
      hits_before = model_tern.hits;
      index_ops_before = 0;
      foreach (model_tern.sf_ops[op]) index_ops_before += model_tern.sf_ops[op];
      for (int i = 0; i < 200; i++) begin
        slot_t p;
        p = zero_flows[$urandom_range(0, zero_flows.size()-1)];
        p = fill_high_key_bytes(p);
        p.phv.data.c16 = random_slot().phv.data.c16;
        p.token = random_slot().token;
        send(p, "exact_zero");
      end
      drain();
      report(
          "exact_hash_input_zeroed", inserted == 8 && errors_in("exact_zero") == 0 && checked_in(
          "exact_zero") == NUM_DUTS * 200 && model_tern.hits - hits_before == 200, $sformatf(
          "%0d of 200 packets with key bytes 16 to 63 non-zero hit", model_tern.hits - hits_before
          ));
      begin
        int index_ops;
        index_ops = 0;
        foreach (model_tern.sf_ops[op]) index_ops += model_tern.sf_ops[op];
        report("stateful_hash_index", errors_in("exact_zero"
               ) == 0 && index_ops - index_ops_before == 200, $sformatf(
               "%0d operations indexed by hash 2", index_ops - index_ops_before));
      end
    end

    // Check ternary priority, epoch masks and the valid bit
    $display("TEST ternary hit, miss and priority");
    begin
      int random_entries;
      int read_indices[7] = '{0, 1, 3, 10, 20, 30, 45};
      for (int b = 0; b < 2; b++) begin
        program_xbar_direct(1'(b), STAGE_TERN, TABLE_TERNARY, 20);
        program_table_full(1'(b), STAGE_TERN, TABLE_TERNARY, 5'(3 + b), {$urandom, $urandom},
                           SF_INDEX_NONE, 2'd0, 6'd0);
      end
      drain();
      send(token_slot(
           STAGE_TERN,
           TOK_TERNARY_WRITE,
           24'd1,
           TOKEN_DATA_W'(ternary_entry(
               24'hABCDEF, 3, 1'b1, 2'b10, 5'd21
           )),
           8'h01
           ), "ternary");
      send(token_slot(
           STAGE_TERN,
           TOK_TERNARY_WRITE,
           24'd3,
           TOKEN_DATA_W'(ternary_entry(
               24'hABCD00, 2, 1'b1, 2'b11, 5'd22
           )),
           8'h03
           ), "ternary");
      send(token_slot(
           STAGE_TERN,
           TOK_TERNARY_WRITE,
           24'd10,
           TOKEN_DATA_W'(ternary_entry(
               24'hAB0000, 1, 1'b1, 2'b11, 5'd23
           )),
           8'h0A
           ), "ternary");
      send(token_slot(
           STAGE_TERN,
           TOK_TERNARY_WRITE,
           24'd20,
           TOKEN_DATA_W'(ternary_entry(
               24'h000000, 0, 1'b0, 2'b11, 5'd24
           )),
           8'h14
           ), "ternary");
      send(token_slot(
           STAGE_TERN,
           TOK_TERNARY_WRITE,
           24'd30,
           TOKEN_DATA_W'(ternary_entry(
               24'h000000, 0, 1'b1, 2'b00, 5'd25
           )),
           8'h1E
           ), "ternary");
      random_entries = 0;
      for (int i = 40; i < 70; i++) begin
        ternary_entry_t e;
        e = ternary_entry(24'h0, 0, 1'b1, 2'b11, 5'($urandom));
        e.care = {$urandom, $urandom, $urandom, $urandom, $urandom};
        e.value = {$urandom, $urandom, $urandom, $urandom, $urandom} & e.care;
        send(token_slot(STAGE_TERN, TOK_TERNARY_WRITE, 24'(i), TOKEN_DATA_W'(e), 8'(i)), "ternary");
        random_entries++;
      end
      for (int i = 0; i < 300; i++) begin
        slot_t p;
        p = packet_for(STAGE_TERN, TABLE_TERNARY, 1'($urandom));
        case (i % 5)
          0: p.phv.data.c8[2:0] = {8'hEF, 8'hCD, 8'hAB};
          1: p.phv.data.c8[2:0] = {8'hEF ^ 8'($urandom_range(1, 255)), 8'hCD, 8'hAB};
          2: p.phv.data.c8[1:0] = {8'hCD ^ 8'($urandom_range(1, 255)), 8'hAB};
          3: p.phv.data.c8[0] = 8'hAB ^ 8'($urandom_range(1, 255));
          default: begin
            p.phv.data.c8[2:0] = {8'hEF, 8'hCD, 8'hAB};
            p.meta.flags.epoch = 1'b0;
          end
        endcase
        send(p, "ternary");
        // Overwrite entry 0 between two back-to-back packets
        if (i == 150) begin
          send(token_slot(
               STAGE_TERN,
               TOK_TERNARY_WRITE,
               24'd0,
               TOKEN_DATA_W'(ternary_entry(
                   24'hAB0000, 1, 1'b1, 2'b11, 5'd26
               )),
               8'h00
               ), "ternary");
        end
      end
      foreach (read_indices[i]) begin
        send(token_slot(
             STAGE_TERN, TOK_TERNARY_READ, 24'(read_indices[i]), TOKEN_DATA_W'($urandom), 8'(i)),
             "ternary_read");
      end
      drain();
      report("ternary_hit_miss_priority", errors_in("ternary") == 0 && checked_in("ternary"
             ) > 300 && model_tern.ternary_hits.exists(0) && model_tern.ternary_hits.exists(1
             ) && model_tern.ternary_hits.exists(3) && model_tern.ternary_hits.exists(10
             ) && model_tern.ternary_hits.exists(-1) && !model_tern.ternary_hits.exists(20
             ) && !model_tern.ternary_hits.exists(30), $sformatf(
             "hits at 0/1/3/10: %0d/%0d/%0d/%0d, misses %0d",
             model_tern.ternary_hits.exists(
                 0
             ) ? model_tern.ternary_hits[0] : 0,
             model_tern.ternary_hits.exists(
                 1
             ) ? model_tern.ternary_hits[1] : 0,
             model_tern.ternary_hits.exists(
                 3
             ) ? model_tern.ternary_hits[3] : 0,
             model_tern.ternary_hits.exists(
                 10
             ) ? model_tern.ternary_hits[10] : 0,
             model_tern.ternary_hits.exists(
                 -1
             ) ? model_tern.ternary_hits[-1] : 0
             ));
      report("ternary_read_token", errors_in("ternary_read") == 0 && checked_in("ternary_read"
             ) == NUM_DUTS * 7, $sformatf("%0d reads", checked_in("ternary_read") / NUM_DUTS));
    end

    // Check LPM routes through the stage at the 16-cycle latency
    $display("TEST LPM IPv4 and IPv6 hits");
    begin
      route_t routes4[$];
      route_t routes6[$];
      logic [63:0] misses4[$];
      logic [63:0] misses6[$];
      for (int b = 0; b < 2; b++) begin
        program_xbar_direct(1'(b), STAGE_LPM, TABLE_LPM4, 20);
        program_xbar_direct(1'(b), STAGE_LPM, TABLE_LPM6, 20);
        program_table_full(1'(b), STAGE_LPM, TABLE_LPM4, 5'(30), {$urandom, $urandom},
                           SF_INDEX_NONE, 2'd0, 6'd0);
        program_table_full(1'(b), STAGE_LPM, TABLE_LPM6, 5'(31), {$urandom, $urandom},
                           SF_INDEX_NONE, 2'd0, 6'd0);
      end
      routes4.push_back(make_route({32'h0A01_0000, 32'h0}, 16, 5));
      routes4.push_back(make_route({32'h0A02_0000, 32'h0}, 16, 7));
      routes4.push_back(make_route({32'h0A02_0300, 32'h0}, 24, 6));
      routes4.push_back(make_route({32'h0A02_0380, 32'h0}, 25, 8));
      routes4.push_back(make_route({32'hC0A8_0000, 32'h0}, 15, 9));
      routes4.push_back(make_route({32'hAC10_0500, 32'h0}, 24, 10));
      routes4.push_back(make_route({32'h0A03_0001, 32'h0}, 32, 16));
      routes6.push_back(make_route(64'h2001_0DB8_0000_0000, 32, 11));
      routes6.push_back(make_route(64'h2001_0DB8_0001_0000, 48, 12));
      routes6.push_back(make_route(64'h2001_0DB8_0001_0002, 64, 13));
      routes6.push_back(make_route(64'h2001_0DC0_0000_0000, 28, 14));
      routes6.push_back(make_route(64'hFE80_0000_0000_0000, 16, 15));
      misses4.push_back({32'h0B00_0001, 32'h0});
      misses4.push_back({32'hAC10_0601, 32'h0});
      misses4.push_back({32'h0A03_0002, 32'h0});
      misses6.push_back(64'h3000_0000_0000_0001);
      misses6.push_back(64'h2001_0DB9_0000_0000);
      misses6.push_back(64'h2001_0DD0_0000_0000);
      build_ipv4(routes4);
      build_ipv6(routes6);
      foreach (routes4[i]) begin
        lpm_record_t r;
        r.action_id   = routes4[i].action_id;
        r.action_data = routes4[i].action_data;
        lpm_write(LPM_MEM_RECORD, routes4[i].record, TOKEN_DATA_W'(r));
      end
      foreach (routes6[i]) begin
        lpm_record_t r;
        r.action_id   = routes6[i].action_id;
        r.action_data = routes6[i].action_data;
        lpm_write(LPM_MEM_RECORD, routes6[i].record, TOKEN_DATA_W'(r));
      end
      drain();
      model_lpm.routes4 = routes4;
      model_lpm.routes6 = routes6;
      for (int i = 0; i < 400; i++) begin
        slot_t p;
        logic [63:0] address;
        bit v6;
        v6 = (i % 2 == 1);
        p  = packet_for(STAGE_LPM, v6 ? TABLE_LPM6 : TABLE_LPM4, 1'($urandom));
        if ($urandom_range(0, 5) == 0) begin
          address = v6 ? misses6[$urandom_range(0, 2)] : misses4[$urandom_range(0, 2)];
        end else if (v6) begin
          address = address_in(routes6[$urandom_range(0, routes6.size()-1)], 64);
        end else begin
          address = address_in(routes4[$urandom_range(0, routes4.size()-1)], 32);
        end
        for (int b = 0; b < (v6 ? 8 : 4); b++) p.phv.data.c8[b] = address[63-8*b-:8];
        send(p, "lpm");
      end
      foreach (routes4[i]) begin
        send(token_slot(
             STAGE_LPM,
             TOK_LPM_READ,
             {
               4'(LPM_MEM_RECORD), 20'(routes4[i].record)
             },
             TOKEN_DATA_W'($urandom),
             8'(i)
             ), "lpm_read");
      end
      drain();
      report("lpm_ipv4_through_stage", errors_in("lpm"
             ) == 0 && model_lpm.lpm_hits[2] > 100 && model_lpm.lpm_misses[2] > 0, $sformatf(
             "%0d hits, %0d misses at %0d cycles",
             model_lpm.lpm_hits[2],
             model_lpm.lpm_misses[2],
             LPM_LATENCY
             ));
      report("lpm_ipv6_through_stage", errors_in("lpm"
             ) == 0 && model_lpm.lpm_hits[3] > 100 && model_lpm.lpm_misses[3] > 0, $sformatf(
             "%0d hits, %0d misses at %0d cycles",
             model_lpm.lpm_hits[3],
             model_lpm.lpm_misses[3],
             LPM_LATENCY
             ));
      report("lpm_tokens_through_stage", errors_in("lpm_write") == 0 && errors_in("lpm_read"
             ) == 0 && checked_in("lpm_read") == NUM_DUTS * routes4.size(), $sformatf(
             "%0d writes, %0d record reads",
             checked_in(
                 "lpm_write"
             ) / NUM_DUTS,
             checked_in(
                 "lpm_read"
             ) / NUM_DUTS
             ));
    end

    // Check stateful operations on back-to-back packets against the serial model
    $display("TEST stateful register add and counter update");
    begin
      logic [11:0] hot;
      slot_t main_flows[$];
      action_data_t hot_data;
      hot = 12'h5A3;
      foreach (flows[i])
      if (flows[i].meta.next_table[7:4] == STAGE_MAIN) main_flows.push_back(flows[i]);
      for (int b = 0; b < 2; b++) begin
        hot_data = {$urandom, $urandom};
        hot_data[19:8] = hot;
        program_table_full(1'(b), STAGE_MAIN, TABLE_EXACT, 5'(b * 1), hot_data, SF_INDEX_DATA, 2'd0,
                           6'd8);
        program_stateful_actions(1'(b), STAGE_MAIN);
      end
      drain();
      for (int i = 0; i < 600; i++) begin
        int pick;
        slot_t p;
        pick = $urandom_range(0, 99);
        if (pick < 55) begin
          p = packet_for(STAGE_MAIN, TABLE_EXACT, ($urandom_range(0, 3) == 0));
          send(p, "stateful");
        end else if (pick < 80) begin
          p = main_flows[$urandom_range(0, main_flows.size()-1)];
          p.token = random_slot().token;
          send(p, "stateful");
        end else if (pick < 88) begin
          send(token_slot(
               STAGE_MAIN,
               $urandom_range(
                   0, 1
               ) ? TOK_REG_READ : TOK_COUNTER_READ,
               24'(hot),
               TOKEN_DATA_W'($urandom),
               8'(i)
               ), "stateful");
        end else if (pick < 92) begin
          send(token_slot(
               STAGE_MAIN,
               $urandom_range(
                   0, 1
               ) ? TOK_REG_WRITE : TOK_COUNTER_WRITE,
               24'(hot),
               {
                 $urandom, $urandom, $urandom, $urandom
               },
               8'(i)
               ), "stateful");
        end else begin
          p = random_slot();
          p.kind = SLOT_EMPTY;
          send(p, "stateful");
        end
      end
      send(token_slot(STAGE_MAIN, TOK_REG_READ, 24'(hot), '0, 8'hF0), "stateful");
      send(token_slot(STAGE_MAIN, TOK_COUNTER_READ, 24'(hot), '0, 8'hF1), "stateful");
      drain();
      report("stateful_register_add_back_to_back", errors_in("stateful"
             ) == 0 && model_main.sf_ops[SF_REG_ADD] > 100 && model_main.sf_back_to_back > 100,
             $sformatf(
             "%0d adds, %0d operations on the index of the packet before",
             model_main.sf_ops[SF_REG_ADD],
             model_main.sf_back_to_back
             ));
      report("stateful_counter_update", errors_in("stateful"
             ) == 0 && model_main.sf_ops[SF_COUNT] > 50, $sformatf(
             "%0d counter updates", model_main.sf_ops[SF_COUNT]));
      report("stateful_result_as_alu_operand", errors_in("stateful"
             ) == 0 && model_main.sf_nonzero > 100, $sformatf(
             "%0d non-zero results fed to the ALUs", model_main.sf_nonzero));
    end

    // Check meter colors used by the ALUs in the cycle after the meter compute
    $display("TEST stateful meter color into the ALUs");
    begin
      logic [11:0] hot;
      slot_t main_flows[$];
      action_data_t hot_data;
      logic [255:0] meter;
      int seen_before[3];
      int back_to_back_before;
      int missing_color;
      hot = 12'h9C6;
      foreach (flows[i])
      if (flows[i].meta.next_table[7:4] == STAGE_MAIN) main_flows.push_back(flows[i]);
      for (int b = 0; b < 2; b++) begin
        hot_data = {$urandom, $urandom};
        hot_data[19:8] = hot;
        program_table_full(1'(b), STAGE_MAIN, TABLE_EXACT, 5'(b * 1), hot_data, SF_INDEX_DATA, 2'd0,
                           6'd8);
        program_meter_actions(1'(b), STAGE_MAIN);
      end
      drain();
      foreach (seen_before[c]) seen_before[c] = model_main.meters.colors_seen[c];
      back_to_back_before = model_main.sf_back_to_back;
      stamp_time = 1'b1;

      // Committed 150 and peak 255 bytes per cycle against about 320 bytes of packets per cycle
      meter = '0;
      meter[23:0] = 24'(150 << 16);
      meter[47:24] = 24'(255 << 16);
      meter[71:48] = 24'd3000;
      meter[95:72] = 24'd6000;
      meter[135:96] = 40'(3000) << 16;
      meter[175:136] = 40'(6000) << 16;
      send(token_slot(STAGE_MAIN, TOK_METER_WRITE, 24'(hot), TOKEN_DATA_W'(meter), 8'h10), "meter");
      for (int i = 0; i < 800; i++) begin
        int pick;
        slot_t p;
        pick = $urandom_range(0, 99);
        if (pick < 55) begin
          p = packet_for(STAGE_MAIN, TABLE_EXACT, ($urandom_range(0, 3) == 0));
          p.meta.pkt_len = 16'($urandom_range(64, 700));
          send(p, "meter");
        end else if (pick < 85) begin
          p = main_flows[$urandom_range(0, main_flows.size()-1)];
          p.token = random_slot().token;
          p.meta.pkt_len = 16'($urandom_range(64, 700));
          send(p, "meter");
        end else if (pick < 90) begin
          send(token_slot(STAGE_MAIN, TOK_METER_READ, 24'(hot), '0, 8'(i)), "meter");
        end else begin
          p = random_slot();
          p.kind = SLOT_EMPTY;
          send(p, "meter");
        end
      end
      send(token_slot(STAGE_MAIN, TOK_METER_READ, 24'(hot), '0, 8'hF2), "meter");
      drain();
      stamp_time = 1'b0;
      missing_color = 0;
      foreach (seen_before[c]) begin
        if (model_main.meters.colors_seen[c] == seen_before[c]) missing_color++;
      end
      report("stateful_meter_color_to_alu", errors_in("meter"
             ) == 0 && missing_color == 0 && model_main.sf_back_to_back - back_to_back_before > 100,
             $sformatf(
             "%0d green, %0d yellow, %0d red, %0d on the index of the packet before",
             model_main.meters.colors_seen[0] - seen_before[0],
             model_main.meters.colors_seen[1] - seen_before[1],
             model_main.meters.colors_seen[2] - seen_before[2],
             model_main.sf_back_to_back - back_to_back_before
             ));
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
    report("latency_every_slot",
           total_errors == 0 && expect_main.size() <= MAIN_LATENCY && expect_lpm.size() <= LPM_LATENCY &&
        expect_tern.size() <= MAIN_LATENCY,
           $sformatf("%0d slots checked at 11 and 16 cycles", total_checked));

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
