// Reorder queues, pipe entry and checksum pre-sum

module dtx_syn_entry
  import dtx_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic          [NUM_SOURCES-1:0] admit_i,
    input  pkt_tail_t     [NUM_SOURCES-1:0] tail_i,
    input  parse_result_t [NUM_SOURCES-1:0] result_i,
    input  logic          [NUM_REASONS-1:0] punt_mask_i,
    output logic          [NUM_SOURCES-1:0] ready_o,
    input  logic                            token_valid_i,
    input  token_t                          token_i,
    output logic                            token_pop_o,
    input  logic          [ MAX_STAGES-1:0] maint_req_i,
    input  bank_regs_t    [            1:0] bank_regs_i,
    input  cfg_write_t                      cfg_write_i,
    output slot_t                           slot_o
);

  logic [NUM_SOURCES-1:0] head_valid;
  slot_t [NUM_SOURCES-1:0] head;
  logic [NUM_SOURCES-1:0] head_pop;
  slot_t entry_slot;

  dtx_reorder u_reorder (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .admit_i     (admit_i),
      .tail_i      (tail_i),
      .result_i    (result_i),
      .punt_mask_i (punt_mask_i),
      .ready_o     (ready_o),
      .head_valid_o(head_valid),
      .head_o      (head),
      .head_pop_i  (head_pop)
  );

  dtx_pipe_entry u_pipe_entry (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .head_valid_i (head_valid),
      .head_i       (head),
      .head_pop_o   (head_pop),
      .token_valid_i(token_valid_i),
      .token_i      (token_i),
      .token_pop_o  (token_pop_o),
      .maint_req_i  (maint_req_i),
      .bank_regs_i  (bank_regs_i),
      .slot_o       (entry_slot)
  );

  dtx_csum_presum u_csum_presum (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_write_i(cfg_write_i),
      .slot_i     (entry_slot),
      .slot_o     (slot_o)
  );

endmodule
