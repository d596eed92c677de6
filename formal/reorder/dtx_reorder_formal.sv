// Reorder and pipe entry proof harness

`include "dtx_assert.svh"

module dtx_reorder_formal
  import dtx_pkg::*;
#(
    parameter int unsigned CHANNEL_BOUND = 5,
    parameter int unsigned CPU_BOUND     = 20
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic [NUM_SOURCES-1:0]      admit_request_i,
    input logic [NUM_SOURCES-1:0]      result_request_i,
    input logic [NUM_SOURCES-1:0][4:0] result_pick_i,
    input logic [NUM_SOURCES-1:0]      tail_request_i,
    input logic [NUM_SOURCES-1:0][4:0] tail_pick_i,
    input logic                        token_request_i,
    input logic [ MAX_STAGES-1:0]      maint_request_i
);

  localparam int unsigned QUEUE_DEPTH = 32;
  localparam int unsigned INDEX_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned RESERVED_PERIOD = 16;
  localparam int unsigned PERIOD_W = $clog2(RESERVED_PERIOD);
  localparam int unsigned WAIT_W = 6;

  typedef logic [INDEX_W-1:0] index_t;

  // Tag the data of each packet with the low bits of its sequence number. Six bits tell apart
  // every packet that can share a queue index within two turns of the queue, and keep the
  // queue memories small enough for the solver.
  localparam int unsigned PACKET_TAG_W = INDEX_W + 1;

  // The upper sequence bits are left out on purpose
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pkt_len_t length_of(seq_t seq);
    return pkt_len_t'(seq[PACKET_TAG_W-1:0]);
  endfunction

  function automatic logic [7:0] transitions_of(seq_t seq);
    return 8'(~seq[PACKET_TAG_W-1:0]);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic epoch_t epoch_of(seq_t seq);
    return seq[0] ^ seq[INDEX_W];
  endfunction

  // Design under proof. The checks read only part of the slot, and the token pop is not checked.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [NUM_SOURCES-1:0] admit;
  pkt_tail_t     [NUM_SOURCES-1:0] tail;
  parse_result_t [NUM_SOURCES-1:0] result;
  logic          [NUM_SOURCES-1:0] ready;
  logic          [NUM_SOURCES-1:0] head_valid;
  slot_t         [NUM_SOURCES-1:0] head;
  logic          [NUM_SOURCES-1:0] head_pop;
  logic                            token_pop;
  token_t                          token;
  bank_regs_t    [            1:0] bank_regs;
  slot_t                           slot;
  /* verilator lint_on UNUSEDSIGNAL */

  dtx_reorder u_reorder (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .admit_i     (admit),
      .tail_i      (tail),
      .result_i    (result),
      .punt_mask_i ('0),
      .ready_o     (ready),
      .head_valid_o(head_valid),
      .head_o      (head),
      .head_pop_i  (head_pop)
  );

  assign token = '0;
  assign bank_regs = '0;

  dtx_pipe_entry u_pipe_entry (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .head_valid_i (head_valid),
      .head_i       (head),
      .head_pop_o   (head_pop),
      .token_valid_i(token_request_i),
      .token_i      (token),
      .token_pop_o  (token_pop),
      .maint_req_i  (maint_request_i),
      .bank_regs_i  (bank_regs),
      .slot_o       (slot)
  );

  // Track each source: admitted, taken by the arbiter, seen at the output
  seq_t [NUM_SOURCES-1:0] admit_seq_q;
  seq_t [NUM_SOURCES-1:0] pop_seq_q;
  seq_t [NUM_SOURCES-1:0] out_seq_q;
  logic [NUM_SOURCES-1:0][QUEUE_DEPTH-1:0] result_pending_q;
  logic [NUM_SOURCES-1:0][QUEUE_DEPTH-1:0] tail_pending_q;
  logic [NUM_SOURCES-1:0] window_open;
  logic [NUM_SOURCES-1:0] next_complete;
  logic [NUM_SOURCES-1:0] out_valid;
  index_t [NUM_SOURCES-1:0] pop_index;
  index_t [NUM_SOURCES-1:0] admit_index;

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    seq_t result_seq;
    seq_t tail_seq;

    assign admit_index[s] = admit_seq_q[s][INDEX_W-1:0];
    assign pop_index[s] = pop_seq_q[s][INDEX_W-1:0];
    assign window_open[s] = admit_seq_q[s] != pop_seq_q[s];
    assign next_complete[s] = window_open[s] && !result_pending_q[s][pop_index[s]] &&
        !tail_pending_q[s][pop_index[s]];
    assign out_valid[s] = (slot.kind == SLOT_PACKET) && (slot.meta.flags.src == 2'(s));

    // Admit only when the queue has room
    assign admit[s] = admit_request_i[s] && ready[s];

    // Deliver a result or tail only for an admitted packet that has none yet
    assign result_seq = pop_seq_q[s] + seq_t'(index_t'(result_pick_i[s] - pop_index[s]));
    assign tail_seq = pop_seq_q[s] + seq_t'(index_t'(tail_pick_i[s] - pop_index[s]));

    always_comb begin
      result[s] = '0;
      result[s].valid = result_request_i[s] && result_pending_q[s][result_pick_i[s]];
      result[s].seq = result_seq;
      result[s].epoch = epoch_of(result_seq);
      result[s].transitions = transitions_of(result_seq);

      tail[s] = '0;
      tail[s].valid = tail_request_i[s] && tail_pending_q[s][tail_pick_i[s]];
      tail[s].seq = tail_seq;
      tail[s].length = length_of(tail_seq);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        admit_seq_q[s] <= '0;
        pop_seq_q[s] <= '0;
        out_seq_q[s] <= '0;
        result_pending_q[s] <= '0;
        tail_pending_q[s] <= '0;
      end else begin
        admit_seq_q[s] <= admit_seq_q[s] + seq_t'(admit[s]);
        pop_seq_q[s]   <= pop_seq_q[s] + seq_t'(head_pop[s]);
        out_seq_q[s]   <= out_seq_q[s] + seq_t'(out_valid[s]);
        for (int i = 0; i < QUEUE_DEPTH; i++) begin
          if (admit[s] && (admit_index[s] == index_t'(i))) begin
            result_pending_q[s][i] <= 1'b1;
            tail_pending_q[s][i]   <= 1'b1;
          end else begin
            if (result[s].valid && (result_pick_i[s] == index_t'(i))) begin
              result_pending_q[s][i] <= 1'b0;
            end
            if (tail[s].valid && (tail_pick_i[s] == index_t'(i))) begin
              tail_pending_q[s][i] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Count the reserved slots
  logic [PERIOD_W-1:0] period_q;
  logic reserved;
  logic reserved_lost;

  assign reserved = period_q == PERIOD_W'(RESERVED_PERIOD - 1);
  assign reserved_lost = reserved && (token_request_i || (|maint_request_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q <= '0;
    end else begin
      period_q <= period_q + 1'b1;
    end
  end

  // Count the cycles a complete next packet waits to leave
  logic [NUM_SOURCES-1:0][WAIT_W-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (!next_complete[s] || head_pop[s] || ((s == int'(SRC_CPU)) && reserved_lost)) begin
          wait_q[s] <= '0;
        end else if (wait_q[s] != '1) begin
          wait_q[s] <= wait_q[s] + 1'b1;
        end
      end
    end
  end

  // Properties of each source, read by the formal checks only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_SOURCES-1:0] pop_complete_ok;
  logic [NUM_SOURCES-1:0] out_order_ok;
  logic [NUM_SOURCES-1:0] out_data_ok;
  logic [NUM_SOURCES-1:0] out_admitted_ok;
  logic [NUM_SOURCES-1:0] wait_bound_ok;

  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_check
    localparam int unsigned Bound = (s == SRC_CPU) ? CPU_BOUND : CHANNEL_BOUND;

    assign pop_complete_ok[s] = !head_pop[s] || next_complete[s];
    assign out_order_ok[s] = !out_valid[s] || (slot.meta.seq == out_seq_q[s]);
    assign out_admitted_ok[s] = !out_valid[s] || (out_seq_q[s] != pop_seq_q[s]);
    assign out_data_ok[s] = !out_valid[s] || ((slot.meta.pkt_len == 16'(length_of(
        slot.meta.seq
    ))) && (slot.meta.transitions == transitions_of(
        slot.meta.seq
    )) && (slot.meta.flags.epoch == epoch_of(
        slot.meta.seq
    )) && !slot.meta.flags.drop && !slot.meta.flags.punt);
    assign wait_bound_ok[s] = wait_q[s] < WAIT_W'(Bound);
  end

`ifdef FORMAL
  // Start in reset, reset again at any time
  logic formal_start_q = 1'b1;

  always @(posedge clk_i) begin
    formal_start_q <= 1'b0;
  end

  start_in_reset_m :
  assume property (@(posedge clk_i) !formal_start_q || !rst_ni);

  pop_complete_a :
  assert property (@(posedge clk_i) !rst_ni || (&pop_complete_ok));
  out_order_a :
  assert property (@(posedge clk_i) !rst_ni || (&out_order_ok));
  out_admitted_a :
  assert property (@(posedge clk_i) !rst_ni || (&out_admitted_ok));
  out_data_a :
  assert property (@(posedge clk_i) !rst_ni || (&out_data_ok));
  wait_bound_a :
  assert property (@(posedge clk_i) !rst_ni || (&wait_bound_ok));
