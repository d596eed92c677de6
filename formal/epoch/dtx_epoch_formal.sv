// Epoch commit and release proof harness

`include "dtx_assert.svh"

module dtx_epoch_formal
  import dtx_pkg::*;
  import dtx_reg_pkg::*;
#(
    parameter int unsigned NUM_STAGES    = 2,
    parameter int unsigned RELEASE_BOUND = 4,
    parameter int unsigned INFLIGHT_MAX  = 1000
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    // Packets
    input logic   [NUM_SOURCES-1:0]      admit_request_i,
    input logic   [NUM_SOURCES-1:0][1:0] admit_lag_i,
    input logic                          exit_request_i,
    input epoch_t                        exit_epoch_i,
    // Register accesses
    input logic                          write_request_i,
    input logic   [            1:0]      write_select_i,
    input logic   [           31:0]      write_data_i,
    input logic                          aw_delay_i,
    input logic                          w_delay_i,
    input logic                          bready_i,
    input logic                          read_request_i,
    input logic   [            1:0]      read_select_i,
    input logic                          rready_i,
    // Stage state
    input logic   [ NUM_STAGES-1:0]      hash_busy_i,
    input logic   [ NUM_STAGES-1:0][1:0] exact_live_i,
    input logic   [ NUM_STAGES-1:0]      exact_busy_i,
    input logic                          init_done_i
);

  localparam int unsigned INFLIGHT_W = 16;
  localparam int unsigned LAG_DEPTH = 4;
  localparam int unsigned DRAIN_GUARD = 4;
  localparam int unsigned HASH_GUARD = 8;
  localparam int unsigned QUIET_W = 4;

  typedef logic [INFLIGHT_W-1:0] count_t;

  // Register accesses the harness makes
  function automatic reg_addr_t write_address(logic [1:0] select);
    case (select)
      2'd0: return REG_COMMIT;
      2'd1: return REG_CFG_WRITE;
      2'd2: return REG_CONTROL;
      default: return REG_INFLIGHT0;
    endcase
  endfunction

  function automatic reg_addr_t read_address(logic [1:0] select);
    case (select)
      2'd0: return REG_COMMIT_STATUS;
      2'd1: return REG_INFLIGHT0;
      2'd2: return REG_INFLIGHT1;
      default: return REG_STATUS;
    endcase
  endfunction

  // AXI4-Lite master: one write and one read at a time, valid held until ready
  logic aw_valid_q;
  logic w_valid_q;
  logic write_wait_q;
  logic [1:0] write_select_q;
  logic [31:0] write_data_q;
  logic ar_valid_q;
  logic read_wait_q;
  logic [1:0] read_select_q;

  logic awready;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic arready;
  logic [31:0] rdata;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] rresp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rvalid;
  logic write_start;
  logic read_start;

  assign write_start = write_request_i && !write_wait_q;
  assign read_start  = read_request_i && !read_wait_q;

  // Hold a delayed valid once it has been shown
  logic aw_shown_q;
  logic w_shown_q;
  logic aw_present;
  logic w_present;

  assign aw_present = aw_valid_q && (aw_shown_q || !aw_delay_i);
  assign w_present  = w_valid_q && (w_shown_q || !w_delay_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
      aw_shown_q <= 1'b0;
      w_shown_q <= 1'b0;
      write_wait_q <= 1'b0;
      write_select_q <= '0;
      write_data_q <= '0;
      ar_valid_q <= 1'b0;
      read_wait_q <= 1'b0;
      read_select_q <= '0;
    end else begin
      if (write_start) begin
        aw_valid_q <= 1'b1;
        w_valid_q <= 1'b1;
        write_wait_q <= 1'b1;
        write_select_q <= write_select_i;
        write_data_q <= write_data_i;
      end else begin
        if (aw_present && awready) begin
          aw_valid_q <= 1'b0;
        end
        if (w_present && wready) begin
          w_valid_q <= 1'b0;
        end
        if (bvalid && bready_i) begin
          write_wait_q <= 1'b0;
        end
      end
      aw_shown_q <= aw_present && !awready;
      w_shown_q  <= w_present && !wready;
      if (read_start) begin
        ar_valid_q <= 1'b1;
        read_wait_q <= 1'b1;
        read_select_q <= read_select_i;
      end else begin
        if (ar_valid_q && arready) begin
          ar_valid_q <= 1'b0;
        end
        if (rvalid && rready_i) begin
          read_wait_q <= 1'b0;
        end
      end
    end
  end

  // Packets: admitted with the active epoch seen up to three cycles earlier
  epoch_t active_epoch;
  epoch_t [LAG_DEPTH-1:0] epoch_history;
  epoch_t [LAG_DEPTH-1:1] epoch_history_q;
  count_t [1:0] model_inflight_q;
  logic [NUM_SOURCES-1:0] admit;
  epoch_t [NUM_SOURCES-1:0] admit_epoch;
  pipe_exit_t pipe_exit;
  logic [1:0][1:0] admit_count;
  logic room;

  assign epoch_history = {epoch_history_q, active_epoch};
  assign room = (model_inflight_q[0] + model_inflight_q[1]) < count_t'(INFLIGHT_MAX);

  always_comb begin
    admit_count = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      admit[s] = admit_request_i[s] && room;
      admit_epoch[s] = epoch_history[admit_lag_i[s]];
      if (admit[s]) begin
        admit_count[admit_epoch[s]] = admit_count[admit_epoch[s]] + 1'b1;
      end
    end
    pipe_exit = '0;
    pipe_exit.valid = exit_request_i && (model_inflight_q[exit_epoch_i] != '0);
    pipe_exit.meta.flags.epoch = exit_epoch_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_history_q  <= '0;
      model_inflight_q <= '0;
    end else begin
      epoch_history_q <= epoch_history[LAG_DEPTH-2:0];
      for (int e = 0; e < 2; e++) begin
        model_inflight_q[e] <= model_inflight_q[e] + count_t'(admit_count[e]) -
            count_t'(pipe_exit.valid && (pipe_exit.meta.flags.epoch == epoch_t'(e)));
      end
    end
  end

  // Design under proof. Outputs that the properties do not read are left open.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [ NUM_STAGES-1:0] response_ready;
  logic                         token_valid;
  token_t                       token;
  cfg_write_t                   cfg_write;
  bank_regs_t [            1:0] bank_regs;
  logic                         admit_enable;
  pkt_len_t   [NUM_SOURCES-1:0] frame_limit;
  logic       [NUM_REASONS-1:0] punt_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  dtx_config #(
      .NUM_STAGES(NUM_STAGES)
  ) u_config (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awaddr_i (write_address(write_select_q)),
      .s_axil_awvalid_i(aw_present),
      .s_axil_awready_o(awready),
      .s_axil_wdata_i  (write_data_q),
      .s_axil_wstrb_i  (4'hf),
      .s_axil_wvalid_i (w_present),
      .s_axil_wready_o (wready),
      .s_axil_bresp_o  (bresp),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (bready_i),
      .s_axil_araddr_i (read_address(read_select_q)),
      .s_axil_arvalid_i(ar_valid_q),
      .s_axil_arready_o(arready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (rready_i),
      .cfg_write_o     (cfg_write),
      .bank_regs_o     (bank_regs),
      .active_epoch_o  (active_epoch),
      .admit_enable_o  (admit_enable),
      .frame_limit_o   (frame_limit),
      .punt_mask_o     (punt_mask),
      .admit_i         (admit),
      .admit_epoch_i   (admit_epoch),
      .exit_i          (pipe_exit),
      .hash_busy_i     (hash_busy_i),
      .exact_live_i    (exact_live_i),
      .exact_busy_i    (exact_busy_i),
      .init_done_i     (init_done_i),
      .token_valid_o   (token_valid),
      .token_o         (token),
      .token_pop_i     (1'b0),
      .command_done_i  ('0),
      .response_i      ('0),
      .response_ready_o(response_ready),
      .pipe_response_i ('0)
  );

  // Follow the write and read that the unit executes
  logic write_execute;
  logic read_execute;
  logic b_first;
  logic r_first;
  logic bvalid_q;
  logic rvalid_q;
  logic commit_ok;
  logic hash_ok;

  assign write_execute = u_config.write_do;
  assign read_execute = u_config.read_do;
  assign b_first = bvalid && !bvalid_q;
  assign r_first = rvalid && !rvalid_q;
  assign commit_ok = b_first && (write_select_q == 2'd0) && (bresp == RESP_OKAY);
  assign hash_ok = b_first && (write_select_q == 2'd1) && (bresp == RESP_OKAY) &&
      (write_data_q[CFG_WRITE_TARGET_LSB+:6] == 6'(CFG_HASH));

  // Snapshot the model where a write or read executes. The guard counters read k - 2 in the
  // k-th cycle after the write that started the guard executed.
  epoch_t shadow;
  logic model_draining;
  logic [QUIET_W-1:0] since_commit_q;
  logic [QUIET_W-1:0] since_hash_q;
  logic commit_forbidden;
  logic commit_forbidden_q;
  epoch_t active_at_write_q;
  logic model_draining_at_read_q;
  count_t [1:0] model_at_read_q;
  logic [1:0][1:0] admit_count_q;
  logic [1:0] exit_q;
  count_t [1:0] model_lagged;

  assign shadow = !active_epoch;
  assign model_draining = model_inflight_q[shadow] != '0;
  assign commit_forbidden = model_draining || (|hash_busy_i) ||
      (since_commit_q < QUIET_W'(DRAIN_GUARD - 1)) || (since_hash_q < QUIET_W'(HASH_GUARD - 1));

  // The unit counts an event one cycle later than the model
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      model_lagged[e] = model_inflight_q[e] - count_t'(admit_count_q[e]) + count_t'(exit_q[e]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_q <= 1'b0;
      rvalid_q <= 1'b0;
      since_commit_q <= '1;
      since_hash_q <= '1;
      commit_forbidden_q <= 1'b0;
      active_at_write_q <= '0;
      model_draining_at_read_q <= 1'b0;
      model_at_read_q <= '0;
      admit_count_q <= '0;
      exit_q <= '0;
    end else begin
      bvalid_q <= bvalid;
      rvalid_q <= rvalid;
      since_commit_q <= commit_ok ? '0 : since_commit_q + QUIET_W'(since_commit_q != '1);
      since_hash_q <= hash_ok ? '0 : since_hash_q + QUIET_W'(since_hash_q != '1);
      if (write_execute) begin
        commit_forbidden_q <= commit_forbidden;
        active_at_write_q  <= active_epoch;
      end
      if (read_execute) begin
        model_draining_at_read_q <= model_draining;
        model_at_read_q <= model_lagged;
      end
      admit_count_q <= admit_count;
      for (int e = 0; e < 2; e++) begin
        exit_q[e] <= pipe_exit.valid && (pipe_exit.meta.flags.epoch == epoch_t'(e));
      end
    end
  end

  // Count quiet cycles of the shadow epoch
  logic [QUIET_W-1:0] quiet_q;
  logic shadow_event;

  always_comb begin
    shadow_event = (active_epoch != epoch_history_q[1]) ||
        (pipe_exit.valid && (pipe_exit.meta.flags.epoch == shadow));
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (admit[s] && (admit_epoch[s] == shadow)) begin
        shadow_event = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else if (shadow_event) begin
      quiet_q <= '0;
    end else if (quiet_q != '1) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  // Properties, read by the formal checks only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] inflight_ok;
  logic no_underflow_ok;
  logic draining_ok;
  logic reported_draining_ok;
  logic reported_inflight_ok;
  logic commit_refused_ok;
  logic epoch_flip_ok;
  logic release_ok;

  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar e = 0; e < 2; e++) begin : g_inflight
    assign inflight_ok[e] = u_config.u_counters.inflight_q[e] == model_lagged[e];
  end

  // The model admits up to one packet per source past its limit
  localparam count_t InflightCeiling = count_t'(INFLIGHT_MAX + NUM_SOURCES - 1);

  assign no_underflow_ok = (u_config.u_counters.inflight_q[0] <= InflightCeiling) &&
      (u_config.u_counters.inflight_q[1] <= InflightCeiling);
  assign draining_ok = !model_draining || u_config.draining;
  assign reported_draining_ok = !(r_first && (read_select_q == 2'd0)) ||
      rdata[COMMIT_DRAINING_BIT] || !model_draining_at_read_q;
  assign reported_inflight_ok = !(r_first && (read_select_q != 2'd0) && (read_select_q != 2'd3)) ||
      (rdata == 32'(model_at_read_q[read_select_q == 2'd2]));
  assign commit_refused_ok = !(b_first && (write_select_q == 2'd0) && commit_forbidden_q) ||
      (bresp == RESP_SLVERR);
  assign epoch_flip_ok = (active_epoch == epoch_history_q[1]) ||
      (bvalid && !bvalid_q && (write_select_q == 2'd0) && (bresp == RESP_OKAY) &&
       (active_at_write_q != active_epoch));
  assign release_ok = !((quiet_q >= QUIET_W'(RELEASE_BOUND)) && !shadow_event && !model_draining) ||
      !u_config.draining;

`ifdef FORMAL
  // Start in reset, reset again at any time
  logic formal_start_q = 1'b1;

  always @(posedge clk_i) begin
    formal_start_q <= 1'b0;
  end

  start_in_reset_m :
  assume property (@(posedge clk_i) !formal_start_q || !rst_ni);

  inflight_a :
  assert property (@(posedge clk_i) !rst_ni || (&inflight_ok));
  no_underflow_a :
  assert property (@(posedge clk_i) !rst_ni || no_underflow_ok);
  draining_a :
  assert property (@(posedge clk_i) !rst_ni || draining_ok);
  reported_draining_a :
  assert property (@(posedge clk_i) !rst_ni || reported_draining_ok);
  reported_inflight_a :
  assert property (@(posedge clk_i) !rst_ni || reported_inflight_ok);
  commit_refused_a :
  assert property (@(posedge clk_i) !rst_ni || commit_refused_ok);
  epoch_flip_a :
  assert property (@(posedge clk_i) !rst_ni || epoch_flip_ok);
  release_a :
  assert property (@(posedge clk_i) !rst_ni || release_ok);
