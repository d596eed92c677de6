// Reorder harness under random stimulus

// The testbench drives and counts from procedural blocks with blocking assignments
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */

module sim_reorder;
  import dtx_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned RESET_AT = 17000;
  localparam int unsigned NUM_PROPERTIES = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NUM_SOURCES-1:0] admit_request = '0;
  logic [NUM_SOURCES-1:0] result_request = '0;
  logic [NUM_SOURCES-1:0][4:0] result_pick = '0;
  logic [NUM_SOURCES-1:0] tail_request = '0;
  logic [NUM_SOURCES-1:0][4:0] tail_pick = '0;
  logic token_request = 1'b0;
  logic [MAX_STAGES-1:0] maint_request = '0;

  dtx_reorder_formal u_harness (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .admit_request_i (admit_request),
      .result_request_i(result_request),
      .result_pick_i   (result_pick),
      .tail_request_i  (tail_request),
      .tail_pick_i     (tail_pick),
      .token_request_i (token_request),
      .maint_request_i (maint_request)
  );

  always #1 clk = !clk;

  // Pick near the oldest open packet most of the time
  function automatic logic [4:0] pick(int unsigned s);
    if ($urandom_range(1, 0) == 0) begin
      return 5'($urandom);
    end
    return 5'(u_harness.pop_seq_q[s][4:0] + 5'($urandom_range(5, 0)));
  endfunction

  int unsigned packets_out[NUM_SOURCES];
  int unsigned passed;
  int unsigned failed;

  initial begin
    int unsigned load;
    $display("sim_reorder: %0d cycles, reset again at cycle %0d", CYCLES, RESET_AT);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Change the load every thousand cycles
      if (cycle % 1000 == 0) begin
        load = $urandom_range(9, 2);
        $display("sim_reorder: cycle %0d, load %0d, out %0d %0d %0d", cycle, load, packets_out[0],
                 packets_out[1], packets_out[2]);
      end
      if (cycle == RESET_AT) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end

      // Drive random requests
      for (int s = 0; s < NUM_SOURCES; s++) begin
        admit_request[s] = $urandom_range(9, 0) < load;
        result_request[s] = $urandom_range(9, 0) < load + 1;
        tail_request[s] = $urandom_range(9, 0) < load + 1;
        result_pick[s] = pick(s);
        tail_pick[s] = pick(s);
      end
      token_request = $urandom_range(7, 0) == 0;
      maint_request = ($urandom_range(15, 0) == 0) ? MAX_STAGES'(1) << $urandom_range(7, 0) : '0;
    end

    // Report each property
    for (int p = 0; p < NUM_PROPERTIES; p++) begin
      if (u_harness.failures[p] == 0) begin
        passed++;
      end else begin
        failed++;
      end
      $display("sim_reorder: property %0d checked %0d times, %0d failures", p, u_harness.hits[p],
               u_harness.failures[p]);
    end

    // Fail a run that moved no packets of some source
    for (int s = 0; s < NUM_SOURCES; s++) begin
      $display("sim_reorder: source %0d sent %0d packets", s, packets_out[s]);
      if (packets_out[s] == 0) begin
        failed++;
      end else begin
        passed++;
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Count packets at the output
  always @(posedge clk) begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (rst_n && u_harness.out_valid[s]) begin
        packets_out[s]++;
      end
    end
  end

endmodule
