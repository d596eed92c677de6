// CRC fold and Barrett reduction

`include "dtx_assert.svh"

module dtx_crc_fold
  import dtx_pkg::*;
#(
    parameter int unsigned WORDS = KEY_W / HASH_W,
    localparam int unsigned PRODUCT_W = 2 * HASH_W - 1
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        valid_i,
    input  epoch_t                                      epoch_i,
    input  logic   [ WORDS-1:0][HASH_W-1:0]             data_i,
    input  logic   [       1:0][ WORDS-1:0][HASH_W-1:0] constant_i,
    input  logic   [       1:0][HASH_W-1:0]             polynomial_i,
    input  logic   [       1:0][HASH_W-1:0]             mu_i,
    output logic   [HASH_W-1:0]                         crc_o
);

  // Multiply without carries
  function automatic logic [PRODUCT_W-1:0] clmul(logic [HASH_W-1:0] a, logic [HASH_W-1:0] b);
    logic [PRODUCT_W-1:0] product;
    product = '0;
    for (int i = 0; i < HASH_W; i++) begin
      if (b[i]) begin
        product = product ^ (PRODUCT_W'(a) << i);
      end
    end
    return product;
  endfunction

  logic   [PRODUCT_W-1:0] folded;
  logic   [PRODUCT_W-1:0] folded_q;
  epoch_t                 epoch_q;
  logic                   valid_q;
  logic   [   HASH_W-1:0] high;
  logic   [   HASH_W-1:0] quotient;
  // Only one half of each Barrett product is used, and synthesis drops the other half
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [PRODUCT_W-1:0] quotient_product;
  logic   [PRODUCT_W-1:0] remainder_product;
  /* verilator lint_on UNUSEDSIGNAL */

  // Fold the words with x^(32k+32) mod P
  always_comb begin
    folded = '0;
    for (int k = 0; k < WORDS; k++) begin
      folded = folded ^ clmul(data_i[k], constant_i[epoch_i][k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      epoch_q  <= 1'b0;
      folded_q <= '0;
    end else begin
      valid_q <= valid_i;
      if (valid_i) begin
        epoch_q  <= epoch_i;
        folded_q <= folded;
      end
    end
  end

  // Reduce the 63-bit fold with mu = x^64 / P, whose x^32 term is implicit
  assign high = HASH_W'(folded_q[PRODUCT_W-1:HASH_W]);
  assign quotient_product = clmul(high, mu_i[epoch_q]);
  assign quotient = HASH_W'(quotient_product[PRODUCT_W-1:HASH_W]) ^ high;
  assign remainder_product = clmul(quotient, polynomial_i[epoch_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_o <= '0;
    end else if (valid_q) begin
      crc_o <= folded_q[HASH_W-1:0] ^ remainder_product[HASH_W-1:0];
    end
  end

  `DTX_ASSERT_KNOWN(fold_valid_known_a, valid_i)

endmodule
