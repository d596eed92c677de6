// Stage hash units

`include "dtx_assert.svh"

module dtx_stage_hash
  import dtx_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  stage_t                                  stage_i,
    input  cfg_write_t                              cfg_write_i,
    input  logic                                    pipe_valid_i,
    input  key_t                                    pipe_key_i,
    input  epoch_t                                  pipe_epoch_i,
    output logic       [NUM_HASHES-1:0][HASH_W-1:0] pipe_hash_o,
    input  logic                                    engine_valid_i,
    input  key_t                                    engine_key_i,
    input  epoch_t                                  engine_epoch_i,
    output logic       [NUM_HASHES-1:0][HASH_W-1:0] engine_hash_o,
    output logic                                    busy_o,
    output logic                                    banks_differ_o,
    output logic                                    init_done_o
);

  localparam int unsigned WORDS = KEY_W / HASH_W;
  localparam int unsigned WORD_INDEX_W = $clog2(WORDS);
  // The engine port carries only the exact key, in key bytes 0 to 15
  localparam int unsigned ENGINE_WORDS = EXACT_KEY_W / HASH_W;
  localparam int unsigned ENGINE_FIRST_WORD = WORDS - ENGINE_WORDS;

  typedef logic [WORDS-1:0][HASH_W-1:0] constants_t;

  hash_cfg_t                  write_cfg;
  logic                       write_hit;
  logic      [NUM_HASHES-1:0] engine_busy;
  logic      [NUM_HASHES-1:0] hash_differ;

  assign write_cfg = hash_cfg_t'(cfg_write_i.data[$bits(hash_cfg_t)-1:0]);
  assign write_hit = cfg_write_i.valid && (cfg_write_i.target == CFG_HASH) &&
      (cfg_write_i.stage == stage_i) && (cfg_write_i.index < CFG_INDEX_W'(NUM_HASHES));

  for (genvar h = 0; h < NUM_HASHES; h++) begin : g_hash
    hash_cfg_t                                                   cfg_q           [2];
    constants_t                                                  constant_q      [2];
    logic       [      HASH_W-1:0]                               mu_q            [2];
    logic                                                        write;
    logic                                                        constant_write;
    logic                                                        constant_bank;
    logic       [WORD_INDEX_W-1:0]                               constant_index;
    logic       [      HASH_W-1:0]                               constant;
    logic                                                        mu_write;
    logic       [      HASH_W-1:0]                               mu;
    logic       [             1:0][      HASH_W-1:0]             unit_polynomial;
    logic       [             1:0][      HASH_W-1:0]             unit_mu;
    logic       [             1:0][       WORDS-1:0][HASH_W-1:0] unit_constant;
    logic       [             1:0][ENGINE_WORDS-1:0][HASH_W-1:0] engine_constant;
    logic       [       WORDS-1:0][      HASH_W-1:0]             pipe_words;
    logic       [ENGINE_WORDS-1:0][      HASH_W-1:0]             engine_words;
    key_t                                                        pipe_masked;
    logic       [ EXACT_KEY_W-1:0]                               engine_masked;

    assign write = write_hit && (cfg_write_i.index[1:0] == h[1:0]);

    // Compute fold constants for a written polynomial
    dtx_crc_const #(
        .WORDS(WORDS)
    ) u_const (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .write_i         (write),
        .write_bank_i    (cfg_write_i.bank),
        .polynomial_i    (unit_polynomial),
        .busy_o          (engine_busy[h]),
        .constant_write_o(constant_write),
        .constant_bank_o (constant_bank),
        .constant_index_o(constant_index),
        .constant_o      (constant),
        .mu_write_o      (mu_write),
        .mu_o            (mu)
    );

    // Hold both banks
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int b = 0; b < 2; b++) begin
          cfg_q[b]      <= '0;
          constant_q[b] <= '0;
          mu_q[b]       <= '0;
        end
      end else begin
        if (write) begin
          cfg_q[cfg_write_i.bank] <= write_cfg;
        end
        if (constant_write) begin
          constant_q[constant_bank][constant_index] <= constant;
        end
        if (mu_write) begin
          mu_q[constant_bank] <= mu;
        end
      end
    end

    // Mask key bytes, key byte 0 being the most significant
    always_comb begin
      pipe_masked   = '0;
      engine_masked = '0;
      for (int i = 0; i < KEY_BYTES; i++) begin
        if (cfg_q[pipe_epoch_i].byte_mask[i]) begin
          pipe_masked[KEY_W-1-8*i-:8] = pipe_key_i[KEY_W-1-8*i-:8];
        end
      end
      for (int i = 0; i < EXACT_KEY_W / 8; i++) begin
        if (cfg_q[engine_epoch_i].byte_mask[i]) begin
          engine_masked[EXACT_KEY_W-1-8*i-:8] = engine_key_i[KEY_W-1-8*i-:8];
        end
      end
    end

    assign pipe_words = pipe_masked;
    assign engine_words = engine_masked;
    assign hash_differ[h] = (cfg_q[0] != cfg_q[1]);

    for (genvar b = 0; b < 2; b++) begin : g_unit_bank
      assign unit_polynomial[b] = cfg_q[b].polynomial;
      assign unit_mu[b] = mu_q[b];
      assign unit_constant[b] = constant_q[b];
      assign engine_constant[b] = constant_q[b][WORDS-1:ENGINE_FIRST_WORD];
    end

    // Hash the pipe key
    dtx_crc_fold #(
        .WORDS(WORDS)
    ) u_pipe_fold (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .valid_i     (pipe_valid_i),
        .epoch_i     (pipe_epoch_i),
        .data_i      (pipe_words),
        .constant_i  (unit_constant),
        .polynomial_i(unit_polynomial),
        .mu_i        (unit_mu),
        .crc_o       (pipe_hash_o[h])
    );

    // Hash the insertion engine key
    dtx_crc_fold #(
        .WORDS(ENGINE_WORDS)
    ) u_engine_fold (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .valid_i     (engine_valid_i),
        .epoch_i     (engine_epoch_i),
        .data_i      (engine_words),
        .constant_i  (engine_constant),
        .polynomial_i(unit_polynomial),
        .mu_i        (unit_mu),
        .crc_o       (engine_hash_o[h])
    );
  end

  // A bank whose constants are still being computed counts as different
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_o         <= 1'b0;
      banks_differ_o <= 1'b0;
      init_done_o    <= 1'b0;
    end else begin
      busy_o         <= (|engine_busy) || write_hit;
      banks_differ_o <= (|hash_differ) || (|engine_busy) || write_hit;
      init_done_o    <= 1'b1;
    end
  end

  `DTX_ASSERT(hash_engine_key_zero_a,
              engine_valid_i |-> (engine_key_i[KEY_W-EXACT_KEY_W-1:0] == '0))
  `DTX_ASSERT_KNOWN(hash_pipe_valid_known_a, pipe_valid_i)
  `DTX_ASSERT_KNOWN(hash_engine_valid_known_a, engine_valid_i)

endmodule