`else
  int unsigned failures[8];
  int unsigned hits[8];

  // Count packets of each epoch as the model does
  inflight_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &inflight_ok) hits[0]++;
  else begin
    failures[0]++;
    $display("ERROR: in-flight counts %0d %0d, model %0d %0d", u_config.u_counters.inflight_q[0],
             u_config.u_counters.inflight_q[1], model_lagged[0], model_lagged[1]);
  end

  // Never count below zero
  no_underflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) no_underflow_ok) hits[1]++;
  else begin
    failures[1]++;
    $display("ERROR: in-flight count wrapped");
  end

  // Keep draining while a shadow packet is in flight
  draining_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) model_draining |-> u_config.draining)
    hits[2]++;
  else begin
    failures[2]++;
    $display("ERROR: bank %0d released with %0d packets in flight", shadow,
             model_inflight_q[shadow]);
  end

  // Report draining while a shadow packet is in flight
  reported_draining_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (r_first && (read_select_q == 2'd0) && model_draining_at_read_q) |->
      rdata[COMMIT_DRAINING_BIT])
    hits[3]++;
  else begin
    failures[3]++;
    $display("ERROR: COMMIT_STATUS reported release with packets in flight");
  end

  // Report the in-flight counts
  reported_inflight_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (r_first && (read_select_q inside {2'd1, 2'd2})) |->
      rdata == 32'(model_at_read_q[read_select_q == 2'd2]))
    hits[4]++;
  else begin
    failures[4]++;
    $display("ERROR: INFLIGHT read %0d", rdata);
  end

  // Refuse a commit while draining or busy
  commit_refused_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (b_first && (write_select_q == 2'd0) && commit_forbidden_q) |-> bresp == RESP_SLVERR)
    hits[5]++;
  else begin
    failures[5]++;
    $display("ERROR: commit accepted while draining or busy");
  end

  // Flip the epoch only with an accepted commit
  epoch_flip_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (active_epoch != epoch_history_q[1]) |->
      b_first && (write_select_q == 2'd0) && (bresp == RESP_OKAY) &&
      (active_at_write_q != active_epoch))
    hits[6]++;
  else begin
    failures[6]++;
    $display("ERROR: epoch changed without an accepted commit");
  end

  // Release the bank within its bound once its traffic stops
  release_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((quiet_q >= QUIET_W'(RELEASE_BOUND)) && !shadow_event && !model_draining) |->
      !u_config.draining)
    hits[7]++;
  else begin
    failures[7]++;
    $display("ERROR: bank %0d still draining %0d quiet cycles after its traffic", shadow, quiet_q);
  end
`endif

endmodule
