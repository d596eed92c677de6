// Context allocator

`include "dtx_assert.svh"

module dtx_parse_alloc
  import dtx_pkg::*;
#(
    parameter  int unsigned ENGINES  = NUM_ENGINES,
    localparam int unsigned CONTEXTS = ENGINES * CONTEXTS_PER_ENGINE
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic          [   CONTEXTS-1:0] free_i,
    input  context_take_t [NUM_SOURCES-1:0] take_i,
    output logic          [NUM_SOURCES-1:0] ready_o,
    output context_t      [NUM_SOURCES-1:0] context_id_o
);

  localparam int unsigned LOAD_W = $clog2(CONTEXTS_PER_ENGINE + NUM_SOURCES + 1);
  localparam int unsigned ENGINE_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;
  localparam int unsigned LOCAL_W = $clog2(CONTEXTS_PER_ENGINE);

  logic     [   CONTEXTS-1:0] taken;
  logic     [   CONTEXTS-1:0] available;
  logic     [NUM_SOURCES-1:0] ready_d;
  context_t [NUM_SOURCES-1:0] context_id_d;
  logic     [NUM_SOURCES-1:0] ready_q;
  context_t [NUM_SOURCES-1:0] context_id_q;

  // Drop the contexts taken in this cycle
  always_comb begin
    taken = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (take_i[s].valid) begin
        taken[take_i[s].context_id] = 1'b1;
      end
    end
  end

  assign available = free_i & ~taken;

  // Give each source a free context in the least loaded engine, one source after another
  always_comb begin
    logic [CONTEXTS-1:0]             remaining;
    logic [ ENGINES-1:0][LOAD_W-1:0] load;
    logic [ ENGINES-1:0]             has_free;
    logic                            found;
    logic [ENGINE_W-1:0]             best;
    logic [ LOCAL_W-1:0]             slot;

    remaining    = available;
    ready_d      = '0;
    context_id_d = '0;
    for (int e = 0; e < ENGINES; e++) begin
      load[e] = LOAD_W'(CONTEXTS_PER_ENGINE) -
          LOAD_W'($countones(available[e*CONTEXTS_PER_ENGINE+:CONTEXTS_PER_ENGINE]));
    end

    for (int s = 0; s < NUM_SOURCES; s++) begin
      found = 1'b0;
      best  = '0;
      for (int e = 0; e < ENGINES; e++) begin
        has_free[e] = |remaining[e*CONTEXTS_PER_ENGINE+:CONTEXTS_PER_ENGINE];
        if (has_free[e] && (!found || (load[e] < load[best]))) begin
          found = 1'b1;
          best  = ENGINE_W'(e);
        end
      end

      slot = '0;
      for (int c = CONTEXTS_PER_ENGINE - 1; c >= 0; c--) begin
        if (remaining[int'(best)*CONTEXTS_PER_ENGINE+c]) begin
          slot = LOCAL_W'(c);
        end
      end

      if (found) begin
        ready_d[s] = 1'b1;
        context_id_d[s] = context_t'(int'(best) * CONTEXTS_PER_ENGINE + int'(slot));
        remaining[int'(best)*CONTEXTS_PER_ENGINE+int'(slot)] = 1'b0;
        load[best] = load[best] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= '0;
      context_id_q <= '0;
    end else begin
      ready_q      <= ready_d;
      context_id_q <= context_id_d;
    end
  end

  assign ready_o      = ready_q;
  assign context_id_o = context_id_q;

  // Check offers and takes
  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_check
    `DTX_ASSERT(alloc_take_offered_a,
                take_i[s].valid |-> (ready_q[s] && (take_i[s].context_id == context_id_q[s])))
    `DTX_ASSERT(alloc_offer_free_a, ready_q[s] |-> free_i[context_id_q[s]])
    `DTX_ASSERT(alloc_offer_range_a, ready_q[s] |-> (context_id_q[s] < context_t'(CONTEXTS)))
  end

  `DTX_ASSERT(
      alloc_offers_distinct_a,
      (!(ready_q[0] && ready_q[1] && (context_id_q[0] == context_id_q[1]))) && (!(ready_q[0] && ready_q[2] && (context_id_q[0] == context_id_q[2]))) && (!(ready_q[1] && ready_q[2] && (context_id_q[1] == context_id_q[2]))))

endmodule
