// Configuration unit testbench



module tb_dtx_config;
  import dtx_pkg::*;
  import dtx_reg_pkg::*;

  localparam int unsigned NUM_STAGES = 4;
  localparam int unsigned PIPE_LATENCY = 30;
  localparam int unsigned HASH_BUSY_MAX_DELAY = 6;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Give the asynchronous reset a falling edge before the first clock edge
  initial #1 rst_n = 1'b0;

  always #5 clk = !clk;

  // AXI4-Lite master signals
  logic [15:0] awaddr = '0;
  logic awvalid = 1'b0;
  logic awready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready = 1'b0;
  logic [15:0] araddr = '0;
  logic arvalid = 1'b0;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready = 1'b0;

  // Unit ports
  cfg_write_t cfg_write;
  bank_regs_t [1:0] bank_regs;
  epoch_t active_epoch;
  logic admit_enable;
  pkt_len_t [NUM_SOURCES-1:0] frame_limit;
  logic [NUM_REASONS-1:0] punt_mask;
  logic [NUM_SOURCES-1:0] admit = '0;
  epoch_t [NUM_SOURCES-1:0] admit_epoch = '0;
  pipe_exit_t exit_event = '0;
  logic [NUM_STAGES-1:0] hash_busy;
  logic [NUM_STAGES-1:0][1:0] exact_live = '0;
  logic [NUM_STAGES-1:0] exact_busy = '0;
  logic init_done = 1'b0;
  logic token_valid;
  token_t token;
  logic token_pop;
  logic [NUM_STAGES-1:0] command_done;
  response_t [NUM_STAGES-1:0] response;
  logic [NUM_STAGES-1:0] response_ready;
  response_t pipe_response;

  dtx_config #(
      .NUM_STAGES(NUM_STAGES),
      .BUILD     (BUILD_INGRESS)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_awaddr_i (awaddr),
      .s_axil_awvalid_i(awvalid),
      .s_axil_awready_o(awready),
      .s_axil_wdata_i  (wdata),
      .s_axil_wstrb_i  (wstrb),
      .s_axil_wvalid_i (wvalid),
      .s_axil_wready_o (wready),
      .s_axil_bresp_o  (bresp),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (bready),
      .s_axil_araddr_i (araddr),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (rready),
      .cfg_write_o     (cfg_write),
      .bank_regs_o     (bank_regs),
      .active_epoch_o  (active_epoch),
      .admit_enable_o  (admit_enable),
      .frame_limit_o   (frame_limit),
      .punt_mask_o     (punt_mask),
      .admit_i         (admit),
      .admit_epoch_i   (admit_epoch),
      .exit_i          (exit_event),
      .hash_busy_i     (hash_busy),
      .exact_live_i    (exact_live),
      .exact_busy_i    (exact_busy),
      .init_done_i     (init_done),
      .token_valid_o   (token_valid),
      .token_o         (token),
      .token_pop_i     (token_pop),
      .command_done_i  (command_done),
      .response_i      (response),
      .response_ready_o(response_ready),
      .pipe_response_i (pipe_response)
  );

  // Test bookkeeping
  int passed = 0;
  int failed = 0;
  int errors = 0;
  string test_name;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $display("    FAIL %s: %s", test_name, message);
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

  // Reference register model, written from the register description
  logic model_enable;
  logic [NUM_SOURCES-1:0][31:0] model_frame_limit;
  logic [1:0][31:0] model_punt;
  logic [31:0] model_token_addr;
  logic [STAGING_WORDS-1:0][31:0] model_staging;
  bit model_committed;
  bit model_active;

  function automatic void model_reset();
    model_enable = 1'b0;
    for (int s = 0; s < NUM_SOURCES; s++) model_frame_limit[s] = 32'd9216;
    model_punt = '0;
    model_token_addr = '0;
    model_staging = '0;
    model_committed = 0;
    model_active = 0;
  endfunction

  function automatic logic [31:0] strobe_merge(logic [31:0] old_word, logic [31:0] new_word,
                                               logic [3:0] strobe);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) merged[8*b+:8] = strobe[b] ? new_word[8*b+:8] : old_word[8*b+:8];
    return merged;
  endfunction

  // Expected outcome of a write to a plain storage register, or of a read of one
  function automatic bit model_storage(input logic [15:0] addr);
    if (addr == REG_CONTROL || addr == REG_PUNT_MASK_LO || addr == REG_PUNT_MASK_HI) return 1;
    if (addr == REG_FRAME_LIMIT0 || addr == REG_FRAME_LIMIT1 || addr == REG_FRAME_LIMIT_CPU)
      return 1;
    if (addr == REG_TOKEN_ADDR) return 1;
    if (addr >= REG_STAGING && addr < REG_STAGING + 4 * STAGING_WORDS) return 1;
    return 0;
  endfunction

  function automatic void model_write(input logic [15:0] addr, input logic [31:0] data,
                                      input logic [3:0] strobe);
    logic [31:0] merged;
    case (addr)
      REG_CONTROL: if (strobe[0]) model_enable = data[0];
      REG_PUNT_MASK_LO: model_punt[0] = strobe_merge(model_punt[0], data, strobe);
      REG_PUNT_MASK_HI: model_punt[1] = strobe_merge(model_punt[1], data, strobe);
      REG_TOKEN_ADDR:
      model_token_addr = strobe_merge(model_token_addr, data, strobe) & 32'h00FF_FFFF;
      REG_FRAME_LIMIT0, REG_FRAME_LIMIT1, REG_FRAME_LIMIT_CPU: begin
        int s;
        s = (addr - REG_FRAME_LIMIT0) / 4;
        merged = strobe_merge(model_frame_limit[s], data, strobe);
        model_frame_limit[s] = (merged > 9216) ? 32'd9216 : merged;
      end
      default: begin
        if (addr >= REG_STAGING && addr < REG_STAGING + 4 * STAGING_WORDS) begin
          model_staging[(addr-REG_STAGING)/4] =
              strobe_merge(model_staging[(addr-REG_STAGING)/4], data, strobe);
        end
      end
    endcase
  endfunction

  function automatic logic [31:0] model_read_storage(input logic [15:0] addr);
    case (addr)
      REG_CONTROL: return {31'b0, model_enable};
      REG_PUNT_MASK_LO: return model_punt[0];
      REG_PUNT_MASK_HI: return model_punt[1];
      REG_TOKEN_ADDR: return model_token_addr;
      REG_FRAME_LIMIT0: return model_frame_limit[0];
      REG_FRAME_LIMIT1: return model_frame_limit[1];
      REG_FRAME_LIMIT_CPU: return model_frame_limit[2];
      default: return model_staging[(addr-REG_STAGING)/4];
    endcase
  endfunction

  // Event monitor: reference counts of every counter
  longint mon_pkt_in[NUM_SOURCES];
  longint mon_pkt_out[NUM_SOURCES];
  longint mon_drop[NUM_REASONS];
  longint mon_punt[NUM_REASONS];
  longint mon_error[NUM_REASONS];
  longint mon_inflight[2];

  function automatic void monitor_clear();
    for (int s = 0; s < NUM_SOURCES; s++) begin
      mon_pkt_in[s]  = 0;
      mon_pkt_out[s] = 0;
    end
    for (int r = 0; r < NUM_REASONS; r++) begin
      mon_drop[r]  = 0;
      mon_punt[r]  = 0;
      mon_error[r] = 0;
    end
    mon_inflight[0] = 0;
    mon_inflight[1] = 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (admit[s]) begin
          mon_pkt_in[s]++;
          mon_inflight[admit_epoch[s]]++;
        end
      end
      if (exit_event.valid) begin
        mon_pkt_out[exit_event.meta.flags.src]++;
        mon_inflight[exit_event.meta.flags.epoch]--;
        if (exit_event.meta.flags.drop) mon_drop[exit_event.meta.reason]++;
        if (exit_event.meta.flags.punt) mon_punt[exit_event.meta.reason]++;
        if (exit_event.meta.flags.parse_fail) mon_error[exit_event.meta.reason]++;
        if (exit_event.meta.flags.oversize) mon_error[RSN_OVERSIZE]++;
        else if (exit_event.meta.flags.rx_error) mon_error[RSN_RX_ERROR]++;
      end
    end
  end

  function automatic logic [31:0] monitor_value(input logic [15:0] addr);
    if (addr >= REG_PKT_IN && addr < REG_PKT_IN + 12) return 32'(mon_pkt_in[(addr-REG_PKT_IN)/4]);
    if (addr >= REG_PKT_OUT && addr < REG_PKT_OUT + 12)
      return 32'(mon_pkt_out[(addr-REG_PKT_OUT)/4]);
    if (addr >= REG_DROP_COUNT && addr < REG_DROP_COUNT + 256)
      return 32'(mon_drop[(addr-REG_DROP_COUNT)/4]);
    if (addr >= REG_PUNT_COUNT && addr < REG_PUNT_COUNT + 256)
      return 32'(mon_punt[(addr-REG_PUNT_COUNT)/4]);
    if (addr >= REG_PARSE_ERROR_COUNT && addr < REG_PARSE_ERROR_COUNT + 256) begin
      return 32'(mon_error[(addr-REG_PARSE_ERROR_COUNT)/4]);
    end
    if (addr == REG_INFLIGHT0) return 32'(mon_inflight[0]);
    if (addr == REG_INFLIGHT1) return 32'(mon_inflight[1]);
    return 32'hDEAD_BEEF;
  endfunction

  // AXI4-Lite master: drive and sample at the falling edge
  int aw_delay = 0;
  int w_delay = 0;
  int b_delay = 0;
  int r_delay = 0;
  logic [31:0] read_snapshot;
  bit take_snapshot = 0;

  task automatic send_aw(input logic [15:0] addr);
    repeat (aw_delay) @(negedge clk);
    awaddr  = addr;
    awvalid = 1'b1;
    #1;
    while (!awready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    awvalid = 1'b0;
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strobe);
    repeat (w_delay) @(negedge clk);
    wdata  = data;
    wstrb  = strobe;
    wvalid = 1'b1;
    #1;
    while (!wready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    wvalid = 1'b0;
  endtask

  task automatic take_b(output logic [1:0] resp);
    repeat (b_delay) @(negedge clk);
    bready = 1'b1;
    #1;
    while (!bvalid) begin
      @(negedge clk);
      #1;
    end
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  // Start at a falling edge
  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe, output logic [1:0] resp);
    fork
      send_aw(addr);
      send_w(data, strobe);
      take_b(resp);
    join
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    araddr  = addr;
    arvalid = 1'b1;
    #1;
    while (!arready) begin
      @(negedge clk);
      #1;
    end
    if (take_snapshot) read_snapshot = monitor_value(addr);
    @(negedge clk);
    arvalid = 1'b0;
    repeat (r_delay) @(negedge clk);
    rready = 1'b1;
    #1;
    while (!rvalid) begin
      @(negedge clk);
      #1;
    end
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic write_expect(input logic [15:0] addr, input logic [31:0] data,
                              input logic [1:0] expected, input string what);
    logic [1:0] resp;
    axi_write(addr, data, 4'hF, resp);
    check(resp == expected, $sformatf(
          "%s: write 0x%04h response %0d, expected %0d", what, addr, resp, expected));
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    check(resp == RESP_OKAY, $sformatf("%s: read 0x%04h response %0d", what, addr, resp));
    check(data == expected, $sformatf(
          "%s: read 0x%04h = 0x%08h, expected 0x%08h", what, addr, data, expected));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Stage stubs: command queues, responses and the hash constant engine
  int command_period = 40;
  token_t stage_command[NUM_STAGES][$];
  int stage_max_depth[NUM_STAGES];
  int stage_overflow = 0;
  response_t stage_response_q[NUM_STAGES];
  int stage_timer[NUM_STAGES];
  logic [NUM_STAGES-1:0] command_done_q;
  int hash_delay = 3;
  int hash_busy_cycles = 20;
  int hash_countdown[NUM_STAGES];
  int hash_busy_left[NUM_STAGES];
  logic [NUM_STAGES-1:0] hash_busy_q;
  bit stub_hash_enable = 1;

  assign command_done = command_done_q;
  assign hash_busy = hash_busy_q;

  always_comb begin
    for (int s = 0; s < NUM_STAGES; s++) response[s] = stage_response_q[s];
  end

  function automatic status_e stub_status(input logic [7:0] tag);
    return status_e'(tag % 7);
  endfunction

  function automatic logic [TOKEN_DATA_W-1:0] stub_data(input logic [7:0] tag, input stage_t stage);
    logic [TOKEN_DATA_W-1:0] data;
    for (int w = 0; w < TOKEN_DATA_W / 32; w++) data[32*w+:32] = {8'(w), 4'(stage), 12'h0, tag};
    return data;
  endfunction

  // Pipe stub: takes a token in one slot of every sink_period, returns reads after PIPE_LATENCY
  int sink_period = 16;
  bit sink_enable = 1;
  int sink_phase = 0;
  token_t sunk_tokens[$];
  response_t pipe_line[PIPE_LATENCY];
  response_t pipe_response_q;
  int read_token_blocked = 0;
  int command_token_blocked = 0;

  assign token_pop = token_valid && sink_enable && (sink_phase == 0);
  assign pipe_response = pipe_response_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sink_phase <= 0;
      pipe_response_q <= '0;
      for (int i = 0; i < PIPE_LATENCY; i++) pipe_line[i] <= '0;
      for (int s = 0; s < NUM_STAGES; s++) begin
        stage_response_q[s] <= '0;
        stage_timer[s] <= 0;
        hash_countdown[s] <= 0;
        hash_busy_left[s] <= 0;
        stage_command[s].delete();
      end
      command_done_q <= '0;
      hash_busy_q <= '0;
    end else begin
      response_t entering;
      sink_phase <= (sink_phase + 1) % sink_period;
      entering = '0;
      if (init_done) begin
        if (|(dut.u_tokens.stage_nonempty & dut.u_tokens.stage_head_read) &&
            !dut.u_tokens.read_room)
          read_token_blocked++;
        if (|(dut.u_tokens.stage_nonempty & dut.u_tokens.stage_head_command &
              ~dut.u_tokens.credit_free))
          command_token_blocked++;
      end
      if (token_pop) begin
        sunk_tokens.push_back(token);
        if (token_is_command(token.op)) begin
          if (token.stage < NUM_STAGES) begin
            stage_command[token.stage].push_back(token);
            if (stage_command[token.stage].size() > EXACT_CMD_DEPTH) stage_overflow++;
            if (stage_command[token.stage].size() > stage_max_depth[token.stage]) begin
              stage_max_depth[token.stage] = stage_command[token.stage].size();
            end
          end
        end
        if (token_is_read(token.op)) begin
          entering.valid = 1'b1;
          entering.stage = token.stage;
          entering.tag = token.tag;
          entering.status = STATUS_OK;
          entering.data = stub_data(token.tag, token.stage);
        end
      end
      pipe_line[0] <= entering;
      for (int i = 1; i < PIPE_LATENCY; i++) pipe_line[i] <= pipe_line[i-1];
      pipe_response_q <= pipe_line[PIPE_LATENCY-1];

      // Complete commands one per period when the response register is free
      for (int s = 0; s < NUM_STAGES; s++) begin
        logic done;
        done = 1'b0;
        if (stage_response_q[s].valid && response_ready[s]) begin
          stage_response_q[s].valid <= 1'b0;
        end
        if (stage_command[s].size() == 0) begin
          stage_timer[s] <= command_period;
        end else if (stage_timer[s] > 0) begin
          stage_timer[s] <= stage_timer[s] - 1;
        end else if (!stage_response_q[s].valid || response_ready[s]) begin
          token_t command;
          command = stage_command[s].pop_front();
          stage_response_q[s].valid <= 1'b1;
          stage_response_q[s].stage <= stage_t'(s);
          stage_response_q[s].tag <= command.tag;
          stage_response_q[s].status <= stub_status(command.tag);
          stage_response_q[s].data <= '0;
          stage_timer[s] <= command_period;
          done = 1'b1;
        end
        command_done_q[s] <= done;

        // Hash constant engine: rises hash_delay cycles after the write
        if (stub_hash_enable && cfg_write.valid && cfg_write.target == CFG_HASH &&
            cfg_write.stage == stage_t'(s)) begin
          hash_countdown[s] <= hash_delay;
        end else if (hash_countdown[s] > 1) begin
          hash_countdown[s] <= hash_countdown[s] - 1;
        end else if (hash_countdown[s] == 1) begin
          hash_countdown[s] <= 0;
          hash_busy_left[s] <= hash_busy_cycles;
        end
        if (hash_busy_left[s] > 0) hash_busy_left[s] <= hash_busy_left[s] - 1;
        hash_busy_q[s] <= (hash_busy_left[s] > 1) || (hash_countdown[s] == 1);
      end
    end
  end

  // Reset the unit and every reference
  task automatic do_reset(input int cycles = 4);
    @(negedge clk);
    rst_n = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    admit = '0;
    exit_event = '0;
    exact_live = '0;
    exact_busy = '0;
    repeat (cycles) @(negedge clk);
    model_reset();
    monitor_clear();
    sunk_tokens.delete();
    for (int s = 0; s < NUM_STAGES; s++) stage_max_depth[s] = 0;
    stage_overflow = 0;
    read_token_blocked = 0;
    command_token_blocked = 0;
    rst_n = 1'b1;
  endtask

  // Helpers for configuration and commit
  function automatic logic [31:0] cfg_word(input bit bank, input cfg_target_e target,
                                           input int stage, input int index);
    return (32'(bank) << CFG_WRITE_BANK_BIT) | (32'(target) << CFG_WRITE_TARGET_LSB) |
        (32'(stage) << CFG_WRITE_STAGE_LSB) | (32'(index) << CFG_WRITE_INDEX_LSB);
  endfunction

  function automatic logic [31:0] token_word(input int stage, input token_op_e op, input int tag);
    return (32'(stage) << TOKEN_CMD_STAGE_LSB) | (32'(op) << TOKEN_CMD_OP_LSB) |
        (32'(tag) << TOKEN_CMD_TAG_LSB);
  endfunction

  // Capture wide writes
  cfg_write_t seen_writes[$];

  always @(posedge clk) begin
    if (rst_n && cfg_write.valid) seen_writes.push_back(cfg_write);
  end

  task automatic enable_and_commit();
    write_expect(REG_CONTROL, 32'h1, RESP_OKAY, "enable");
    write_expect(REG_COMMIT, 32'h1, RESP_OKAY, "first commit");
    model_active = !model_active;
    model_committed = 1;
    idle(8);
  endtask

  // ------------------------------------------------------------------------------------
  // Tests

  // Every register reads its reset value
  task automatic test_reset_values();
    begin_test("reset_values");
    do_reset();
    init_done = 1'b0;
    read_expect(REG_ID, ID_VALUE, "id");
    read_expect(REG_BUILD, 32'(NUM_STAGES), "build");
    read_expect(REG_CONTROL, 0, "control");
    read_expect(REG_STATUS, 0, "status");
    read_expect(REG_COMMIT, 0, "commit");
    read_expect(REG_COMMIT_STATUS, 0, "commit status");
    read_expect(REG_INFLIGHT0, 0, "inflight 0");
    read_expect(REG_INFLIGHT1, 0, "inflight 1");
    read_expect(REG_FRAME_LIMIT0, 9216, "frame limit 0");
    read_expect(REG_FRAME_LIMIT1, 9216, "frame limit 1");
    read_expect(REG_FRAME_LIMIT_CPU, 9216, "frame limit cpu");
    read_expect(REG_PUNT_MASK_LO, 0, "punt lo");
    read_expect(REG_PUNT_MASK_HI, 0, "punt hi");
    read_expect(REG_CFG_WRITE, 0, "cfg write");
    read_expect(REG_TOKEN_ADDR, 0, "token addr");
    read_expect(REG_TOKEN_CMD, 0, "token cmd");
    read_expect(REG_TOKEN_STATUS, 0, "token status");
    read_expect(REG_RESP_STATUS, 0, "resp status");
    read_expect(REG_RESP_POP, 0, "resp pop");
    for (int w = 0; w < RESP_DATA_WORDS; w++)
      read_expect(16'(REG_RESP_DATA + 4 * w), 0, "resp data");
    for (int w = 0; w < STAGING_WORDS; w++) read_expect(16'(REG_STAGING + 4 * w), 0, "staging");
    for (int s = 0; s < NUM_SOURCES; s++) begin
      read_expect(16'(REG_PKT_IN + 4 * s), 0, "pkt in");
      read_expect(16'(REG_PKT_OUT + 4 * s), 0, "pkt out");
    end
    for (int r = 0; r < NUM_REASONS; r++) begin
      read_expect(16'(REG_DROP_COUNT + 4 * r), 0, "drop");
      read_expect(16'(REG_PUNT_COUNT + 4 * r), 0, "punt");
      read_expect(16'(REG_PARSE_ERROR_COUNT + 4 * r), 0, "error");
    end
    check(!admit_enable && active_epoch == 0 && !token_valid && !cfg_write.valid,
          "outputs at reset");
    check(bank_regs[0].first_table == TABLE_END && bank_regs[1].first_table == TABLE_END,
          "first table resets to the end marker");
    check(frame_limit[0] == 9216 && frame_limit[2] == 9216 && punt_mask == '0, "limits at reset");
    init_done = 1'b1;
    idle(1);
    read_expect(REG_STATUS, 32'h1, "status with init done");
    end_test();
  endtask

  // A write and a read presented in the first cycle after reset
  task automatic test_first_cycle();
    logic [ 1:0] wresp;
    logic [ 1:0] rresp_value;
    logic [31:0] data;
    begin_test("first_cycle_after_reset");
    @(negedge clk);
    rst_n = 1'b0;
    idle(3);
    model_reset();
    monitor_clear();
    // Present both channels as reset ends
    awaddr  = REG_STAGING;
    awvalid = 1'b1;
    wdata   = 32'hCAFE_0001;
    wstrb   = 4'hF;
    wvalid  = 1'b1;
    araddr  = REG_ID;
    arvalid = 1'b1;
    bready  = 1'b1;
    rready  = 1'b1;
    check(!awready && !wready && !arready, "no ready while in reset");
    rst_n = 1'b1;
    #0.1;
    check(awready && wready && arready, "ready in the first cycle after reset");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    while (!bvalid) @(negedge clk);
    wresp = bresp;
    while (!rvalid) @(negedge clk);
    data = rdata;
    rresp_value = rresp;
    @(negedge clk);
    bready = 1'b0;
    rready = 1'b0;
    check(wresp == RESP_OKAY, "first write okay");
    check(rresp_value == RESP_OKAY && data == ID_VALUE, "first read returns the id");
    model_write(REG_STAGING, 32'hCAFE_0001, 4'hF);
    read_expect(REG_STAGING, 32'hCAFE_0001, "first write landed");
    end_test();
  endtask

  // Random accesses with random channel order, strobes and delays
  task automatic test_register_rw();
    logic [15:0] storage[$];
    begin_test("register_read_write");
    do_reset();
    storage = {
      REG_CONTROL,
      REG_FRAME_LIMIT0,
      REG_FRAME_LIMIT1,
      REG_FRAME_LIMIT_CPU,
      REG_PUNT_MASK_LO,
      REG_PUNT_MASK_HI,
      REG_TOKEN_ADDR
    };
    for (int w = 0; w < STAGING_WORDS; w++) storage.push_back(16'(REG_STAGING + 4 * w));
    for (int i = 0; i < 400; i++) begin
      logic [15:0] addr;
      logic [31:0] data;
      logic [ 3:0] strobe;
      logic [ 1:0] resp;
      logic [31:0] value;
      addr = storage[$urandom_range(storage.size()-1)];
      data = $urandom;
      if (addr >= REG_FRAME_LIMIT0 && addr <= REG_FRAME_LIMIT_CPU && $urandom_range(1)) begin
        data = $urandom_range(16383);
      end
      strobe   = ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF;
      aw_delay = $urandom_range(3);
      w_delay  = $urandom_range(3);
      b_delay  = $urandom_range(2);
      r_delay  = $urandom_range(2);
      axi_write(addr, data, strobe, resp);
      model_write(addr, data, strobe);
      check(resp == RESP_OKAY, $sformatf("write 0x%04h response %0d", addr, resp));
      addr = storage[$urandom_range(storage.size()-1)];
      axi_read(addr, value, resp);
      check(resp == RESP_OKAY && value == model_read_storage(addr), $sformatf(
            "read 0x%04h = 0x%08h, expected 0x%08h", addr, value, model_read_storage(addr)));
    end
    aw_delay = 0;
    w_delay  = 0;
    b_delay  = 0;
    r_delay  = 0;
    // Outputs follow the registers
    check(
        frame_limit[0] == pkt_len_t'(model_frame_limit[0]) &&
          frame_limit[1] == pkt_len_t'(model_frame_limit[1]) &&
          frame_limit[2] == pkt_len_t'(model_frame_limit[2]),
        "frame_limit_o");
    check(punt_mask == {model_punt[1], model_punt[0]}, "punt_mask_o");
    end_test();
  endtask

  // Read-only registers, unmapped addresses, refused commands
  task automatic test_errors();
    logic [31:0] data;
    logic [ 1:0] resp;
    begin_test("slverr_cases");
    do_reset();
    init_done = 1'b1;
    write_expect(REG_ID, 32'h1, RESP_SLVERR, "id is read-only");
    write_expect(REG_STATUS, 32'h1, RESP_SLVERR, "status is read-only");
    write_expect(REG_COMMIT_STATUS, 32'h1, RESP_SLVERR, "commit status is read-only");
    write_expect(REG_INFLIGHT0, 32'h1, RESP_SLVERR, "inflight is read-only");
    write_expect(REG_TOKEN_STATUS, 32'h1, RESP_SLVERR, "token status is read-only");
    write_expect(REG_RESP_STATUS, 32'h1, RESP_SLVERR, "resp status is read-only");
    write_expect(REG_RESP_DATA, 32'h1, RESP_SLVERR, "resp data is read-only");
    write_expect(16'(REG_DROP_COUNT + 8), 32'h1, RESP_SLVERR, "counter is read-only");
    write_expect(16'h0FF0, 32'h1, RESP_SLVERR, "unmapped write");
    write_expect(REG_RESP_POP, 32'h1, RESP_SLVERR, "pop of an empty response buffer");
    axi_read(16'h0FF0, data, resp);
    check(resp == RESP_SLVERR && data == 0, "unmapped read");
    axi_read(16'h002C, data, resp);
    check(resp == RESP_SLVERR, "hole at 0x2C");
    axi_read(16'(REG_PKT_IN + 12), data, resp);
    check(resp == RESP_SLVERR, "fourth source counter");
    read_expect(REG_ID + 2, ID_VALUE, "byte offset ignored");
    write_expect(REG_CFG_WRITE, cfg_word(0, CFG_GLOBAL, 0, 0), RESP_SLVERR, "write to active bank");
    write_expect(REG_CFG_WRITE, cfg_word(1, cfg_target_e'(9), 0, 0), RESP_SLVERR, "bad target");
    write_expect(REG_CFG_WRITE, cfg_word(1, CFG_GLOBAL, 0, 3), RESP_SLVERR, "bad global index");
    write_expect(REG_CFG_WRITE, cfg_word(1, CFG_PARSE_TCAM, 0, 256), RESP_SLVERR, "bad tcam index");
    write_expect(REG_CFG_WRITE, cfg_word(1, CFG_XBAR, NUM_STAGES, 0), RESP_SLVERR, "bad stage");
    write_expect(REG_CFG_WRITE, cfg_word(1, CFG_XBAR, 0, 8), RESP_SLVERR, "bad xbar index");
    write_expect(REG_CFG_WRITE, cfg_word(1, CFG_HASH, 0, 4), RESP_SLVERR, "bad hash index");
    write_expect(REG_CFG_WRITE, cfg_word(1, CFG_TABLE, 0, 4), RESP_SLVERR, "bad table index");
    write_expect(REG_CFG_WRITE, cfg_word(1, CFG_ACTION, 0, 256), RESP_SLVERR, "bad action index");
    write_expect(REG_CFG_WRITE, cfg_word(1, CFG_EMIT, 0, 2), RESP_SLVERR, "bad emit index");
    write_expect(REG_CFG_WRITE, cfg_word(1, CFG_CSUM, 0, 4), RESP_SLVERR, "bad csum index");
    write_expect(REG_TOKEN_CMD, token_word(NUM_STAGES, TOK_EXACT_READ, 1), RESP_SLVERR,
                 "token bad stage");
    write_expect(REG_TOKEN_CMD, 32'(15) << TOKEN_CMD_OP_LSB, RESP_SLVERR, "token bad op");
    idle(4);
    check(seen_writes.size() == 0, "no wide write from refused requests");
    end_test();
  endtask

  // Write and read in the same cycle: the read returns the value from before the write
  task automatic test_same_cycle();
    logic [31:0] data;
    logic [ 1:0] wresp;
    logic [ 1:0] resp;
    begin_test("read_and_write_same_cycle");
    do_reset();
    for (int i = 0; i < 20; i++) begin
      logic [15:0] addr;
      logic [31:0] old_value;
      logic [31:0] new_value;
      addr = 16'(REG_STAGING + 4 * $urandom_range(STAGING_WORDS - 1));
      old_value = model_read_storage(addr);
      new_value = $urandom;
      @(negedge clk);
      fork
        axi_write(addr, new_value, 4'hF, wresp);
        axi_read(addr, data, resp);
      join
      model_write(addr, new_value, 4'hF);
      check(wresp == RESP_OKAY && resp == RESP_OKAY, "responses");
      check(data == old_value, $sformatf(
            "same-cycle read 0x%08h, expected old 0x%08h", data, old_value));
      read_expect(addr, new_value, "write landed");
    end
    // Pop and data read in the same cycle: the read sees the head before the pop
    end_test();
  endtask

  // Reset in the middle of each kind of transfer
  task automatic test_reset_mid_transfer();
    logic [31:0] data;
    logic [ 1:0] resp;
    begin_test("reset_mid_transfer");
    for (int variant = 0; variant < 4; variant++) begin
      do_reset();
      write_expect(REG_STAGING, 32'h1111_1111, RESP_OKAY, "setup");
      @(negedge clk);
      case (variant)
        0: begin  // address only
          awaddr  = REG_STAGING;
          awvalid = 1'b1;
        end
        1: begin  // data only
          wdata  = 32'h2222_2222;
          wstrb  = 4'hF;
          wvalid = 1'b1;
        end
        2: begin  // response pending
          awaddr  = REG_STAGING;
          awvalid = 1'b1;
          wdata   = 32'h3333_3333;
          wstrb   = 4'hF;
          wvalid  = 1'b1;
        end
        default: begin  // read pending
          araddr  = REG_ID;
          arvalid = 1'b1;
        end
      endcase
      @(negedge clk);
      awvalid = 1'b0;
      wvalid  = 1'b0;
      arvalid = 1'b0;
      idle(variant == 2 ? 3 : 1);
      rst_n = 1'b0;
      idle(2);
      model_reset();
      monitor_clear();
      rst_n = 1'b1;
      for (int c = 0; c < 6; c++) begin
        check(!bvalid && !rvalid, $sformatf("variant %0d: no stray response", variant));
        @(negedge clk);
      end
      read_expect(REG_STAGING, 0, "register cleared by reset");
      write_expect(REG_STAGING + 4, 32'h4444_4444, RESP_OKAY, "write after reset");
      read_expect(REG_STAGING + 4, 32'h4444_4444, "write after reset landed");
    end
    end_test();
  endtask

  // Wide writes, bank registers and the first commit
  task automatic test_cfg_write();
    logic [31:0] data;
    logic [ 1:0] resp;
    begin_test("cfg_write_and_bank_regs");
    do_reset();
    init_done = 1'b1;
    seen_writes.delete();
    for (int w = 0; w < STAGING_WORDS; w++) begin
      write_expect(16'(REG_STAGING + 4 * w), 32'hA500_0000 | 32'(w), RESP_OKAY, "staging");
    end
    write_expect(REG_CFG_WRITE, cfg_word(1, CFG_ACTION, 3, 255), RESP_OKAY, "action write");
    write_expect(REG_CFG_WRITE, cfg_word(1, CFG_PARSE_ACTION, 0, 17), RESP_OKAY, "parse action");
    idle(2);
    check(seen_writes.size() == 2, $sformatf("%0d wide writes", seen_writes.size()));
    if (seen_writes.size() == 2) begin
      check(
          seen_writes[0].bank == 1 && seen_writes[0].target == CFG_ACTION &&
            seen_writes[0].stage == 3 && seen_writes[0].index == 255,
          "first write address");
      for (int w = 0; w < STAGING_WORDS; w++) begin
        check(seen_writes[0].data[32*w+:32] == (32'hA500_0000 | 32'(w)), "first write data");
      end
      check(seen_writes[1].target == CFG_PARSE_ACTION && seen_writes[1].index == 17,
            "second write");
    end
    // Global words land in the bank registers
    write_expect(REG_STAGING, 32'h0123_4567, RESP_OKAY, "staging");
    write_expect(REG_CFG_WRITE, cfg_word(1, CFG_GLOBAL, 0, GLOBAL_PARSE_START), RESP_OKAY, "start");
    write_expect(REG_STAGING, 32'h0000_0021, RESP_OKAY, "staging");
    write_expect(REG_CFG_WRITE, cfg_word(1, CFG_GLOBAL, 0, GLOBAL_FIRST_TABLE), RESP_OKAY, "first");
    write_expect(REG_STAGING, 32'h0000_01C0, RESP_OKAY, "staging");
    write_expect(REG_CFG_WRITE, cfg_word(1, CFG_GLOBAL, 0, GLOBAL_HDR_GROWTH), RESP_OKAY, "growth");
    idle(2);
    check(bank_regs[1].parse_start == 32'h0123_4567, "parse start");
    check(bank_regs[1].first_table == 8'h21, "first table");
    check(bank_regs[1].hdr_growth == 9'h1C0, "header growth");
    check(bank_regs[0].first_table == TABLE_END, "other bank untouched");
    // Admission waits for init, the first commit and the enable bit
    check(!admit_enable, "admission off before commit");
    write_expect(REG_CONTROL, 32'h1, RESP_OKAY, "enable");
    idle(3);
    check(!admit_enable, "admission off without a commit");
    write_expect(REG_COMMIT, 32'h1, RESP_OKAY, "commit");
    idle(3);
    check(admit_enable && active_epoch == 1, "admission on after the first commit");
    read_expect(REG_STATUS, 32'h3, "status committed");
    read_expect(REG_COMMIT_STATUS, 32'h9, "commit status after commit");
    write_expect(REG_CFG_WRITE, cfg_word(1, CFG_GLOBAL, 0, GLOBAL_FIRST_TABLE), RESP_SLVERR,
                 "bank 1 is now active");
    init_done = 1'b0;
    idle(2);
    check(!admit_enable, "admission follows init done");
    init_done = 1'b1;
    write_expect(REG_CONTROL, 32'h0, RESP_OKAY, "disable");
    idle(3);
    check(!admit_enable, "admission follows the enable bit");
    end_test();
  endtask

  // Front end and deparser stubs
  task automatic admit_packets(input int count, input int source);
    for (int i = 0; i < count; i++) begin
      @(negedge clk);
      admit[source] = 1'b1;
      admit_epoch[source] = active_epoch;
      @(negedge clk);
      admit[source] = 1'b0;
    end
  endtask

  task automatic exit_packet(input epoch_t epoch, input int source);
    @(negedge clk);
    exit_event = '0;
    exit_event.valid = 1'b1;
    exit_event.meta.flags.epoch = epoch;
    exit_event.meta.flags.src = 2'(source);
    @(negedge clk);
    exit_event = '0;
  endtask

  // Commit while the old bank drains
  task automatic test_commit_draining();
    begin_test("commit_while_draining");
    do_reset();
    init_done = 1'b1;
    enable_and_commit();
    admit_packets(5, 0);
    admit_packets(2, 2);
    idle(3);
    read_expect(REG_INFLIGHT1, 7, "inflight of the active bank");
    write_expect(REG_CFG_WRITE, cfg_word(0, CFG_TABLE, 0, 0), RESP_OKAY, "shadow bank 0 is free");
    write_expect(REG_COMMIT, 32'h1, RESP_OKAY, "second commit");
    idle(6);
    check(active_epoch == 0, "epoch flipped");
    read_expect(REG_COMMIT_STATUS, 32'hA, "draining after commit");
    write_expect(REG_COMMIT, 32'h1, RESP_SLVERR, "commit while draining");
    write_expect(REG_CFG_WRITE, cfg_word(1, CFG_TABLE, 0, 0), RESP_SLVERR,
                 "write to draining bank");
    write_expect(REG_CFG_WRITE, cfg_word(0, CFG_TABLE, 0, 0), RESP_SLVERR, "write to active bank");
    admit_packets(3, 1);
    for (int i = 0; i < 6; i++) exit_packet(1, i % 2);
    idle(3);
    read_expect(REG_INFLIGHT1, 1, "one packet of bank 1 left");
    read_expect(REG_INFLIGHT0, 3, "bank 0 in flight");
    write_expect(REG_COMMIT, 32'h1, RESP_SLVERR, "commit with one packet left");
    exit_packet(1, 2);
    for (int i = 0; i < 3; i++) exit_packet(0, 1);
    idle(3);
    read_expect(REG_COMMIT_STATUS, 32'h8, "drained");
    write_expect(REG_CFG_WRITE, cfg_word(1, CFG_TABLE, 0, 0), RESP_OKAY, "write to drained bank");
    write_expect(REG_COMMIT, 32'h1, RESP_OKAY, "commit after drain");
    check(active_epoch == 1, "epoch flipped back");
    // The old bank counts as draining for four cycles after a commit
    write_expect(REG_COMMIT, 32'h1, RESP_SLVERR, "commit right after a commit");
    idle(8);
    write_expect(REG_COMMIT, 32'h1, RESP_OKAY, "commit once drained");
    end_test();
  endtask

  // Commit in the earliest cycle after a polynomial write, with the busy flag rising late
  task automatic test_hash_race();
    logic [1:0] hash_resp;
    logic [1:0] commit_resp;
    begin_test("commit_after_polynomial_write");
    for (int delay = 1; delay <= HASH_BUSY_MAX_DELAY; delay++) begin
      do_reset();
      init_done = 1'b1;
      enable_and_commit();
      hash_delay = delay;
      hash_busy_cycles = 30;
      // Keep bready high so the commit follows the polynomial write as closely as the port allows
      axi_write(REG_CFG_WRITE, cfg_word(0, CFG_HASH, 1, 2), 4'hF, hash_resp);
      axi_write(REG_COMMIT, 32'h1, 4'hF, commit_resp);
      check(hash_resp == RESP_OKAY, "polynomial write accepted");
      check(commit_resp == RESP_SLVERR, $sformatf("delay %0d: commit refused", delay));
      check(active_epoch == 1, "epoch unchanged");
      read_expect(REG_COMMIT_STATUS, 32'hD, "engine busy shown");
      while (hash_busy != '0) @(negedge clk);
      idle(2);
      read_expect(REG_COMMIT_STATUS, 32'h9, "engine idle");
      write_expect(REG_COMMIT, 32'h1, RESP_OKAY, "commit after busy clears");
      check(active_epoch == 0, "epoch flipped");
    end
    // No stub engine: the unit still refuses for its own guard window
    do_reset();
    init_done = 1'b1;
    enable_and_commit();
    stub_hash_enable = 0;
    write_expect(REG_CFG_WRITE, cfg_word(0, CFG_HASH, 0, 0), RESP_OKAY, "polynomial write");
    write_expect(REG_COMMIT, 32'h1, RESP_SLVERR, "commit inside the guard window");
    idle(10);
    write_expect(REG_COMMIT, 32'h1, RESP_OKAY, "commit after the guard window");
    stub_hash_enable = 1;
    end_test();
  endtask

  // Shadow crossbar exact slices and hash words are locked while entries live
  task automatic test_exact_lock();
    begin_test("exact_live_lock");
    do_reset();
    init_done = 1'b1;
    stub_hash_enable = 0;
    enable_and_commit();
    exact_live[2][0] = 1'b1;
    write_expect(REG_CFG_WRITE, cfg_word(0, CFG_HASH, 2, 0), RESP_SLVERR, "hash, live in shadow");
    write_expect(REG_CFG_WRITE, cfg_word(0, CFG_XBAR, 2, 0), RESP_SLVERR, "xbar slice 0, live");
    write_expect(REG_CFG_WRITE, cfg_word(0, CFG_XBAR, 2, 1), RESP_SLVERR, "xbar slice 1, live");
    write_expect(REG_CFG_WRITE, cfg_word(0, CFG_XBAR, 2, 2), RESP_OKAY, "ternary xbar slice");
    write_expect(REG_CFG_WRITE, cfg_word(0, CFG_ACTION, 2, 0), RESP_OKAY, "action of the stage");
    write_expect(REG_CFG_WRITE, cfg_word(0, CFG_HASH, 3, 0), RESP_OKAY, "other stage");
    exact_live[2] = 2'b10;
    write_expect(REG_CFG_WRITE, cfg_word(0, CFG_HASH, 2, 0), RESP_OKAY, "live only in active");
    exact_live[2] = 2'b00;
    exact_busy[1] = 1'b1;
    write_expect(REG_CFG_WRITE, cfg_word(0, CFG_XBAR, 1, 0), RESP_SLVERR, "engine busy");
    exact_busy[1] = 1'b0;
    write_expect(REG_CFG_WRITE, cfg_word(0, CFG_XBAR, 1, 0), RESP_OKAY, "engine idle");
    // A command issued and not yet complete locks the stage too
    command_period = 200;
    write_expect(REG_TOKEN_CMD, token_word(1, TOK_EXACT_INSERT, 9), RESP_OKAY, "insert");
    while (stage_command[1].size() == 0) @(negedge clk);
    write_expect(REG_CFG_WRITE, cfg_word(0, CFG_HASH, 1, 3), RESP_SLVERR, "command in flight");
    while (dut.u_tokens.commands_pending_o[1]) @(negedge clk);
    write_expect(REG_CFG_WRITE, cfg_word(0, CFG_HASH, 1, 3), RESP_OKAY, "command complete");
    write_expect(REG_RESP_POP, 32'h1, RESP_OKAY, "pop insert status");
    command_period   = 40;
    stub_hash_enable = 1;
    end_test();
  endtask

  // Counters under random traffic, read while they change
  task automatic test_counters();
    int reads = 0;
    begin_test("counters");
    do_reset();
    init_done = 1'b1;
    enable_and_commit();
    fork
      begin : traffic
        for (int c = 0; c < 3000; c++) begin
          @(negedge clk);
          for (int s = 0; s < NUM_SOURCES; s++) begin
            admit[s] = ($urandom_range(3) == 0);
            admit_epoch[s] = active_epoch;
          end
          exit_event = '0;
          if (mon_inflight[1] > 8 && $urandom_range(1)) begin
            exit_event.valid = 1'b1;
            exit_event.meta.flags.epoch = 1'b1;
            exit_event.meta.flags.src = 2'($urandom_range(2));
            exit_event.meta.flags.drop = ($urandom_range(3) == 0);
            exit_event.meta.flags.punt = ($urandom_range(4) == 0);
            exit_event.meta.flags.parse_fail = ($urandom_range(3) == 0);
            exit_event.meta.flags.oversize = ($urandom_range(9) == 0);
            exit_event.meta.flags.rx_error = ($urandom_range(6) == 0);
            if (exit_event.meta.flags.parse_fail) begin
              exit_event.meta.reason =
                  reason_t'($urandom_range(4) == 0 ? RSN_RUNT : 4 + $urandom_range(4));
            end else begin
              exit_event.meta.reason = reason_t'($urandom_range(63));
            end
            if ($urandom_range(7) == 0) exit_event.meta.reason = reason_t'(16 + $urandom_range(15));
          end
        end
        @(negedge clk);
        admit = '0;
        exit_event = '0;
      end
      begin : reader
        take_snapshot = 1;
        for (int i = 0; i < 250; i++) begin
          logic [15:0] addr;
          logic [31:0] data;
          logic [ 1:0] resp;
          case ($urandom_range(
              5
          ))
            0: addr = 16'(REG_PKT_IN + 4 * $urandom_range(2));
            1: addr = 16'(REG_PKT_OUT + 4 * $urandom_range(2));
            2: addr = 16'(REG_DROP_COUNT + 4 * $urandom_range(63));
            3: addr = 16'(REG_PUNT_COUNT + 4 * $urandom_range(63));
            4:
            addr = 16'(REG_PARSE_ERROR_COUNT +
                       4 * ($urandom_range(1) ? $urandom_range(9) : $urandom_range(63)));
            default: addr = REG_INFLIGHT1;
          endcase
          axi_read(addr, data, resp);
          check(resp == RESP_OKAY && data == read_snapshot, $sformatf(
                "live read 0x%04h = %0d, expected %0d", addr, data, read_snapshot));
          reads++;
        end
        take_snapshot = 0;
      end
    join
    idle(4);
    for (int s = 0; s < NUM_SOURCES; s++) begin
      read_expect(16'(REG_PKT_IN + 4 * s), 32'(mon_pkt_in[s]), "pkt in");
      read_expect(16'(REG_PKT_OUT + 4 * s), 32'(mon_pkt_out[s]), "pkt out");
    end
    for (int r = 0; r < NUM_REASONS; r++) begin
      read_expect(16'(REG_DROP_COUNT + 4 * r), 32'(mon_drop[r]), $sformatf("drop %0d", r));
      read_expect(16'(REG_PUNT_COUNT + 4 * r), 32'(mon_punt[r]), $sformatf("punt %0d", r));
      read_expect(16'(REG_PARSE_ERROR_COUNT + 4 * r), 32'(mon_error[r]), $sformatf("error %0d", r));
    end
    read_expect(REG_INFLIGHT1, 32'(mon_inflight[1]), "inflight");
    check(mon_error[RSN_OVERSIZE] > 0 && mon_error[RSN_RX_ERROR] > 0 && mon_drop[RSN_RUNT] > 0,
          "traffic reached the special counters");
    $display("    %0d live reads", reads);
    end_test();
  endtask

  // Token queue fills while init runs, then drains in order
  task automatic test_token_queue();
    logic [31:0] data;
    logic [ 1:0] resp;
    begin_test("token_queue_full");
    do_reset();
    init_done = 1'b0;
    write_expect(REG_TOKEN_ADDR, 32'hFF12_3456, RESP_OKAY, "token address");
    for (int i = 0; i < TOKEN_QUEUE_DEPTH; i++) begin
      write_expect(REG_STAGING, 32'(i * 3), RESP_OKAY, "staging");
      write_expect(REG_TOKEN_CMD, token_word(i % NUM_STAGES, TOK_REG_WRITE, i), RESP_OKAY, "push");
    end
    read_expect(REG_TOKEN_STATUS, 32'h0000_0110, "queue full");
    read_expect(REG_STATUS, 32'h4, "status token full");
    write_expect(REG_TOKEN_CMD, token_word(0, TOK_REG_WRITE, 99), RESP_SLVERR, "push when full");
    check(!token_valid, "no token during init");
    init_done = 1'b1;
    while (sunk_tokens.size() < TOKEN_QUEUE_DEPTH) @(negedge clk);
    for (int i = 0; i < TOKEN_QUEUE_DEPTH; i++) begin
      check(
          sunk_tokens[i].tag == 8'(i) && sunk_tokens[i].stage == stage_t'(i % NUM_STAGES) &&
            sunk_tokens[i].op == TOK_REG_WRITE && sunk_tokens[i].addr == 24'h12_3456 &&
            sunk_tokens[i].data[31:0] == 32'(i * 3),
          $sformatf("token %0d content", i));
    end
    idle(20);
    check(sunk_tokens.size() == TOKEN_QUEUE_DEPTH, "no extra token");
    read_expect(REG_TOKEN_STATUS, 0, "queue empty");
    end_test();
  endtask

  // Software side of the token tests: submit with retry and collect every response
  int expected_status[int];
  int seen_count[int];
  int response_errors = 0;

  task automatic collect_one();
    logic [31:0] status_word;
    logic [31:0] data;
    logic [1:0] resp;
    int tag;
    axi_read(REG_RESP_STATUS, status_word, resp);
    if (!status_word[RESP_VALID_BIT]) return;
    tag = int'(status_word[RESP_STAGE_LSB+:4]) * 256 + int'(status_word[7:0]);
    if (!expected_status.exists(tag)) begin
      response_errors++;
      check(0, $sformatf(
            "unexpected response stage %0d tag %0d", status_word[27:24], status_word[7:0]));
    end else begin
      check(status_word[19:16] == 4'(expected_status[tag]), $sformatf(
            "tag %0d status %0d, expected %0d", tag, status_word[19:16], expected_status[tag]));
      if (expected_status[tag] == STATUS_OK && status_word[7:0] >= 8'd128) begin
        axi_read(REG_RESP_DATA + 4, data, resp);
        check(data == {8'd1, 4'(status_word[27:24]), 12'h0, status_word[7:0]}, "read token data");
      end
    end
    seen_count[tag] = seen_count.exists(tag) ? seen_count[tag] + 1 : 1;
    write_expect(REG_RESP_POP, 32'h1, RESP_OKAY, "pop");
  endtask

  task automatic submit(input int stage, input token_op_e op, input int tag);
    logic [1:0] resp;
    forever begin
      axi_write(REG_TOKEN_CMD, token_word(stage, op, tag), 4'hF, resp);
      if (resp == RESP_OKAY) break;
      collect_one();
    end
  endtask

  // Commands stream faster than the stages complete them
  task automatic test_token_credits();
    begin_test("token_credits");
    do_reset();
    init_done = 1'b1;
    expected_status.delete();
    seen_count.delete();
    command_period = 60;
    sink_period = 4;
    for (int i = 0; i < 120; i++) begin
      int stage;
      token_op_e op;
      stage = (i % 5 == 4) ? 3 : (i % 2);
      op = token_op_e'(TOK_EXACT_INSERT + (i % 3));
      expected_status[stage*256+i] = stub_status(8'(i));
      submit(stage, op, i);
    end
    for (int wait_cycles = 0; wait_cycles < 20000; wait_cycles++) begin
      if (seen_count.size() == expected_status.size()) break;
      collect_one();
    end
    check(seen_count.size() == expected_status.size(), $sformatf(
          "%0d of %0d responses", seen_count.size(), expected_status.size()));
    foreach (seen_count[tag])
      check(seen_count[tag] == 1, $sformatf("tag %0d seen %0d times", tag, seen_count[tag]));
    check(stage_overflow == 0, "a stage command queue overflowed");
    check(stage_max_depth[0] == EXACT_CMD_DEPTH && stage_max_depth[1] == EXACT_CMD_DEPTH, $sformatf(
          "stage queues reached %0d and %0d", stage_max_depth[0], stage_max_depth[1]));
    check(command_token_blocked > 0, "credits never held a token back");
    $display("    %0d responses, queue depth %0d/%0d, held %0d cycles", seen_count.size(),
             stage_max_depth[0], stage_max_depth[1], command_token_blocked);
    command_period = 40;
    sink_period = 16;
    end_test();
  endtask

  // A burst of read tokens waits for reserved entries, mixed with insertion responses
  task automatic test_read_burst();
    begin_test("read_token_burst");
    do_reset();
    init_done = 1'b1;
    expected_status.delete();
    seen_count.delete();
    command_period = 5;
    sink_period = 2;
    // Fill the buffer with insertion responses that software has not read yet
    for (int i = 0; i < 6; i++) begin
      expected_status[2*256+i] = stub_status(8'(i));
      submit(2, TOK_EXACT_DELETE, i);
    end
    // Submit reads without collecting until the queue refuses
    for (int i = 0; i < 60; i++) begin
      logic [1:0] resp;
      expected_status[(i%NUM_STAGES)*256+128+i] = STATUS_OK;
      axi_write(REG_TOKEN_CMD, token_word(i % NUM_STAGES, TOK_COUNTER_READ, 128 + i), 4'hF, resp);
      if (resp != RESP_OKAY) begin
        idle(200);
        check(read_token_blocked > 0, "reads were held for lack of room");
        submit(i % NUM_STAGES, TOK_COUNTER_READ, 128 + i);
      end
    end
    for (int wait_cycles = 0; wait_cycles < 20000; wait_cycles++) begin
      if (seen_count.size() == expected_status.size()) break;
      collect_one();
    end
    check(seen_count.size() == expected_status.size(), $sformatf(
          "%0d of %0d responses", seen_count.size(), expected_status.size()));
    foreach (seen_count[tag])
      check(seen_count[tag] == 1, $sformatf("tag %0d seen %0d times", tag, seen_count[tag]));
    $display("    %0d responses, reads held %0d cycles", seen_count.size(), read_token_blocked);
    command_period = 40;
    sink_period = 16;
    end_test();
  endtask

  // Push position of every token, by stage and tag
  int push_order[int];

  // Tokens of one stage in the order they were sunk, as push positions
  function automatic void sunk_per_stage(output int tags[NUM_STAGES][$]);
    for (int s = 0; s < NUM_STAGES; s++) tags[s].delete();
    foreach (sunk_tokens[i]) begin
      int key;
      key = int'(sunk_tokens[i].stage) * 256 + int'(sunk_tokens[i].tag);
      tags[sunk_tokens[i].stage].push_back(push_order.exists(key) ? push_order[key] : -1);
    end
  endfunction

  task automatic push_token(input int stage, input token_op_e op, input int tag);
    push_order[stage*256+tag] = push_order.size();
    write_expect(REG_TOKEN_CMD, token_word(stage, op, tag), RESP_OKAY, "push");
  endtask

  // Check that a sequence of tags is strictly rising
  function automatic bit tags_rising(input int tags[$]);
    for (int i = 1; i < tags.size(); i++) if (tags[i] <= tags[i-1]) return 0;
    return 1;
  endfunction

  // A stage that waits for credits holds back only its own later tokens
  task automatic test_tokens_pass();
    int tags[NUM_STAGES][$];
    int passed_tokens;
    begin_test("tokens_pass_blocked_stage");
    do_reset();
    init_done = 1'b1;
    expected_status.delete();
    seen_count.delete();
    push_order.delete();
    command_period = 400;
    sink_period = 2;
    // Use every credit of stage 0, then queue one more command and a read behind it
    for (int i = 0; i < EXACT_CMD_DEPTH + 1; i++) begin
      expected_status[0*256+i] = stub_status(8'(i));
      push_token(0, TOK_EXACT_INSERT, i);
    end
    expected_status[0*256+128] = STATUS_OK;
    push_token(0, TOK_COUNTER_READ, 128);
    // Tokens of the other stages go past them
    for (int i = 20; i < 26; i++) begin
      int stage;
      stage = 1 + (i % 3);
      push_token(stage, TOK_REG_WRITE, i);
      if (i % 2 == 0) begin
        expected_status[stage*256+130+i] = STATUS_OK;
        push_token(stage, TOK_COUNTER_READ, 130 + i);
      end
    end
    idle(40);
    passed_tokens = 0;
    foreach (sunk_tokens[i]) if (sunk_tokens[i].stage != 0) passed_tokens++;
    check(passed_tokens == 9, $sformatf("%0d of 9 tokens passed the blocked stage", passed_tokens));
    check(stage_command[0].size() == EXACT_CMD_DEPTH, "stage 0 holds eight commands");
    check(dut.u_tokens.stage_count_q[0] == 2, "stage 0 keeps its command and read queued");
    $display("    %0d tokens of other stages passed stage 0 while it waited for a credit",
             passed_tokens);
    // The held command and read leave in order once credits return
    for (int wait_cycles = 0; wait_cycles < 20000; wait_cycles++) begin
      if (seen_count.size() == expected_status.size()) break;
      collect_one();
    end
    check(seen_count.size() == expected_status.size(), $sformatf(
          "%0d of %0d responses", seen_count.size(), expected_status.size()));
    sunk_per_stage(tags);
    for (int s = 0; s < NUM_STAGES; s++) begin
      check(tags_rising(tags[s]), $sformatf("stage %0d tokens out of order", s));
    end
    check(tags[0].size() == EXACT_CMD_DEPTH + 2 && sunk_tokens[sunk_tokens.size()-1].tag == 128,
          "stage 0 read stays behind its command");

    // Random mix: every stage keeps its order, commands and reads alike
    do_reset();
    init_done = 1'b1;
    expected_status.delete();
    seen_count.delete();
    push_order.delete();
    command_period = 30;
    sink_period = 3;
    for (int i = 0; i < 120; i++) begin
      int stage;
      int tag;
      token_op_e op;
      stage = $urandom_range(NUM_STAGES - 1);
      case ($urandom_range(
          3
      ))
        0: op = TOK_EXACT_DELETE;
        1: op = TOK_EXACT_INSERT;
        2: op = TOK_COUNTER_READ;
        default: op = TOK_TERNARY_WRITE;
      endcase
      tag = token_is_read(op) ? 128 + i : i;
      if (token_is_command(op)) expected_status[stage*256+tag] = stub_status(8'(tag));
      if (token_is_read(op)) expected_status[stage*256+tag] = STATUS_OK;
      push_order[stage*256+tag] = push_order.size();
      submit(stage, op, tag);
    end
    for (int wait_cycles = 0; wait_cycles < 40000; wait_cycles++) begin
      if (seen_count.size() == expected_status.size()) break;
      collect_one();
    end
    check(seen_count.size() == expected_status.size(), $sformatf(
          "%0d of %0d responses", seen_count.size(), expected_status.size()));
    sunk_per_stage(tags);
    for (int s = 0; s < NUM_STAGES; s++) begin
      check(tags_rising(tags[s]), $sformatf("stage %0d tokens out of order in the mix", s));
    end
    check(sunk_tokens.size() == 120, $sformatf("%0d of 120 tokens sunk", sunk_tokens.size()));
    $display("    random mix: %0d tokens, %0d responses, credits held %0d cycles",
             sunk_tokens.size(), seen_count.size(), command_token_blocked);
    command_period = 40;
    sink_period = 16;
    end_test();
  endtask

  // Record where the epoch flips against the tokens sunk and the commands outstanding
  int flip_sunk;
  int flip_outstanding;
  int flip_count;

  always @(posedge clk) begin
    if (rst_n && dut.commit_fire) begin
      int outstanding;
      outstanding = 0;
      for (int s = 0; s < NUM_STAGES; s++) outstanding += stage_command[s].size();
      flip_sunk = sunk_tokens.size();
      flip_outstanding = outstanding;
      flip_count++;
    end
  end

  // A commit behind table tokens for a busy stage waits for all of them
  task automatic test_commit_barrier();
    logic [31:0] status_word;
    logic [1:0] resp;
    int queued_before;
    int polls;
    begin_test("commit_barrier");
    do_reset();
    init_done = 1'b1;
    expected_status.delete();
    seen_count.delete();
    enable_and_commit();
    idle(8);
    command_period = 150;
    sink_period = 4;
    flip_count = 0;
    // Stage 2's engine is busy: ten commands against eight credits, then ternary writes
    for (int i = 0; i < 10; i++) begin
      expected_status[2*256+i] = stub_status(8'(i));
      write_expect(REG_TOKEN_CMD, token_word(2, TOK_EXACT_INSERT, i), RESP_OKAY, "busy stage");
    end
    for (int i = 10; i < 14; i++) begin
      write_expect(REG_TOKEN_CMD, token_word(2, TOK_TERNARY_WRITE, i), RESP_OKAY, "ternary write");
    end
    write_expect(REG_TOKEN_CMD, token_word(1, TOK_LPM_WRITE, 20), RESP_OKAY, "other stage");
    queued_before = 15;
    write_expect(REG_COMMIT, 32'h1, RESP_OKAY, "commit behind the tokens");
    check(active_epoch == 1, "epoch held while tokens wait");
    read_expect(REG_COMMIT_STATUS, 32'h19, "pending shown with the old epoch");
    // Requests that meet a pending commit
    write_expect(REG_COMMIT, 32'h1, RESP_SLVERR, "second commit while pending");
    write_expect(REG_CFG_WRITE, cfg_word(0, CFG_TABLE, 0, 0), RESP_SLVERR, "write while pending");
    write_expect(REG_TOKEN_CMD, token_word(3, TOK_REG_WRITE, 30), RESP_OKAY, "token after commit");
    write_expect(REG_TOKEN_CMD, token_word(2, TOK_TERNARY_WRITE, 31), RESP_OKAY,
                 "busy stage after commit");
    idle(20);
    check(sunk_tokens.size() < queued_before, "tokens of the busy stage still wait");
    foreach (sunk_tokens[i]) check(sunk_tokens[i].tag < 30, "token after the commit issued early");
    // Poll as software does, popping responses meanwhile
    polls = 0;
    forever begin
      axi_read(REG_COMMIT_STATUS, status_word, resp);
      polls++;
      if (!status_word[COMMIT_PENDING_BIT]) break;
      if (polls > 5000) break;
      collect_one();
      idle(10);
    end
    check(!status_word[COMMIT_PENDING_BIT], "commit still pending");
    check(status_word[COMMIT_ACTIVE_EPOCH_BIT] == 1'b0, "new epoch shown with pending clear");
    check(flip_count == 1, $sformatf("%0d flips", flip_count));
    check(flip_sunk == queued_before, $sformatf(
          "flip after %0d of %0d earlier tokens", flip_sunk, queued_before));
    check(flip_outstanding == 0, $sformatf("flip with %0d commands outstanding", flip_outstanding));
    for (int i = 0; i < flip_sunk; i++) check(sunk_tokens[i].tag < 30, "order at the barrier");
    idle(40);
    check(sunk_tokens.size() == queued_before + 2, "tokens after the commit issued");
    for (int wait_cycles = 0; wait_cycles < 20000; wait_cycles++) begin
      if (seen_count.size() == expected_status.size()) break;
      collect_one();
    end
    check(seen_count.size() == expected_status.size(), $sformatf(
          "%0d of %0d responses", seen_count.size(), expected_status.size()));
    $display("    commit pending for %0d polls, flipped after %0d tokens", polls, flip_sunk);
    command_period = 40;
    sink_period = 16;
    end_test();
  endtask

  // Pending state against the refusal rules, init and reset
  task automatic test_commit_pending_rules();
    begin_test("commit_pending_rules");
    // An idle commit takes effect as the write executes
    do_reset();
    init_done  = 1'b1;
    flip_count = 0;
    enable_and_commit();
    check(active_epoch == 1 && flip_count == 1, "idle commit flipped at once");
    read_expect(REG_COMMIT_STATUS, 32'h9, "no pending after an idle commit");

    // Draining refuses the commit before any barrier is set
    admit_packets(1, 0);
    idle(8);
    write_expect(REG_COMMIT, 32'h1, RESP_OKAY, "commit with one packet in flight");
    write_expect(REG_TOKEN_CMD, token_word(1, TOK_REG_WRITE, 1), RESP_OKAY, "token");
    write_expect(REG_COMMIT, 32'h1, RESP_SLVERR, "commit while draining");
    read_expect(REG_COMMIT_STATUS, 32'h0A, "draining, not pending");
    exit_packet(1, 0);
    idle(8);

    // Tokens written during init hold a commit pending until init ends
    do_reset();
    init_done  = 1'b0;
    flip_count = 0;
    write_expect(REG_CONTROL, 32'h1, RESP_OKAY, "enable");
    write_expect(REG_TOKEN_CMD, token_word(3, TOK_METER_WRITE, 5), RESP_OKAY, "token during init");
    write_expect(REG_COMMIT, 32'h1, RESP_OKAY, "first commit during init");
    idle(20);
    read_expect(REG_COMMIT_STATUS, 32'h10, "pending during init");
    read_expect(REG_STATUS, 32'h0, "not committed yet");
    check(!admit_enable, "admission stays off while pending");
    init_done = 1'b1;
    idle(40);
    read_expect(REG_COMMIT_STATUS, 32'h9, "taken effect after init");
    check(flip_count == 1 && sunk_tokens.size() == 1, "one flip after the token");
    check(admit_enable, "admission on after the first commit");

    // A reset drops a pending commit
    command_period = 500;
    write_expect(REG_TOKEN_CMD, token_word(0, TOK_EXACT_DELETE, 6), RESP_OKAY, "delete");
    idle(10);
    write_expect(REG_COMMIT, 32'h1, RESP_OKAY, "commit behind the delete");
    read_expect(REG_COMMIT_STATUS, 32'h19, "pending behind the delete");
    do_reset();
    init_done = 1'b1;
    read_expect(REG_COMMIT_STATUS, 32'h0, "reset clears pending");
    write_expect(REG_CFG_WRITE, cfg_word(1, CFG_TABLE, 0, 0), RESP_OKAY, "writes accepted again");
    command_period = 40;
    end_test();
  endtask

  // Test selection
  initial begin
    string only;
    if (!$value$plusargs("test=%s", only)) only = "";
    model_reset();
    monitor_clear();
    for (int s = 0; s < NUM_STAGES; s++) stage_max_depth[s] = 0;
    idle(2);
    if (only == "" || only == "reset_values") test_reset_values();
    if (only == "" || only == "first_cycle") test_first_cycle();
    if (only == "" || only == "register_rw") test_register_rw();
    if (only == "" || only == "errors") test_errors();
    if (only == "" || only == "same_cycle") test_same_cycle();
    if (only == "" || only == "reset_mid") test_reset_mid_transfer();
    if (only == "" || only == "cfg_write") test_cfg_write();
    if (only == "" || only == "draining") test_commit_draining();
    if (only == "" || only == "hash_race") test_hash_race();
    if (only == "" || only == "exact_lock") test_exact_lock();
    if (only == "" || only == "counters") test_counters();
    if (only == "" || only == "token_queue") test_token_queue();
    if (only == "" || only == "token_credits") test_token_credits();
    if (only == "" || only == "read_burst") test_read_burst();
    if (only == "" || only == "tokens_pass") test_tokens_pass();
    if (only == "" || only == "commit_barrier") test_commit_barrier();
    if (only == "" || only == "commit_pending") test_commit_pending_rules();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "config tests failed");
    $finish;
  end

  // Watchdog
  initial begin
    #50ms;
    $display("watchdog expired in %s", test_name);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "timeout");
  end

endmodule
