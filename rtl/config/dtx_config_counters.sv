// Epoch and packet counters

`include "dtx_assert.svh"

module dtx_config_counters
  import dtx_pkg::*;
  import dtx_reg_pkg::*;
#(
    localparam int unsigned INFLIGHT_W = 16
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic       [NUM_SOURCES-1:0]                 admit_i,
    input  epoch_t     [NUM_SOURCES-1:0]                 admit_epoch_i,
    input  pipe_exit_t                                   exit_i,
    output logic       [            1:0][INFLIGHT_W-1:0] inflight_o,
    // Register read, data valid in the same cycle
    input  logic       [ REG_ADDR_W-1:2]                 read_addr_i,
    output logic                                         read_hit_o,
    output logic       [           31:0]                 read_data_o
);

  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned REASON_STRIDE_W = 8;

  typedef logic [COUNTER_W-1:0] counter_t;

  // Register the events
  logic [NUM_SOURCES-1:0] admit_q;
  epoch_t [NUM_SOURCES-1:0] admit_epoch_q;
  logic exit_valid_q;
  logic [1:0] exit_src_q;
  epoch_t exit_epoch_q;
  logic exit_drop_q;
  logic exit_punt_q;
  logic exit_fail_q;
  logic exit_oversize_q;
  logic exit_rx_error_q;
  reason_t exit_reason_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_q <= '0;
      admit_epoch_q <= '0;
      exit_valid_q <= 1'b0;
      exit_src_q <= '0;
      exit_epoch_q <= '0;
      exit_drop_q <= 1'b0;
      exit_punt_q <= 1'b0;
      exit_fail_q <= 1'b0;
      exit_oversize_q <= 1'b0;
      exit_rx_error_q <= 1'b0;
      exit_reason_q <= '0;
    end else begin
      admit_q <= admit_i;
      admit_epoch_q <= admit_epoch_i;
      exit_valid_q <= exit_i.valid;
      exit_src_q <= exit_i.meta.flags.src;
      exit_epoch_q <= exit_i.meta.flags.epoch;
      exit_drop_q <= exit_i.meta.flags.drop;
      exit_punt_q <= exit_i.meta.flags.punt;
      exit_fail_q <= exit_i.meta.flags.parse_fail;
      exit_oversize_q <= exit_i.meta.flags.oversize;
      exit_rx_error_q <= exit_i.meta.flags.rx_error;
      exit_reason_q <= exit_i.meta.reason;
    end
  end

  // Count packets in flight per epoch
  logic [1:0][INFLIGHT_W-1:0] inflight_q;
  logic [1:0][1:0] admits_per_epoch;

  always_comb begin
    admits_per_epoch = '0;
    for (int e = 0; e < 2; e++) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        admits_per_epoch[e] = admits_per_epoch[e] + 2'(admit_q[s] && (admit_epoch_q[s] == epoch_t'(e)));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        inflight_q[e] <= inflight_q[e] + INFLIGHT_W'(admits_per_epoch[e]) -
            INFLIGHT_W'(exit_valid_q && (exit_epoch_q == epoch_t'(e)));
      end
    end
  end

  assign inflight_o = inflight_q;

  // Count packets per source
  counter_t [NUM_SOURCES-1:0] pkt_in_q;
  counter_t [NUM_SOURCES-1:0] pkt_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_in_q  <= '0;
      pkt_out_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (admit_q[s]) begin
          pkt_in_q[s] <= pkt_in_q[s] + 1'b1;
        end
        if (exit_valid_q && (exit_src_q == 2'(s))) begin
          pkt_out_q[s] <= pkt_out_q[s] + 1'b1;
        end
      end
    end
  end

  // Count drops, punts and errors per reason with one adder per kind
  counter_t [NUM_REASONS-1:0] drop_q;
  counter_t [NUM_REASONS-1:0] punt_q;
  counter_t [NUM_REASONS-1:0] error_q;
  counter_t drop_next;
  counter_t punt_next;
  counter_t error_next;
  counter_t oversize_next;
  counter_t rx_error_next;
  logic count_drop;
  logic count_punt;
  logic count_fail;
  logic count_oversize;
  logic count_rx_error;

  // Oversize and input errors have their own counters, so a failed parse never shares them
  assign count_drop = exit_valid_q && exit_drop_q;
  assign count_punt = exit_valid_q && exit_punt_q;
  assign count_fail = exit_valid_q && exit_fail_q &&
      (exit_reason_q != RSN_OVERSIZE) && (exit_reason_q != RSN_RX_ERROR);
  assign count_oversize = exit_valid_q && exit_oversize_q;
  assign count_rx_error = exit_valid_q && exit_rx_error_q && !exit_oversize_q;

  assign drop_next = drop_q[exit_reason_q] + 1'b1;
  assign punt_next = punt_q[exit_reason_q] + 1'b1;
  assign error_next = error_q[exit_reason_q] + 1'b1;
  assign oversize_next = error_q[RSN_OVERSIZE] + 1'b1;
  assign rx_error_next = error_q[RSN_RX_ERROR] + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q  <= '0;
      punt_q  <= '0;
      error_q <= '0;
    end else begin
      for (int r = 0; r < NUM_REASONS; r++) begin
        if (count_drop && (exit_reason_q == reason_t'(r))) begin
          drop_q[r] <= drop_next;
        end
        if (count_punt && (exit_reason_q == reason_t'(r))) begin
          punt_q[r] <= punt_next;
        end
        if (count_fail && (exit_reason_q == reason_t'(r))) begin
          error_q[r] <= error_next;
        end
      end
      if (count_oversize) begin
        error_q[RSN_OVERSIZE] <= oversize_next;
      end
      if (count_rx_error) begin
        error_q[RSN_RX_ERROR] <= rx_error_next;
      end
    end
  end

  // Decode reads
  logic [REASON_W-1:0] read_reason;
  logic [1:0] read_source;

  assign read_reason = read_addr_i[2+:REASON_W];
  assign read_source = read_addr_i[3:2];

  always_comb begin
    read_hit_o  = 1'b0;
    read_data_o = '0;
    if (read_addr_i[REG_ADDR_W-1:REASON_STRIDE_W] == REG_DROP_COUNT[REG_ADDR_W-1:REASON_STRIDE_W]) begin
      read_hit_o  = 1'b1;
      read_data_o = drop_q[read_reason];
    end else if (read_addr_i[REG_ADDR_W-1:REASON_STRIDE_W] ==
                 REG_PUNT_COUNT[REG_ADDR_W-1:REASON_STRIDE_W]) begin
      read_hit_o  = 1'b1;
      read_data_o = punt_q[read_reason];
    end else if (read_addr_i[REG_ADDR_W-1:REASON_STRIDE_W] ==
                 REG_PARSE_ERROR_COUNT[REG_ADDR_W-1:REASON_STRIDE_W]) begin
      read_hit_o  = 1'b1;
      read_data_o = error_q[read_reason];
    end else if ((read_addr_i[REG_ADDR_W-1:4] == REG_PKT_IN[REG_ADDR_W-1:4]) &&
                 (read_source < 2'(NUM_SOURCES))) begin
      read_hit_o  = 1'b1;
      read_data_o = pkt_in_q[read_source];
    end else if ((read_addr_i[REG_ADDR_W-1:4] == REG_PKT_OUT[REG_ADDR_W-1:4]) &&
                 (read_source < 2'(NUM_SOURCES))) begin
      read_hit_o  = 1'b1;
      read_data_o = pkt_out_q[read_source];
    end
  end

  // Epoch counts never go below zero
  for (genvar e = 0; e < 2; e++) begin : g_inflight_checks
    `DTX_ASSERT(inflight_no_underflow_a,
                (exit_valid_q && (exit_epoch_q == epoch_t'(e))) |->
                (inflight_q[e] != '0) || (admits_per_epoch[e] != '0))
  end

  `DTX_ASSERT_KNOWN(admit_known_a, admit_i)
  `DTX_ASSERT_KNOWN(exit_valid_known_a, exit_i.valid)

endmodule
