// Epoch harness under random stimulus

// The testbench drives and counts from procedural blocks with blocking assignments
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */

module sim_epoch;
  import dtx_pkg::*;

  localparam int unsigned NUM_STAGES = 2;
  localparam int unsigned CYCLES = 60000;
  localparam int unsigned NUM_PROPERTIES = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NUM_SOURCES-1:0] admit_request = '0;
  logic [NUM_SOURCES-1:0][1:0] admit_lag = '0;
  logic exit_request = 1'b0;
  epoch_t exit_epoch = 1'b0;
  logic write_request = 1'b0;
  logic [1:0] write_select = '0;
  logic [31:0] write_data = '0;
  logic aw_delay = 1'b0;
  logic w_delay = 1'b0;
  logic bready = 1'b0;
  logic read_request = 1'b0;
  logic [1:0] read_select = '0;
  logic rready = 1'b0;
  logic [NUM_STAGES-1:0] hash_busy = '0;
  logic [NUM_STAGES-1:0][1:0] exact_live = '0;
  logic [NUM_STAGES-1:0] exact_busy = '0;
  logic init_done = 1'b0;

  dtx_epoch_formal #(
      .NUM_STAGES(NUM_STAGES)
  ) u_harness (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .admit_request_i(admit_request),
      .admit_lag_i    (admit_lag),
      .exit_request_i (exit_request),
      .exit_epoch_i   (exit_epoch),
      .write_request_i(write_request),
      .write_select_i (write_select),
      .write_data_i   (write_data),
      .aw_delay_i     (aw_delay),
      .w_delay_i      (w_delay),
      .bready_i       (bready),
      .read_request_i (read_request),
      .read_select_i  (read_select),
      .rready_i       (rready),
      .hash_busy_i    (hash_busy),
      .exact_live_i   (exact_live),
      .exact_busy_i   (exact_busy),
      .init_done_i    (init_done)
  );

  always #1 clk = !clk;

  int unsigned commits_accepted;
  int unsigned commits_refused;
  int unsigned releases;
  int unsigned passed;
  int unsigned failed;

  initial begin
    int unsigned admit_load;
    int unsigned exit_load;
    $display("sim_epoch: %0d cycles with a reset every 20000", CYCLES);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Alternate bursts of traffic with quiet periods
      if (cycle % 500 == 0) begin
        admit_load = $urandom_range(3, 0);
        exit_load  = $urandom_range(9, 3);
        $display("sim_epoch: cycle %0d, commits %0d accepted %0d refused, releases %0d", cycle,
                 commits_accepted, commits_refused, releases);
      end
      if ((cycle % 20000 == 0) && (cycle != 0)) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end

      // Drive random packets and register accesses
      for (int s = 0; s < NUM_SOURCES; s++) begin
        admit_request[s] = $urandom_range(9, 0) < admit_load;
        admit_lag[s] = 2'($urandom);
      end
      exit_request = $urandom_range(9, 0) < exit_load;
      exit_epoch = 1'($urandom);
      write_request = $urandom_range(3, 0) == 0;
      write_select = ($urandom_range(1, 0) == 0) ? 2'd0 : 2'($urandom);
      write_data = $urandom;
      if ($urandom_range(1, 0) == 0) begin
        write_data[29:24] = 6'(CFG_HASH);
      end
      aw_delay = $urandom_range(3, 0) == 0;
      w_delay = $urandom_range(3, 0) == 0;
      bready = $urandom_range(3, 0) != 0;
      read_request = $urandom_range(1, 0) == 0;
      read_select = 2'($urandom);
      rready = $urandom_range(3, 0) != 0;
      hash_busy = ($urandom_range(15, 0) == 0) ? NUM_STAGES'($urandom) : '0;
      exact_live = (2 * NUM_STAGES)'($urandom);
      exact_busy = NUM_STAGES'($urandom);
      init_done = $urandom_range(7, 0) != 0;
    end

    // Report each property
    for (int p = 0; p < NUM_PROPERTIES; p++) begin
      if (u_harness.failures[p] == 0) begin
        passed++;
      end else begin
        failed++;
      end
      $display("sim_epoch: property %0d checked %0d times, %0d failures", p, u_harness.hits[p],
               u_harness.failures[p]);
    end

    // Fail a run that never committed, refused or released
    $display("sim_epoch: commits %0d accepted %0d refused, releases %0d", commits_accepted,
             commits_refused, releases);
    if ((commits_accepted == 0) || (commits_refused == 0) || (releases == 0)) begin
      failed++;
    end else begin
      passed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Count commits and releases
  logic draining_q = 1'b0;

  always @(posedge clk) begin
    draining_q <= u_harness.u_config.draining;
    if (rst_n && u_harness.b_first && (u_harness.write_select_q == 2'd0)) begin
      if (u_harness.bresp == dtx_reg_pkg::RESP_OKAY) begin
        commits_accepted++;
      end else begin
        commits_refused++;
      end
    end
    if (rst_n && draining_q && !u_harness.u_config.draining) begin
      releases++;
    end
  end

endmodule
