// Behavioural stand-in for the stage hash units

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

  typedef logic [NUM_HASHES-1:0][HASH_W-1:0] hashes_t;

  hash_cfg_t cfg_q[2][NUM_HASHES];
  hashes_t pipe_q[2];
  hashes_t engine_q[2];

  // Compute the CRC of the masked key, most significant bit first
  function automatic hashes_t crc_all(key_t key, epoch_t epoch);
    hashes_t result;
    for (int h = 0; h < NUM_HASHES; h++) begin
      logic [HASH_W-1:0] crc;
      key_t masked;
      masked = key;
      for (int b = 0; b < KEY_BYTES; b++) begin
        if (!cfg_q[epoch][h].byte_mask[b]) masked[KEY_W-1-8*b-:8] = 8'h00;
      end
      crc = '0;
      for (int i = KEY_W - 1; i >= 0; i--) begin
        logic feedback;
        feedback = crc[HASH_W-1] ^ masked[i];
        crc = crc << 1;
        if (feedback) crc = crc ^ cfg_q[epoch][h].polynomial;
      end
      result[h] = crc;
    end
    return result;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < 2; b++) for (int h = 0; h < NUM_HASHES; h++) cfg_q[b][h] <= '0;
    end else if (cfg_write_i.valid && cfg_write_i.target == CFG_HASH &&
                 cfg_write_i.stage == stage_i && cfg_write_i.index < NUM_HASHES) begin
      cfg_q[cfg_write_i.bank][cfg_write_i.index[1:0]] <= cfg_write_i.data[$bits(hash_cfg_t)-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_q[0]   <= crc_all(pipe_key_i, pipe_epoch_i);
    pipe_q[1]   <= pipe_q[0];
    engine_q[0] <= crc_all(engine_key_i, engine_epoch_i);
    engine_q[1] <= engine_q[0];
  end

  assign pipe_hash_o = pipe_q[1];
  assign engine_hash_o = engine_q[1];
  assign busy_o = 1'b0;
  assign init_done_o = 1'b1;

  always_comb begin
    banks_differ_o = 1'b0;
    for (int h = 0; h < NUM_HASHES; h++) begin
      if (cfg_q[0][h] != cfg_q[1][h]) banks_differ_o = 1'b1;
    end
  end

  logic unused;
  assign unused = ^{pipe_valid_i, engine_valid_i};

endmodule
