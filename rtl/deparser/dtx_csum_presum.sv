// Checksum pre-sum at pipe entry

`include "dtx_assert.svh"

module dtx_csum_presum
  import dtx_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  cfg_write_t cfg_write_i,
    input  slot_t      slot_i,
    output slot_t      slot_o
);

  localparam int unsigned CSUM_PRESUM_LATENCY = 2;

  csum_cfg_t [1:0][NUM_CSUM_UNITS-1:0] cfg;
  logic [NUM_CSUM_UNITS-1:0][15:0] sum;
  slot_kind_e kind_q[CSUM_PRESUM_LATENCY];
  slot_t slot_q[CSUM_PRESUM_LATENCY];

  dtx_csum_cfg u_cfg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_write_i(cfg_write_i),
      .cfg_o      (cfg)
  );

  // Sum each unit from the bank of the packet
  for (genvar u = 0; u < NUM_CSUM_UNITS; u++) begin : g_unit
    dtx_csum_sum u_sum (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .phv_i    (slot_i.phv),
        .covered_i(cfg[slot_i.meta.flags.epoch][u].covered),
        .odd_i    (cfg[slot_i.meta.flags.epoch][u].odd),
        .sum_o    (sum[u])
    );
  end

  // Delay the slot beside the sums
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < CSUM_PRESUM_LATENCY; s++) begin
        kind_q[s] <= SLOT_EMPTY;
      end
    end else begin
      kind_q[0] <= slot_i.kind;
      for (int s = 1; s < CSUM_PRESUM_LATENCY; s++) begin
        kind_q[s] <= kind_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    slot_q[0] <= slot_i;
    for (int s = 1; s < CSUM_PRESUM_LATENCY; s++) begin
      slot_q[s] <= slot_q[s-1];
    end
  end

  // Fill the pre-sums of packet slots
  always_comb begin
    slot_o = slot_q[CSUM_PRESUM_LATENCY-1];
    slot_o.kind = kind_q[CSUM_PRESUM_LATENCY-1];
    if (slot_o.kind == SLOT_PACKET) begin
      slot_o.meta.csum_presum = sum;
    end
  end

  `DTX_ASSERT_KNOWN(PresumKindKnown, slot_o.kind)
  `DTX_ASSERT(PresumFixedLatency,
              (slot_i.kind == SLOT_PACKET) |-> ##CSUM_PRESUM_LATENCY(slot_o.kind == SLOT_PACKET))
  `DTX_ASSERT(PresumKeepsOrder,
              (slot_i.kind != SLOT_PACKET) |-> ##CSUM_PRESUM_LATENCY(slot_o.kind != SLOT_PACKET))

endmodule
