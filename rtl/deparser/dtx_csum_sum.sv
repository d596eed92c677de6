// Checksum sum of covered containers

`include "dtx_assert.svh"

module dtx_csum_sum
  import dtx_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  phv_t                      phv_i,
    input  logic [NUM_CONTAINERS-1:0] covered_i,
    input  logic [NUM_CONTAINERS-1:0] odd_i,
    output logic [              15:0] sum_o
);

  localparam int unsigned NUM_TERMS = NUM_C8 + NUM_C16 + 2 * NUM_C32;
  localparam int unsigned GROUP_TERMS = 12;
  localparam int unsigned NUM_GROUPS = NUM_TERMS / GROUP_TERMS;
  localparam int unsigned PARTIAL_W = 16 + $clog2(GROUP_TERMS);
  localparam int unsigned CARRY_W = PARTIAL_W - 16;
  localparam int unsigned TOTAL_W = 16 + $clog2(2 * NUM_GROUPS);

  logic [NUM_TERMS-1:0][15:0] term;
  logic [NUM_GROUPS-1:0][PARTIAL_W-1:0] partial_d;
  logic [NUM_GROUPS-1:0][PARTIAL_W-1:0] partial_q;
  logic [TOTAL_W-1:0] total;
  logic [16:0] fold_plain;
  logic [15:0] fold_carry;
  logic [15:0] sum_q;

  // Swap bytes of a word that starts on an odd header byte
  function automatic logic [15:0] align_word(logic [15:0] word, logic odd);
    return odd ? {word[7:0], word[15:8]} : word;
  endfunction

  // Form one word per covered valid container or container half
  always_comb begin
    for (int i = 0; i < NUM_C8; i++) begin
      term[i] = '0;
      if (covered_i[i] && phv_i.valid[i]) begin
        term[i] = align_word({phv_i.data.c8[i], 8'h00}, odd_i[i]);
      end
    end
    for (int i = 0; i < NUM_C16; i++) begin
      term[NUM_C8+i] = '0;
      if (covered_i[C16_BASE+i] && phv_i.valid[C16_BASE+i]) begin
        term[NUM_C8+i] = align_word(phv_i.data.c16[i], odd_i[C16_BASE+i]);
      end
    end
    for (int i = 0; i < NUM_C32; i++) begin
      term[NUM_C8+NUM_C16+2*i]   = '0;
      term[NUM_C8+NUM_C16+2*i+1] = '0;
      if (covered_i[C32_BASE+i] && phv_i.valid[C32_BASE+i]) begin
        term[NUM_C8+NUM_C16+2*i]   = align_word(phv_i.data.c32[i][31:16], odd_i[C32_BASE+i]);
        term[NUM_C8+NUM_C16+2*i+1] = align_word(phv_i.data.c32[i][15:0], odd_i[C32_BASE+i]);
      end
    end
  end

  // Add the words in groups
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      partial_d[g] = '0;
      for (int k = 0; k < GROUP_TERMS; k++) begin
        partial_d[g] = partial_d[g] + PARTIAL_W'(term[g*GROUP_TERMS+k]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    partial_q <= partial_d;
  end

  // Add the group sums with their carries moved to bit 0, since 2^16 = 1 modulo 0xFFFF
  always_comb begin
    total = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      total = total + TOTAL_W'(partial_q[g][15:0]) + TOTAL_W'(partial_q[g][PARTIAL_W-1:16]);
    end
  end

  // Fold with an end-around carry, choosing between both carry-ins
  assign fold_plain = 17'(total[15:0]) + 17'(total[TOTAL_W-1:16]);
  assign fold_carry = total[15:0] + 16'(total[TOTAL_W-1:16]) + 16'd1;

  always_ff @(posedge clk_i) begin
    sum_q <= fold_plain[16] ? fold_carry : fold_plain[15:0];
  end

  assign sum_o = sum_q;

  `DTX_ASSERT(CsumGroupsExact, NUM_GROUPS * GROUP_TERMS == NUM_TERMS)
  `DTX_ASSERT(CsumCarryWidth, CARRY_W > 0)

endmodule
