// Configuration unit

`include "dtx_assert.svh"

module dtx_config
  import dtx_pkg::*;
  import dtx_reg_pkg::*;
#(
    parameter int unsigned NUM_STAGES = INGRESS_STAGES,
    parameter build_e BUILD = BUILD_INGRESS
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // AXI4-Lite slave, the byte offset within a word is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [ REG_ADDR_W-1:0]      s_axil_awaddr_i,
    input  logic                              s_axil_awvalid_i,
    output logic                              s_axil_awready_o,
    input  logic       [           31:0]      s_axil_wdata_i,
    input  logic       [            3:0]      s_axil_wstrb_i,
    input  logic                              s_axil_wvalid_i,
    output logic                              s_axil_wready_o,
    output logic       [            1:0]      s_axil_bresp_o,
    output logic                              s_axil_bvalid_o,
    input  logic                              s_axil_bready_i,
    input  logic       [ REG_ADDR_W-1:0]      s_axil_araddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              s_axil_arvalid_i,
    output logic                              s_axil_arready_o,
    output logic       [           31:0]      s_axil_rdata_o,
    output logic       [            1:0]      s_axil_rresp_o,
    output logic                              s_axil_rvalid_o,
    input  logic                              s_axil_rready_i,
    // Banked configuration
    output cfg_write_t                        cfg_write_o,
    output bank_regs_t [            1:0]      bank_regs_o,
    output epoch_t                            active_epoch_o,
    output logic                              admit_enable_o,
    output pkt_len_t   [NUM_SOURCES-1:0]      frame_limit_o,
    output logic       [NUM_REASONS-1:0]      punt_mask_o,
    // Admission and exit
    input  logic       [NUM_SOURCES-1:0]      admit_i,
    input  epoch_t     [NUM_SOURCES-1:0]      admit_epoch_i,
    input  pipe_exit_t                        exit_i,
    // Stage state
    input  logic       [ NUM_STAGES-1:0]      hash_busy_i,
    input  logic       [ NUM_STAGES-1:0][1:0] exact_live_i,
    input  logic       [ NUM_STAGES-1:0]      exact_busy_i,
    input  logic                              init_done_i,
    // Tokens and responses
    output logic                              token_valid_o,
    output token_t                            token_o,
    input  logic                              token_pop_i,
    input  logic       [ NUM_STAGES-1:0]      command_done_i,
    input  response_t  [ NUM_STAGES-1:0]      response_i,
    output logic       [ NUM_STAGES-1:0]      response_ready_o,
    input  response_t                         pipe_response_i
);

  localparam int unsigned INFLIGHT_W = 16;
  localparam int unsigned TOKEN_COUNT_W = $clog2(TOKEN_QUEUE_DEPTH + 1);
  localparam int unsigned RESP_COUNT_W = $clog2(RESPONSE_DEPTH + 1);
  localparam int unsigned GUARD_W = 4;

  // An admission may reach admit_i up to three cycles after it sampled active_epoch_o, so
  // the old bank counts as draining for four cycles after a commit.
  localparam logic [GUARD_W-1:0] DRAIN_GUARD_CYCLES = 4'd4;

  // A stage raises hash_busy_i up to six cycles after cfg_write_o, so the engine counts as
  // busy for eight cycles after a hash write.
  localparam logic [GUARD_W-1:0] HASH_GUARD_CYCLES = 4'd8;

  localparam pkt_len_t FRAME_LIMIT_DEFAULT = pkt_len_t'(MAX_FRAME_BYTES);
  localparam int unsigned XBAR_EXACT_SLICES = 2;

  // Apply byte strobes to a stored word
  function automatic logic [31:0] merge_strobes(logic [31:0] old_word, logic [31:0] new_word,
                                                logic [3:0] strobe);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? new_word[8*b+:8] : old_word[8*b+:8];
    end
    return merged;
  endfunction

  // Check a configuration target, stage and index
  function automatic logic cfg_address_valid(logic [5:0] target, stage_t stage,
                                             logic [CFG_INDEX_W-1:0] index);
    logic staged;
    staged = stage < stage_t'(NUM_STAGES);
    case (target)
      CFG_GLOBAL: return index <= CFG_INDEX_W'(GLOBAL_HDR_GROWTH);
      CFG_PARSE_TCAM: return index < CFG_INDEX_W'(PARSE_TABLE_DEPTH);
      CFG_PARSE_ACTION: return index < CFG_INDEX_W'(PARSE_TABLE_DEPTH);
      CFG_XBAR: return staged && (index < CFG_INDEX_W'(2 * NUM_TABLE_KINDS));
      CFG_HASH: return staged && (index < CFG_INDEX_W'(NUM_HASHES));
      CFG_TABLE: return staged && (index < CFG_INDEX_W'(NUM_TABLE_KINDS));
      CFG_ACTION: return staged && (index < CFG_INDEX_W'(NUM_ACTIONS * ACTION_SLICES));
      CFG_EMIT: return index < CFG_INDEX_W'((EMIT_SLOTS + EMIT_SLICE_SLOTS - 1) / EMIT_SLICE_SLOTS);
      CFG_CSUM: return index < CFG_INDEX_W'(NUM_CSUM_UNITS);
      default: return 1'b0;
    endcase
  endfunction

  // Write channel
  logic aw_held_q;
  logic [REG_ADDR_W-1:2] aw_addr_q;
  logic w_held_q;
  logic [31:0] w_data_q;
  logic [3:0] w_strb_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;
  logic write_do;
  logic write_error;

  assign s_axil_awready_o = rst_ni && !aw_held_q && !b_valid_q;
  assign s_axil_wready_o = rst_ni && !w_held_q && !b_valid_q;
  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o = b_resp_q;
  assign write_do = aw_held_q && w_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      b_valid_q <= 1'b0;
      b_resp_q  <= RESP_OKAY;
    end else begin
      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr_i[REG_ADDR_W-1:2];
      end else if (write_do) begin
        aw_held_q <= 1'b0;
      end
      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata_i;
        w_strb_q <= s_axil_wstrb_i;
      end else if (write_do) begin
        w_held_q <= 1'b0;
      end
      if (write_do) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= write_error ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready_i) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  // Read channel
  logic ar_held_q;
  logic [REG_ADDR_W-1:2] ar_addr_q;
  logic r_valid_q;
  logic [31:0] r_data_q;
  logic [1:0] r_resp_q;
  logic read_do;
  logic read_error;
  logic [31:0] read_data;

  assign s_axil_arready_o = rst_ni && !ar_held_q && !r_valid_q;
  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rdata_o = r_data_q;
  assign s_axil_rresp_o = r_resp_q;
  assign read_do = ar_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_held_q <= 1'b0;
      ar_addr_q <= '0;
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
      r_resp_q  <= RESP_OKAY;
    end else begin
      if (s_axil_arvalid_i && s_axil_arready_o) begin
        ar_held_q <= 1'b1;
        ar_addr_q <= s_axil_araddr_i[REG_ADDR_W-1:2];
      end else if (read_do) begin
        ar_held_q <= 1'b0;
      end
      if (read_do) begin
        r_valid_q <= 1'b1;
        r_data_q  <= read_error ? '0 : read_data;
        r_resp_q  <= read_error ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_rready_i) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // Register state
  logic control_enable_q;
  logic committed_q;
  epoch_t active_q;
  pkt_len_t [NUM_SOURCES-1:0] frame_limit_q;
  logic [NUM_REASONS-1:0] punt_mask_q;
  logic [TOKEN_ADDR_W-1:0] token_addr_q;
  logic [STAGING_WORDS-1:0][31:0] staging_q;
  bank_regs_t [1:0] bank_regs_q;
  logic [GUARD_W-1:0] drain_guard_q;
  logic [GUARD_W-1:0] hash_guard_q;
  logic admit_enable_q;
  cfg_write_t cfg_write_q;

  // Sub-units
  logic [1:0][INFLIGHT_W-1:0] inflight;
  logic counter_hit;
  logic [31:0] counter_data;

  dtx_config_counters u_counters (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .admit_i      (admit_i),
      .admit_epoch_i(admit_epoch_i),
      .exit_i       (exit_i),
      .inflight_o   (inflight),
      .read_addr_i  (ar_addr_q),
      .read_hit_o   (counter_hit),
      .read_data_o  (counter_data)
  );

  logic token_push;
  token_t token_push_data;
  logic token_full;
  logic [TOKEN_COUNT_W-1:0] token_count;
  logic resp_pop;
  logic resp_valid;
  response_t resp_head;
  logic [RESP_COUNT_W-1:0] resp_count;
  logic [RESP_COUNT_W-1:0] resp_reserved;
  logic [NUM_STAGES-1:0] commands_pending;
  logic commit_accept;
  logic commit_pending;
  logic commit_fire;

  dtx_config_tokens #(
      .NUM_STAGES(NUM_STAGES)
  ) u_tokens (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_i       (init_done_i),
      .push_i            (token_push),
      .push_token_i      (token_push_data),
      .full_o            (token_full),
      .token_count_o     (token_count),
      .resp_pop_i        (resp_pop),
      .resp_valid_o      (resp_valid),
      .resp_head_o       (resp_head),
      .resp_count_o      (resp_count),
      .resp_reserved_o   (resp_reserved),
      .commands_pending_o(commands_pending),
      .commit_request_i  (commit_accept),
      .commit_pending_o  (commit_pending),
      .commit_fire_o     (commit_fire),
      .token_valid_o     (token_valid_o),
      .token_o           (token_o),
      .token_pop_i       (token_pop_i),
      .command_done_i    (command_done_i),
      .response_i        (response_i),
      .response_ready_o  (response_ready_o),
      .pipe_response_i   (pipe_response_i)
  );

  // Commit conditions
  epoch_t shadow;
  logic   draining;
  logic   engine_busy;

  assign shadow = !active_q;
  assign draining = (inflight[shadow] != '0) || (drain_guard_q != '0);
  assign engine_busy = (|hash_busy_i) || (hash_guard_q != '0);

  // Decode the write
  reg_addr_t write_addr;
  logic [31:0] write_word;
  logic [3:0] write_strobe;
  logic is_commit;
  logic is_cfg_write;
  logic is_token_cmd;
  logic is_resp_pop;
  logic is_control;
  logic is_token_addr;
  logic is_punt_lo;
  logic is_punt_hi;
  logic [NUM_SOURCES-1:0] is_frame_limit;
  logic [STAGING_WORDS-1:0] is_staging;
  logic write_mapped;

  assign write_addr   = {aw_addr_q, 2'b00};
  assign write_word   = w_data_q;
  assign write_strobe = w_strb_q;

  always_comb begin
    is_commit = (write_addr == REG_COMMIT);
    is_cfg_write = (write_addr == REG_CFG_WRITE);
    is_token_cmd = (write_addr == REG_TOKEN_CMD);
    is_resp_pop = (write_addr == REG_RESP_POP);
    is_control = (write_addr == REG_CONTROL);
    is_token_addr = (write_addr == REG_TOKEN_ADDR);
    is_punt_lo = (write_addr == REG_PUNT_MASK_LO);
    is_punt_hi = (write_addr == REG_PUNT_MASK_HI);
    is_frame_limit[SRC_CH0] = (write_addr == REG_FRAME_LIMIT0);
    is_frame_limit[SRC_CH1] = (write_addr == REG_FRAME_LIMIT1);
    is_frame_limit[SRC_CPU] = (write_addr == REG_FRAME_LIMIT_CPU);
    for (int w = 0; w < STAGING_WORDS; w++) begin
      is_staging[w] = (write_addr[REG_ADDR_W-1:6] == REG_STAGING[REG_ADDR_W-1:6]) &&
          (write_addr[5:2] == 4'(w));
    end
    write_mapped = is_commit || is_cfg_write || is_token_cmd || is_resp_pop || is_control ||
        is_token_addr || is_punt_lo || is_punt_hi || (|is_frame_limit) || (|is_staging);
  end

  // Check a CFG_WRITE
  logic cfg_bank;
  logic [5:0] cfg_target;
  stage_t cfg_stage;
  logic [CFG_INDEX_W-1:0] cfg_index;
  logic cfg_exact_protected;
  logic cfg_stage_locked;
  logic cfg_refused;

  assign cfg_bank = write_word[CFG_WRITE_BANK_BIT];
  assign cfg_target = write_word[CFG_WRITE_TARGET_LSB+:6];
  assign cfg_stage = write_word[CFG_WRITE_STAGE_LSB+:STAGE_W];
  assign cfg_index = write_word[CFG_WRITE_INDEX_LSB+:CFG_INDEX_W];
  assign cfg_exact_protected = (cfg_target == CFG_HASH) ||
      ((cfg_target == CFG_XBAR) && (cfg_index < CFG_INDEX_W'(XBAR_EXACT_SLICES)));

  always_comb begin
    cfg_stage_locked = 1'b0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (cfg_stage == stage_t'(s)) begin
        cfg_stage_locked = exact_live_i[s][cfg_bank] || exact_busy_i[s] || commands_pending[s];
      end
    end
  end

  assign cfg_refused = (cfg_bank == active_q) || draining || commit_pending || !cfg_address_valid(
      cfg_target, cfg_stage, cfg_index
  ) || (cfg_exact_protected && cfg_stage_locked);

  // Check a TOKEN_CMD
  stage_t token_stage;
  logic [3:0] token_op;
  logic token_refused;

  assign token_stage = write_word[TOKEN_CMD_STAGE_LSB+:STAGE_W];
  assign token_op = write_word[TOKEN_CMD_OP_LSB+:4];
  assign token_refused = token_full || (token_stage >= stage_t'(NUM_STAGES)) ||
      (token_op > 4'(TOK_METER_READ));

  always_comb begin
    token_push_data = '0;
    token_push_data.stage = token_stage;
    token_push_data.op = token_op_e'(token_op);
    token_push_data.tag = write_word[TOKEN_CMD_TAG_LSB+:TAG_W];
    token_push_data.addr = token_addr_q;
    token_push_data.data = staging_q[TOKEN_DATA_W/32-1:0];
  end

  // Accept or refuse the write
  logic cfg_accept;

  always_comb begin
    write_error = !write_mapped;
    if (is_commit) begin
      write_error = draining || engine_busy || commit_pending;
    end else if (is_cfg_write) begin
      write_error = cfg_refused;
    end else if (is_token_cmd) begin
      write_error = token_refused;
    end else if (is_resp_pop) begin
      write_error = !resp_valid;
    end
  end

  assign commit_accept = write_do && is_commit && !write_error;
  assign cfg_accept = write_do && is_cfg_write && !write_error;
  assign token_push = write_do && is_token_cmd && !write_error;
  assign resp_pop = write_do && is_resp_pop && !write_error;

  // Update the register file
  logic [31:0] frame_limit_word;

  always_comb begin
    frame_limit_word = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (is_frame_limit[s]) begin
        frame_limit_word = merge_strobes(32'(frame_limit_q[s]), write_word, write_strobe);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      control_enable_q <= 1'b0;
      committed_q <= 1'b0;
      active_q <= 1'b0;
      frame_limit_q <= {NUM_SOURCES{FRAME_LIMIT_DEFAULT}};
      punt_mask_q <= '0;
      token_addr_q <= '0;
      staging_q <= '0;
      drain_guard_q <= '0;
      hash_guard_q <= '0;
    end else begin
      if (drain_guard_q != '0) begin
        drain_guard_q <= drain_guard_q - 1'b1;
      end
      if (hash_guard_q != '0) begin
        hash_guard_q <= hash_guard_q - 1'b1;
      end
      if (write_do) begin
        if (is_control && write_strobe[0]) begin
          control_enable_q <= write_word[CONTROL_ENABLE_BIT];
        end
        for (int s = 0; s < NUM_SOURCES; s++) begin
          if (is_frame_limit[s]) begin
            frame_limit_q[s] <= (frame_limit_word > 32'(MAX_FRAME_BYTES)) ?
                FRAME_LIMIT_DEFAULT : frame_limit_word[PKT_LEN_W-1:0];
          end
        end
        if (is_punt_lo) begin
          punt_mask_q[31:0] <= merge_strobes(punt_mask_q[31:0], write_word, write_strobe);
        end
        if (is_punt_hi) begin
          punt_mask_q[63:32] <= merge_strobes(punt_mask_q[63:32], write_word, write_strobe);
        end
        if (is_token_addr) begin
          token_addr_q <= TOKEN_ADDR_W'(merge_strobes(32'(token_addr_q), write_word, write_strobe));
        end
        for (int w = 0; w < STAGING_WORDS; w++) begin
          if (is_staging[w]) begin
            staging_q[w] <= merge_strobes(staging_q[w], write_word, write_strobe);
          end
        end
      end
      if (commit_fire) begin
        active_q <= shadow;
        committed_q <= 1'b1;
        drain_guard_q <= DRAIN_GUARD_CYCLES;
      end
      if (cfg_accept && (cfg_target == CFG_HASH)) begin
        hash_guard_q <= HASH_GUARD_CYCLES;
      end
    end
  end

  // Issue the wide write and capture the global words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_write_q <= '0;
      for (int b = 0; b < 2; b++) begin
        bank_regs_q[b].parse_start <= '0;
        bank_regs_q[b].first_table <= TABLE_END;
        bank_regs_q[b].hdr_growth  <= '0;
      end
    end else begin
      cfg_write_q.valid <= cfg_accept;
      if (cfg_accept) begin
        cfg_write_q.bank   <= cfg_bank;
        cfg_write_q.target <= cfg_target_e'(cfg_target);
        cfg_write_q.stage  <= cfg_stage;
        cfg_write_q.index  <= cfg_index;
        cfg_write_q.data   <= staging_q;
      end
      if (cfg_accept && (cfg_target == CFG_GLOBAL)) begin
        case (cfg_index)
          CFG_INDEX_W'(GLOBAL_PARSE_START): begin
            bank_regs_q[cfg_bank].parse_start <= staging_q[0][$bits(parse_start_t)-1:0];
          end
          CFG_INDEX_W'(GLOBAL_FIRST_TABLE): begin
            bank_regs_q[cfg_bank].first_table <= staging_q[0][$bits(table_id_t)-1:0];
          end
          default: begin
            bank_regs_q[cfg_bank].hdr_growth <= staging_q[0][HDR_OFFSET_W-1:0];
          end
        endcase
      end
    end
  end

  // Register admission enable
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_enable_q <= 1'b0;
    end else begin
      admit_enable_q <= init_done_i && committed_q && control_enable_q;
    end
  end

  assign cfg_write_o = cfg_write_q;
  assign bank_regs_o = bank_regs_q;
  assign active_epoch_o = active_q;
  assign admit_enable_o = admit_enable_q;
  assign frame_limit_o = frame_limit_q;
  assign punt_mask_o = punt_mask_q;

  // Decode the read
  reg_addr_t read_addr;
  logic [3:0] staging_word;
  logic [3:0] resp_word;

  assign read_addr = {ar_addr_q, 2'b00};
  assign staging_word = read_addr[5:2];
  assign resp_word = read_addr[5:2];

  always_comb begin
    read_error = 1'b0;
    read_data  = '0;
    case (read_addr)
      REG_ID: read_data = ID_VALUE;
      REG_BUILD: begin
        read_data[7:0] = 8'(NUM_STAGES);
        read_data[8]   = (BUILD == BUILD_EGRESS);
      end
      REG_CONTROL: read_data[CONTROL_ENABLE_BIT] = control_enable_q;
      REG_STATUS: begin
        read_data[STATUS_INIT_DONE_BIT]  = init_done_i;
        read_data[STATUS_COMMITTED_BIT]  = committed_q;
        read_data[STATUS_TOKEN_FULL_BIT] = token_full;
        read_data[STATUS_RESP_VALID_BIT] = resp_valid;
      end
      REG_COMMIT, REG_CFG_WRITE, REG_TOKEN_CMD, REG_RESP_POP: read_data = '0;
      REG_COMMIT_STATUS: begin
        read_data[COMMIT_ACTIVE_EPOCH_BIT] = active_q;
        read_data[COMMIT_DRAINING_BIT]     = draining;
        read_data[COMMIT_ENGINE_BUSY_BIT]  = engine_busy;
        read_data[COMMIT_DONE_ONCE_BIT]    = committed_q;
        read_data[COMMIT_PENDING_BIT]      = commit_pending;
      end
      REG_INFLIGHT0: read_data = 32'(inflight[0]);
      REG_INFLIGHT1: read_data = 32'(inflight[1]);
      REG_FRAME_LIMIT0: read_data = 32'(frame_limit_q[SRC_CH0]);
      REG_FRAME_LIMIT1: read_data = 32'(frame_limit_q[SRC_CH1]);
      REG_FRAME_LIMIT_CPU: read_data = 32'(frame_limit_q[SRC_CPU]);
      REG_PUNT_MASK_LO: read_data = punt_mask_q[31:0];
      REG_PUNT_MASK_HI: read_data = punt_mask_q[63:32];
      REG_TOKEN_ADDR: read_data = 32'(token_addr_q);
      REG_TOKEN_STATUS: begin
        read_data[4:0]   = 5'(token_count);
        read_data[8]     = token_full;
        read_data[20:16] = 5'(resp_reserved);
        read_data[28:24] = 5'(resp_count);
      end
      REG_RESP_STATUS: begin
        if (resp_valid) begin
          read_data[RESP_VALID_BIT] = 1'b1;
          read_data[RESP_STAGE_LSB+:STAGE_W] = resp_head.stage;
          read_data[RESP_STATUS_LSB+:4] = resp_head.status;
          read_data[RESP_TAG_LSB+:TAG_W] = resp_head.tag;
        end
      end
      default: begin
        if (read_addr[REG_ADDR_W-1:6] == REG_RESP_DATA[REG_ADDR_W-1:6]) begin
          read_data = resp_valid ? resp_head.data[32*resp_word+:32] : '0;
        end else if (read_addr[REG_ADDR_W-1:6] == REG_STAGING[REG_ADDR_W-1:6]) begin
          read_data = staging_q[staging_word];
        end else if (counter_hit) begin
          read_data = counter_data;
        end else begin
          read_error = 1'b1;
        end
      end
    endcase
  end

  // AXI4-Lite handshakes
  `DTX_ASSERT_HOLD(bvalid_hold_a, s_axil_bvalid_o, s_axil_bready_i)
  `DTX_ASSERT_STABLE(bresp_stable_a, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `DTX_ASSERT_HOLD(rvalid_hold_a, s_axil_rvalid_o, s_axil_rready_i)
  `DTX_ASSERT_STABLE(rdata_stable_a, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o,
                                                                        s_axil_rresp_o})
  `DTX_ASSERT(one_write_outstanding_a, s_axil_bvalid_o |-> !s_axil_awready_o && !s_axil_wready_o)
  `DTX_ASSERT(one_read_outstanding_a, s_axil_rvalid_o |-> !s_axil_arready_o)
  `DTX_ASSERT_KNOWN(axil_ready_known_a, {s_axil_awready_o, s_axil_wready_o, s_axil_arready_o,
                                         s_axil_bvalid_o, s_axil_rvalid_o})

  // Banked writes
  `DTX_ASSERT(cfg_write_shadow_a, cfg_write_o.valid |-> (cfg_write_o.bank != active_q))
  `DTX_ASSERT(commit_not_draining_a, commit_accept |-> !draining && !engine_busy)
  `DTX_ASSERT(commit_fire_not_draining_a, commit_fire |-> !draining && !engine_busy)
  `DTX_ASSERT(cfg_write_not_pending_a, cfg_accept |-> !commit_pending)
  `DTX_ASSERT(admit_enable_committed_a, admit_enable_o |-> committed_q)
  `DTX_ASSERT_KNOWN(cfg_write_valid_known_a, cfg_write_o.valid)
  `DTX_ASSERT(resp_head_valid_a, resp_valid |-> resp_head.valid)

endmodule
