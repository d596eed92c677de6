// Reorder queue of one source

`include "dtx_assert.svh"

module dtx_reorder_queue
  import dtx_pkg::*;
#(
    parameter src_e SRC = SRC_CH0
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            admit_i,
    input  pkt_tail_t                       tail_i,
    input  parse_result_t                   result_i,
    input  logic          [NUM_REASONS-1:0] punt_mask_i,
    output logic                            ready_o,
    output logic                            head_valid_o,
    output slot_t                           head_o,
    input  logic                            head_pop_i
);

  localparam int unsigned QUEUE_DEPTH = 32;
  localparam int unsigned INDEX_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef logic [INDEX_W-1:0] index_t;

  typedef struct packed {
    epoch_t      epoch;
    hdr_offset_t parse_end;
    logic [7:0]  transitions;
    logic        fail;
    reason_t     reason;
    phv_t        phv;
  } result_entry_t;

  typedef struct packed {
    pkt_len_t   length;
    logic       runt;
    logic       oversize;
    logic       rx_error;
    logic       out_channel;
    logic [7:0] egress_port;
    logic [7:0] egress_queue;
    logic [7:0] mirror_session;
  } tail_entry_t;

  // Count packets admitted and not yet popped
  logic [COUNT_W-1:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + COUNT_W'(admit_i) - COUNT_W'(head_pop_i);
    end
  end

  assign ready_o = outstanding_q < COUNT_W'(QUEUE_DEPTH);

  // Write results and tails at seq mod 32
  result_entry_t result_write;
  tail_entry_t tail_write;
  index_t result_index;
  index_t tail_index;

  assign result_index = result_i.seq[INDEX_W-1:0];
  assign tail_index   = tail_i.seq[INDEX_W-1:0];

  always_comb begin
    result_write.epoch = result_i.epoch;
    result_write.parse_end = result_i.parse_end;
    result_write.transitions = result_i.transitions;
    result_write.fail = result_i.fail;
    result_write.reason = result_i.reason;
    result_write.phv = result_i.phv;
    tail_write.length = tail_i.length;
    tail_write.runt = tail_i.runt;
    tail_write.oversize = tail_i.oversize;
    tail_write.rx_error = tail_i.rx_error;
    tail_write.out_channel = tail_i.out_channel;
    tail_write.egress_port = tail_i.egress_port;
    tail_write.egress_queue = tail_i.egress_queue;
    tail_write.mirror_session = tail_i.mirror_session;
  end

  // Fetch the next entry once both halves are in and the head buffer has room
  logic [QUEUE_DEPTH-1:0] result_done_q;
  logic [QUEUE_DEPTH-1:0] tail_done_q;
  seq_t fetch_seq_q;
  index_t fetch_index;
  logic fetch;
  logic fetch_pending_q;
  seq_t fetch_pending_seq_q;
  logic head_valid_q;
  logic spare_valid_q;
  logic [1:0] occupancy;

  assign fetch_index = fetch_seq_q[INDEX_W-1:0];
  assign occupancy = 2'(head_valid_q) + 2'(spare_valid_q) + 2'(fetch_pending_q);
  assign fetch = result_done_q[fetch_index] && tail_done_q[fetch_index] &&
      ((occupancy - 2'(head_pop_i)) < 2'd2);

  result_entry_t result_read;
  tail_entry_t   tail_read;

  dtx_ram_1r1w #(
      .WIDTH($bits(result_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_result_ram (
      .clk_i  (clk_i),
      .write_i(result_i.valid),
      .waddr_i(result_index),
      .wdata_i(result_write),
      .read_i (fetch),
      .raddr_i(fetch_index),
      .rdata_o(result_read)
  );

  dtx_ram_1r1w #(
      .WIDTH($bits(tail_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_tail_ram (
      .clk_i  (clk_i),
      .write_i(tail_i.valid),
      .waddr_i(tail_index),
      .wdata_i(tail_write),
      .read_i (fetch),
      .raddr_i(fetch_index),
      .rdata_o(tail_read)
  );

  // Track arrivals
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_done_q <= '0;
      tail_done_q <= '0;
      fetch_seq_q <= '0;
      fetch_pending_q <= 1'b0;
      fetch_pending_seq_q <= '0;
    end else begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (result_i.valid && (result_index == index_t'(i))) begin
          result_done_q[i] <= 1'b1;
        end else if (fetch && (fetch_index == index_t'(i))) begin
          result_done_q[i] <= 1'b0;
        end
        if (tail_i.valid && (tail_index == index_t'(i))) begin
          tail_done_q[i] <= 1'b1;
        end else if (fetch && (fetch_index == index_t'(i))) begin
          tail_done_q[i] <= 1'b0;
        end
      end
      if (fetch) begin
        fetch_seq_q <= fetch_seq_q + 1'b1;
        fetch_pending_seq_q <= fetch_seq_q;
      end
      fetch_pending_q <= fetch;
    end
  end

  // Build the slot of a fetched entry
  logic failed;
  logic punt;
  reason_t reason;
  phv_t fetched_phv;
  meta_t fetched_meta;

  // A runt always fails as RUNT, whatever the parser reported
  assign failed = result_read.fail || tail_read.runt;
  assign reason = tail_read.runt ? RSN_RUNT : (result_read.fail ? result_read.reason : RSN_NONE);
  assign punt   = punt_mask_i[reason];

  always_comb begin
    fetched_phv = result_read.phv;
    if (failed) begin
      fetched_phv.valid = '0;
    end

    fetched_meta = '0;
    fetched_meta.egress_port = tail_read.egress_port;
    fetched_meta.egress_queue = tail_read.egress_queue;
    fetched_meta.mirror_session = tail_read.mirror_session;
    fetched_meta.reason = reason;
    fetched_meta.flags.src = SRC;
    fetched_meta.flags.epoch = result_read.epoch;
    fetched_meta.flags.drop = failed && !punt;
    fetched_meta.flags.punt = failed && punt;
    fetched_meta.flags.parse_fail = failed;
    fetched_meta.flags.rx_error = tail_read.rx_error;
    fetched_meta.flags.oversize = tail_read.oversize;
    fetched_meta.out_channel = (SRC == SRC_CPU) ? tail_read.out_channel : SRC[0];
    fetched_meta.transitions = result_read.transitions;
    fetched_meta.parse_end = failed ? '0 : 16'(result_read.parse_end);
    fetched_meta.pkt_len = 16'(tail_read.length);
    fetched_meta.seq = fetch_pending_seq_q;
  end

  // Keep the head and one spare in registers, so a head can leave every cycle
  phv_t  head_phv_q;
  meta_t head_meta_q;
  phv_t  spare_phv_q;
  meta_t spare_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
      head_phv_q    <= '0;
      head_meta_q   <= '0;
      spare_phv_q   <= '0;
      spare_meta_q  <= '0;
    end else begin
      if (head_pop_i || !head_valid_q) begin
        if (spare_valid_q) begin
          head_valid_q <= 1'b1;
          head_phv_q <= spare_phv_q;
          head_meta_q <= spare_meta_q;
          spare_valid_q <= fetch_pending_q;
          if (fetch_pending_q) begin
            spare_phv_q  <= fetched_phv;
            spare_meta_q <= fetched_meta;
          end
        end else begin
          head_valid_q <= fetch_pending_q;
          if (fetch_pending_q) begin
            head_phv_q  <= fetched_phv;
            head_meta_q <= fetched_meta;
          end
        end
      end else if (fetch_pending_q) begin
        spare_valid_q <= 1'b1;
        spare_phv_q   <= fetched_phv;
        spare_meta_q  <= fetched_meta;
      end
    end
  end

  assign head_valid_o = head_valid_q;

  always_comb begin
    head_o = '0;
    head_o.kind = SLOT_PACKET;
    head_o.phv = head_phv_q;
    head_o.meta = head_meta_q;
  end

  // Assertion state: the sequence numbers admitted and popped so far
  seq_t admit_seq_q;
  seq_t pop_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_seq_q <= '0;
      pop_seq_q   <= '0;
    end else begin
      admit_seq_q <= admit_seq_q + seq_t'(admit_i);
      pop_seq_q   <= pop_seq_q + seq_t'(head_pop_i);
    end
  end

  logic [SEQ_W-1:0] result_offset;
  logic [SEQ_W-1:0] tail_offset;
  logic [SEQ_W-1:0] admitted_window;

  assign result_offset = result_i.seq - pop_seq_q;
  assign tail_offset = tail_i.seq - pop_seq_q;
  assign admitted_window = admit_seq_q - pop_seq_q + seq_t'(admit_i);

  // Handshakes and queue
  `DTX_ASSERT(admit_when_ready_a, admit_i |-> ready_o)
  `DTX_ASSERT(pop_when_valid_a, head_pop_i |-> head_valid_o)
  `DTX_ASSERT_HOLD(head_hold_a, head_valid_o, head_pop_i)
  `DTX_ASSERT_STABLE(head_stable_a, head_valid_o, head_pop_i, head_o)
  `DTX_ASSERT(outstanding_bound_a, outstanding_q <= COUNT_W'(QUEUE_DEPTH))
  `DTX_ASSERT(head_buffer_bound_a,
              !(head_valid_q && spare_valid_q && fetch_pending_q && !head_pop_i))
  `DTX_ASSERT(spare_behind_head_a, spare_valid_q |-> head_valid_q)
  `DTX_ASSERT_KNOWN(head_valid_known_a, head_valid_o)
  `DTX_ASSERT_KNOWN(ready_known_a, ready_o)

  // Arrivals fall inside the admitted window, once each
  `DTX_ASSERT(result_in_window_a, result_i.valid |-> result_offset < admitted_window)
  `DTX_ASSERT(tail_in_window_a, tail_i.valid |-> tail_offset < admitted_window)
  `DTX_ASSERT(result_once_a, result_i.valid |-> !result_done_q[result_index])
  `DTX_ASSERT(tail_once_a, tail_i.valid |-> !tail_done_q[tail_index])

  // Packets leave in sequence order
  `DTX_ASSERT(head_in_order_a, head_valid_o |-> head_o.meta.seq == pop_seq_q)

endmodule