`else
  int unsigned failures[5];
  int unsigned hits[5];

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_sva
    localparam int unsigned Bound = (s == SRC_CPU) ? CPU_BOUND : CHANNEL_BOUND;

    // Take a head only once both halves are in
    pop_complete_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) head_pop[s] |-> next_complete[s])
      hits[0]++;
    else begin
      failures[0]++;
      $display("ERROR: %m source %0d popped an incomplete packet", s);
    end

    // Leave in sequence order
    out_order_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_valid[s] |-> slot.meta.seq == out_seq_q[s])
      hits[1]++;
    else begin
      failures[1]++;
      $display("ERROR: %m source %0d left seq %0d, expected %0d", s, slot.meta.seq, out_seq_q[s]);
    end

    // Leave only after the arbiter took the packet
    out_admitted_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_valid[s] |-> out_seq_q[s] != pop_seq_q[s])
      hits[2]++;
    else begin
      failures[2]++;
      $display("ERROR: %m source %0d left a packet it never took", s);
    end

    // Carry the result and tail of the same packet
    out_data_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_valid[s] |->
        (slot.meta.pkt_len == 16'(length_of(
        slot.meta.seq
    ))) && (slot.meta.transitions == transitions_of(
        slot.meta.seq
    )) && (slot.meta.flags.epoch == epoch_of(
        slot.meta.seq
    )) && !slot.meta.flags.drop && !slot.meta.flags.punt)
      hits[3]++;
    else begin
      failures[3]++;
      $display("ERROR: %m source %0d seq %0d carries another packet's data", s, slot.meta.seq);
    end

    // Take a complete next packet within its bound
    wait_bound_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        next_complete[s] |-> wait_q[s] < WAIT_W'(Bound))
      hits[4]++;
    else begin
      failures[4]++;
      $display("ERROR: %m source %0d waited %0d cycles", s, wait_q[s]);
    end
  end
`endif

endmodule
