// Dentex-PP pipeline core

`include "dtx_assert.svh"

module dtx_core
  import dtx_pkg::*;
#(
    parameter build_e BUILD = BUILD_INGRESS,
    parameter int unsigned NUM_STAGES = INGRESS_STAGES,
    parameter stage_features_t [NUM_STAGES-1:0] FEATURES = INGRESS_FEATURES
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Channel and CPU inputs, the CPU port last
    input  logic     [NUM_SOURCES-1:0][AXIS_DATA_W-1:0] s_tdata_i,
    input  logic     [NUM_SOURCES-1:0][ BEAT_BYTES-1:0] s_tkeep_i,
    input  logic     [NUM_SOURCES-1:0]                  s_tlast_i,
    input  fe_user_t [NUM_SOURCES-1:0]                  s_tuser_i,
    input  logic     [NUM_SOURCES-1:0]                  s_tvalid_i,
    output logic     [NUM_SOURCES-1:0]                  s_tready_o,
    // Channel outputs
    output logic     [NUM_CHANNELS-1:0][AXIS_DATA_W-1:0] m_tdata_o,
    output logic     [NUM_CHANNELS-1:0][ BEAT_BYTES-1:0] m_tkeep_o,
    output logic     [NUM_CHANNELS-1:0]                  m_tlast_o,
    output tm_user_t [NUM_CHANNELS-1:0]                  m_tuser_o,
    output logic     [NUM_CHANNELS-1:0]                  m_tvalid_o,
    input  logic     [NUM_CHANNELS-1:0]                  m_tready_i,
    // CPU punt
    output logic       [AXIS_DATA_W-1:0] m_punt_tdata_o,
    output logic       [ BEAT_BYTES-1:0] m_punt_tkeep_o,
    output logic                         m_punt_tlast_o,
    output punt_user_t                   m_punt_tuser_o,
    output logic                         m_punt_tvalid_o,
    input  logic                         m_punt_tready_i,
    // AXI4-Lite
    input  logic [15:0] s_axil_awaddr_i,
    input  logic        s_axil_awvalid_i,
    output logic        s_axil_awready_o,
    input  logic [31:0] s_axil_wdata_i,
    input  logic [ 3:0] s_axil_wstrb_i,
    input  logic        s_axil_wvalid_i,
    output logic        s_axil_wready_o,
    output logic [ 1:0] s_axil_bresp_o,
    output logic        s_axil_bvalid_o,
    input  logic        s_axil_bready_i,
    input  logic [15:0] s_axil_araddr_i,
    input  logic        s_axil_arvalid_i,
    output logic        s_axil_arready_o,
    output logic [31:0] s_axil_rdata_o,
    output logic [ 1:0] s_axil_rresp_o,
    output logic        s_axil_rvalid_o,
    input  logic        s_axil_rready_i
);

  logic rst_n;

  // Configuration outputs
  cfg_write_t cfg_write;
  bank_regs_t [1:0] bank_regs;
  epoch_t active_epoch;
  logic admit_enable;
  pkt_len_t [NUM_SOURCES-1:0] frame_limit;
  logic [NUM_REASONS-1:0] punt_mask;
  logic token_valid;
  token_t token;
  logic token_pop;

  // Front end and parser
  logic [NUM_SOURCES-1:0] context_ready;
  context_t [NUM_SOURCES-1:0] context_id;
  context_take_t [NUM_SOURCES-1:0] context_take;
  hdr_beat_t [NUM_SOURCES-1:0] hdr_beat;
  logic [NUM_SOURCES-1:0] admit;
  epoch_t [NUM_SOURCES-1:0] admit_epoch;
  pkt_tail_t [NUM_SOURCES-1:0] tail;
  parse_result_t [NUM_SOURCES-1:0] parse_result;

  // Reorder and pipe entry
  logic [NUM_SOURCES-1:0] reorder_ready;
  logic [NUM_SOURCES-1:0] head_valid;
  slot_t [NUM_SOURCES-1:0] head;
  logic [NUM_SOURCES-1:0] head_pop;
  slot_t entry_slot;

  // Stages
  slot_t [NUM_STAGES:0] stage_slot;
  logic [NUM_STAGES-1:0] hash_busy;
  logic [NUM_STAGES-1:0][1:0] exact_live;
  logic [NUM_STAGES-1:0] exact_busy;
  logic [MAX_STAGES-1:0] maint_req;
  logic [NUM_STAGES-1:0] command_done;
  response_t [NUM_STAGES-1:0] stage_response;
  logic [NUM_STAGES-1:0] stage_response_ready;
  logic [NUM_STAGES-1:0] stage_init_done;

  // Deparser and output
  deparsed_t deparsed;
  pipe_exit_t pipe_exit;
  credit_return_t credit_return;
  response_t pipe_response;
  logic [NUM_SOURCES-1:0] credit_ready;
  logic [NUM_SOURCES-1:0] buf_read;
  buffer_row_t [NUM_SOURCES-1:0] buf_read_row;
  logic [NUM_SOURCES-1:0][AXIS_DATA_W-1:0] buf_read_data;
  logic [NUM_SOURCES-1:0] buf_free;
  logic [NUM_SOURCES-1:0][BUFFER_ROW_W:0] buf_rows_used;

  logic parser_init_done;
  logic init_done;

  // Synchronize reset release
  dtx_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  assign init_done = parser_init_done && (&stage_init_done);

  // Configuration port
  dtx_config #(
      .BUILD     (BUILD),
      .NUM_STAGES(NUM_STAGES)
  ) u_config (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .s_axil_awaddr_i     (s_axil_awaddr_i),
      .s_axil_awvalid_i    (s_axil_awvalid_i),
      .s_axil_awready_o    (s_axil_awready_o),
      .s_axil_wdata_i      (s_axil_wdata_i),
      .s_axil_wstrb_i      (s_axil_wstrb_i),
      .s_axil_wvalid_i     (s_axil_wvalid_i),
      .s_axil_wready_o     (s_axil_wready_o),
      .s_axil_bresp_o      (s_axil_bresp_o),
      .s_axil_bvalid_o     (s_axil_bvalid_o),
      .s_axil_bready_i     (s_axil_bready_i),
      .s_axil_araddr_i     (s_axil_araddr_i),
      .s_axil_arvalid_i    (s_axil_arvalid_i),
      .s_axil_arready_o    (s_axil_arready_o),
      .s_axil_rdata_o      (s_axil_rdata_o),
      .s_axil_rresp_o      (s_axil_rresp_o),
      .s_axil_rvalid_o     (s_axil_rvalid_o),
      .s_axil_rready_i     (s_axil_rready_i),
      .cfg_write_o         (cfg_write),
      .bank_regs_o         (bank_regs),
      .active_epoch_o      (active_epoch),
      .admit_enable_o      (admit_enable),
      .frame_limit_o       (frame_limit),
      .punt_mask_o         (punt_mask),
      .admit_i             (admit),
      .admit_epoch_i       (admit_epoch),
      .exit_i              (pipe_exit),
      .hash_busy_i         (hash_busy),
      .exact_live_i        (exact_live),
      .exact_busy_i        (exact_busy),
      .init_done_i         (init_done),
      .token_valid_o       (token_valid),
      .token_o             (token),
      .token_pop_i         (token_pop),
      .command_done_i      (command_done),
      .response_i          (stage_response),
      .response_ready_o    (stage_response_ready),
      .pipe_response_i     (pipe_response)
  );

  // Front ends, one per source
  for (genvar src = 0; src < NUM_SOURCES; src++) begin : g_front_end
    dtx_front_end #(
        .SRC        (src_e'(src)),
        .BUFFER_ROWS((src == SRC_CPU) ? CPU_BUFFER_ROWS : CH_BUFFER_ROWS)
    ) u_front_end (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .s_tdata_i      (s_tdata_i[src]),
        .s_tkeep_i      (s_tkeep_i[src]),
        .s_tlast_i      (s_tlast_i[src]),
        .s_tuser_i      (s_tuser_i[src]),
        .s_tvalid_i     (s_tvalid_i[src]),
        .s_tready_o     (s_tready_o[src]),
        .enable_i       (admit_enable),
        .epoch_i        (active_epoch),
        .frame_limit_i  (frame_limit[src]),
        .context_ready_i(context_ready[src]),
        .context_id_i   (context_id[src]),
        .context_take_o (context_take[src]),
        .reorder_ready_i(reorder_ready[src]),
        .credit_ready_i (credit_ready[src]),
        .admit_o        (admit[src]),
        .admit_epoch_o  (admit_epoch[src]),
        .hdr_beat_o     (hdr_beat[src]),
        .tail_o         (tail[src]),
        .buf_read_i     (buf_read[src]),
        .buf_read_row_i (buf_read_row[src]),
        .buf_read_data_o(buf_read_data[src]),
        .buf_free_i     (buf_free[src]),
        .buf_rows_used_o(buf_rows_used[src])
    );
  end

  // Parser engines
  dtx_parser u_parser (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .context_ready_o(context_ready),
      .context_id_o   (context_id),
      .context_take_i (context_take),
      .hdr_beat_i     (hdr_beat),
      .cfg_write_i    (cfg_write),
      .parse_start_i  ({bank_regs[1].parse_start, bank_regs[0].parse_start}),
      .result_o       (parse_result),
      .init_done_o    (parser_init_done)
  );

  // Arrival order per source
  dtx_reorder u_reorder (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .admit_i     (admit),
      .tail_i      (tail),
      .result_i    (parse_result),
      .punt_mask_i (punt_mask),
      .ready_o     (reorder_ready),
      .head_valid_o(head_valid),
      .head_o      (head),
      .head_pop_i  (head_pop)
  );

  // One slot per cycle into the pipe
  dtx_pipe_entry u_pipe_entry (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .head_valid_i(head_valid),
      .head_i      (head),
      .head_pop_o  (head_pop),
      .token_valid_i(token_valid),
      .token_i     (token),
      .token_pop_o (token_pop),
      .maint_req_i (maint_req),
      .bank_regs_i (bank_regs),
      .slot_o      (entry_slot)
  );

  // Checksum sums before any edit
  dtx_csum_presum u_csum_presum (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .cfg_write_i(cfg_write),
      .slot_i     (entry_slot),
      .slot_o     (stage_slot[0])
  );

  // Match-action stages
  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_stage
    dtx_stage #(
        .FEATURES(FEATURES[stage])
    ) u_stage (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .stage_i         (stage_t'(stage)),
        .slot_i          (stage_slot[stage]),
        .slot_o          (stage_slot[stage+1]),
        .cfg_write_i     (cfg_write),
        .hash_busy_o     (hash_busy[stage]),
        .exact_live_o    (exact_live[stage]),
        .exact_busy_o    (exact_busy[stage]),
        .maint_req_o     (maint_req[stage]),
        .command_done_o  (command_done[stage]),
        .response_o      (stage_response[stage]),
        .response_ready_i(stage_response_ready[stage]),
        .init_done_o     (stage_init_done[stage])
    );
  end

  if (NUM_STAGES < MAX_STAGES) begin : g_no_maint
    assign maint_req[MAX_STAGES-1:NUM_STAGES] = '0;
  end

  // Header rebuild
  dtx_deparser u_deparser (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .slot_i         (stage_slot[NUM_STAGES]),
      .cfg_write_i    (cfg_write),
      .bank_regs_i    (bank_regs),
      .deparsed_o     (deparsed),
      .exit_o         (pipe_exit),
      .credit_return_o(credit_return),
      .response_o     (pipe_response)
  );

  // Rejoin and output streams
  dtx_output #(
      .BUILD(BUILD)
  ) u_output (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .admit_i        (admit),
      .result_i       (parse_result),
      .bank_regs_i    (bank_regs),
      .deparsed_i     (deparsed),
      .credit_return_i(credit_return),
      .credit_ready_o (credit_ready),
      .buf_read_o     (buf_read),
      .buf_read_row_o (buf_read_row),
      .buf_read_data_i(buf_read_data),
      .buf_free_o     (buf_free),
      .buf_rows_used_i(buf_rows_used),
      .m_tdata_o      (m_tdata_o),
      .m_tkeep_o      (m_tkeep_o),
      .m_tlast_o      (m_tlast_o),
      .m_tuser_o      (m_tuser_o),
      .m_tvalid_o     (m_tvalid_o),
      .m_tready_i     (m_tready_i),
      .m_punt_tdata_o (m_punt_tdata_o),
      .m_punt_tkeep_o (m_punt_tkeep_o),
      .m_punt_tlast_o (m_punt_tlast_o),
      .m_punt_tuser_o (m_punt_tuser_o),
      .m_punt_tvalid_o(m_punt_tvalid_o),
      .m_punt_tready_i(m_punt_tready_i)
  );

  // Check that every admitted packet takes the active epoch
  for (genvar src = 0; src < NUM_SOURCES; src++) begin : g_admit_check
    `DTX_ASSERT(admit_epoch_active_a, admit[src] |-> (admit_epoch[src] == active_epoch), clk_i,
                rst_n)
  end

endmodule
