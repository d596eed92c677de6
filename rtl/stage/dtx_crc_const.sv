// CRC fold constant engine

`include "dtx_assert.svh"

module dtx_crc_const
  import dtx_pkg::*;
#(
    parameter int unsigned WORDS = KEY_W / HASH_W,
    localparam int unsigned WORD_INDEX_W = $clog2(WORDS),
    localparam int unsigned STEP_W = $clog2(WORDS * HASH_W)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                write_i,
    input  logic                                write_bank_i,
    input  logic [             1:0][HASH_W-1:0] polynomial_i,
    output logic                                busy_o,
    output logic                                constant_write_o,
    output logic                                constant_bank_o,
    output logic [WORD_INDEX_W-1:0]             constant_index_o,
    output logic [      HASH_W-1:0]             constant_o,
    output logic                                mu_write_o,
    output logic [      HASH_W-1:0]             mu_o
);

  localparam int unsigned LAST_STEP = WORDS * HASH_W - 1;
  localparam int unsigned MU_FIRST_STEP = HASH_W;
  localparam int unsigned MU_LAST_STEP = 2 * HASH_W - 1;

  logic              running_q;
  logic              bank_q;
  logic [       1:0] pending_q;
  logic [HASH_W-1:0] polynomial_q;
  logic [HASH_W-1:0] remainder_q;
  logic [HASH_W-1:0] remainder_d;
  logic [HASH_W-2:0] mu_q;
  logic [HASH_W-1:0] mu_d;
  logic [STEP_W-1:0] step_q;
  logic              start;
  logic              start_bank;
  logic              abort;
  logic              last_step;

  // Multiply the remainder by x modulo P, one power per cycle
  assign remainder_d = {remainder_q[HASH_W-2:0], 1'b0} ^
      (remainder_q[HASH_W-1] ? polynomial_q : '0);

  // Collect the Barrett quotient bits while x^32 to x^63 are reduced
  assign mu_d = {mu_q[HASH_W-2:0], remainder_q[HASH_W-1]};

  assign last_step = (step_q == STEP_W'(LAST_STEP));

  // Restart when the bank being computed is written again
  assign abort = running_q && write_i && (write_bank_i == bank_q);

  // Serve pending banks, bank 0 first. A start waits for a cycle without a write, because the
  // polynomial written in this cycle is not yet in the bank.
  assign start_bank = !pending_q[0];
  assign start = !running_q && (|pending_q) && !write_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q    <= 1'b0;
      bank_q       <= 1'b0;
      pending_q    <= '0;
      polynomial_q <= '0;
      remainder_q  <= '0;
      mu_q         <= '0;
      step_q       <= '0;
    end else begin
      if (start) begin
        running_q    <= 1'b1;
        bank_q       <= start_bank;
        polynomial_q <= polynomial_i[start_bank];
        remainder_q  <= HASH_W'(1);
        mu_q         <= '0;
        step_q       <= '0;
      end else if (abort) begin
        running_q <= 1'b0;
      end else if (running_q) begin
        remainder_q <= remainder_d;
        step_q      <= step_q + 1'b1;
        if (step_q >= STEP_W'(MU_FIRST_STEP) && step_q <= STEP_W'(MU_LAST_STEP)) begin
          mu_q <= mu_d[HASH_W-2:0];
        end
        if (last_step) begin
          running_q <= 1'b0;
        end
      end

      // Track banks that still need constants
      for (int b = 0; b < 2; b++) begin
        if (write_i && write_bank_i == b[0]) begin
          pending_q[b] <= 1'b1;
        end else if (start && start_bank == b[0]) begin
          pending_q[b] <= 1'b0;
        end
      end
    end
  end

  assign busy_o = running_q || (|pending_q);

  // Store x^(32k+32) mod P each time a word boundary is passed
  assign constant_write_o = running_q && !abort && (step_q[4:0] == 5'd31);
  assign constant_bank_o = bank_q;
  assign constant_index_o = WORD_INDEX_W'(step_q >> 5);
  assign constant_o = remainder_d;

  assign mu_write_o = running_q && !abort && (step_q == STEP_W'(MU_LAST_STEP));
  assign mu_o = mu_d;

  `DTX_ASSERT(const_word_size_a, HASH_W == 32)
  `DTX_ASSERT_KNOWN(const_busy_known_a, busy_o)

endmodule
