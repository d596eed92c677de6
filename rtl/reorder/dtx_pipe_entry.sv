// Pipe entry arbiter

`include "dtx_assert.svh"

module dtx_pipe_entry
  import dtx_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic       [NUM_SOURCES-1:0] head_valid_i,
    input  slot_t      [NUM_SOURCES-1:0] head_i,
    output logic       [NUM_SOURCES-1:0] head_pop_o,
    input  logic                         token_valid_i,
    input  token_t                       token_i,
    output logic                         token_pop_o,
    input  logic       [ MAX_STAGES-1:0] maint_req_i,
    input  bank_regs_t [            1:0] bank_regs_i,
    output slot_t                        slot_o
);

  localparam int unsigned RESERVED_PERIOD = 16;
  localparam int unsigned PERIOD_W = $clog2(RESERVED_PERIOD);
  localparam int unsigned TIMESTAMP_W = 32;
  localparam int unsigned NUM_SIDE = 3;
  localparam int unsigned MAX_SIDE_WAIT = NUM_SIDE * RESERVED_PERIOD;
  localparam int unsigned WAIT_W = $clog2(MAX_SIDE_WAIT + 1);

  typedef enum logic [2:0] {
    PICK_EMPTY,
    PICK_CH0,
    PICK_CH1,
    PICK_CPU,
    PICK_TOKEN,
    PICK_MAINT
  } pick_e;

  typedef enum logic [1:0] {
    SIDE_CPU   = 2'd0,
    SIDE_TOKEN = 2'd1,
    SIDE_MAINT = 2'd2
  } side_e;

  // Count slots, every sixteenth is reserved
  logic [PERIOD_W-1:0] period_q;
  logic [TIMESTAMP_W-1:0] timestamp_q;
  logic reserved;

  assign reserved = (period_q == PERIOD_W'(RESERVED_PERIOD - 1));

  // Alternate between the channels
  logic  last_ch1_q;
  logic  ch0_ready;
  logic  ch1_ready;
  logic  cpu_ready;
  pick_e channel_pick;

  assign ch0_ready = head_valid_i[SRC_CH0];
  assign ch1_ready = head_valid_i[SRC_CH1];
  assign cpu_ready = head_valid_i[SRC_CPU];

  always_comb begin
    if (ch0_ready && ch1_ready) begin
      channel_pick = last_ch1_q ? PICK_CH0 : PICK_CH1;
    end else if (ch1_ready) begin
      channel_pick = PICK_CH1;
    end else if (ch0_ready) begin
      channel_pick = PICK_CH0;
    end else begin
      channel_pick = PICK_EMPTY;
    end
  end

  // Rotate the side classes, starting after the last one served
  logic  [NUM_SIDE-1:0] side_waiting;
  side_e                last_side_q;
  side_e                side_pick;
  logic                 side_slot;

  assign side_waiting[SIDE_CPU] = cpu_ready;
  assign side_waiting[SIDE_TOKEN] = token_valid_i;
  assign side_waiting[SIDE_MAINT] = |maint_req_i;
  assign side_slot = (|side_waiting) && (reserved || (channel_pick == PICK_EMPTY));

  always_comb begin
    int unsigned candidate;
    logic found;
    side_pick = last_side_q;
    found = 1'b0;
    for (int k = 1; k <= NUM_SIDE; k++) begin
      candidate = int'(last_side_q) + k;
      if (candidate >= NUM_SIDE) begin
        candidate = candidate - NUM_SIDE;
      end
      if (!found && side_waiting[candidate]) begin
        side_pick = side_e'(candidate);
        found = 1'b1;
      end
    end
  end

  // Choose the slot
  pick_e pick;

  always_comb begin
    if (side_slot) begin
      case (side_pick)
        SIDE_CPU: pick = PICK_CPU;
        SIDE_TOKEN: pick = PICK_TOKEN;
        default: pick = PICK_MAINT;
      endcase
    end else begin
      pick = channel_pick;
    end
  end

  assign head_pop_o[SRC_CH0] = (pick == PICK_CH0);
  assign head_pop_o[SRC_CH1] = (pick == PICK_CH1);
  assign head_pop_o[SRC_CPU] = (pick == PICK_CPU);
  assign token_pop_o = (pick == PICK_TOKEN);

  // Form the slot
  slot_t packet;
  slot_t slot_d;

  always_comb begin
    packet = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (head_pop_o[s]) begin
        packet = head_i[s];
      end
    end
    packet.meta.timestamp = timestamp_q;
    packet.meta.next_table = bank_regs_i[packet.meta.flags.epoch].first_table;

    slot_d = '0;
    slot_d.kind = SLOT_EMPTY;
    if (pick == PICK_TOKEN) begin
      slot_d.kind  = SLOT_TOKEN;
      slot_d.token = token_i;
    end else if (|head_pop_o) begin
      slot_d = packet;
      slot_d.kind = SLOT_PACKET;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q <= '0;
      timestamp_q <= '0;
      last_ch1_q <= 1'b1;
      last_side_q <= SIDE_MAINT;
      slot_o <= '0;
    end else begin
      period_q <= period_q + 1'b1;
      timestamp_q <= timestamp_q + 1'b1;
      if (pick == PICK_CH0) begin
        last_ch1_q <= 1'b0;
      end else if (pick == PICK_CH1) begin
        last_ch1_q <= 1'b1;
      end
      if (side_slot) begin
        last_side_q <= side_pick;
      end
      slot_o <= slot_d;
    end
  end

  // Assertion state: the next sequence number of each source
  seq_t [NUM_SOURCES-1:0] expect_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_seq_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (head_pop_o[s]) begin
          expect_seq_q[s] <= expect_seq_q[s] + 1'b1;
        end
      end
    end
  end

  // Assertion state: cycles each side class has waited without a slot
  logic [NUM_SIDE-1:0][WAIT_W-1:0] side_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_wait_q <= '0;
    end else begin
      for (int c = 0; c < NUM_SIDE; c++) begin
        if (!side_waiting[c] || (side_slot && (side_pick == side_e'(c)))) begin
          side_wait_q[c] <= '0;
        end else if (side_wait_q[c] != WAIT_W'(MAX_SIDE_WAIT)) begin
          side_wait_q[c] <= side_wait_q[c] + 1'b1;
        end
      end
    end
  end

  // Handshakes
  `DTX_ASSERT(token_pop_valid_a, token_pop_o |-> token_valid_i)
  `DTX_ASSERT(one_pick_a, $onehot0({head_pop_o, token_pop_o}))
  `DTX_ASSERT(side_pick_waiting_a, side_slot |-> side_waiting[side_pick])
  `DTX_ASSERT(maintenance_gets_empty_a, (pick == PICK_MAINT) |-> (slot_d.kind == SLOT_EMPTY))
  `DTX_ASSERT(
      side_only_spare_or_reserved_a,
      (head_pop_o[SRC_CPU] || token_pop_o || (pick == PICK_MAINT)) |-> reserved || (!ch0_ready && !ch1_ready))
  `DTX_ASSERT(reserved_to_waiting_side_a, (reserved && (|side_waiting)) |-> side_slot)
  `DTX_ASSERT(
      no_idle_with_channel_a,
      (!reserved && (ch0_ready || ch1_ready)) |-> head_pop_o[SRC_CH0] || head_pop_o[SRC_CH1])
  `DTX_ASSERT_KNOWN(slot_kind_known_a, slot_o.kind)
  `DTX_ASSERT_KNOWN(pop_known_a, {head_pop_o, token_pop_o})

  // A waiting side class is served within three reserved slots
  for (genvar c = 0; c < NUM_SIDE; c++) begin : g_side_checks
    `DTX_ASSERT(side_wait_bound_a, side_wait_q[c] < WAIT_W'(MAX_SIDE_WAIT))
  end

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source_checks
    `DTX_ASSERT(pop_valid_a, head_pop_o[s] |-> head_valid_i[s])
    `DTX_ASSERT(head_kind_a, head_valid_i[s] |-> head_i[s].kind == SLOT_PACKET)
    `DTX_ASSERT(head_source_a, head_valid_i[s] |-> head_i[s].meta.flags.src == 2'(s))

    // Packets of one source enter the pipe in sequence order
    `DTX_ASSERT(source_in_order_a, head_pop_o[s] |-> head_i[s].meta.seq == expect_seq_q[s])
  end

endmodule
