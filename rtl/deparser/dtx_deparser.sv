// Deparser

`include "dtx_assert.svh"

module dtx_deparser
  import dtx_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  cfg_write_t           cfg_write_i,
    input  bank_regs_t     [1:0] bank_regs_i,
    input  slot_t                slot_i,
    output deparsed_t            deparsed_o,
    output pipe_exit_t           exit_o,
    output credit_return_t       credit_return_o,
    output response_t            response_o
);

  localparam int unsigned DEPARSER_LATENCY = 7;
  localparam int unsigned LANES = 4;
  localparam int unsigned WIDTH_W = 3;
  localparam int unsigned OFFSET_W = 9;
  localparam int unsigned NEED_W = 17;
  localparam int unsigned ROW_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned EMIT_SLICES = 2;
  // Sums are ready at position 2, offsets and checksum results at 3, the grid at 4
  localparam int unsigned SUM_STAGE = 2;
  localparam int unsigned DECIDE_STAGE = 3;

  emit_ref_t [1:0][EMIT_SLOTS-1:0] emit_q;
  emit_ref_t [1:0][EMIT_SLOTS-1:0] emit_d;
  emit_slice_t emit_write_data;
  logic emit_write;
  csum_cfg_t [1:0][NUM_CSUM_UNITS-1:0] csum_cfg;

  logic entry_packet;
  logic entry_parsed;
  epoch_t entry_epoch;
  logic [2**CONTAINER_W-1:0] entry_valid;
  logic [EMIT_SLOTS-1:0][WIDTH_W-1:0] entry_width;
  logic [NEED_W-1:0] entry_need;
  logic [NEED_W-1:0] entry_rows;
  logic [HDR_ROWS_W-1:0] entry_reserved;
  response_t entry_response;

  logic packet_q[1:DEPARSER_LATENCY];
  meta_t meta_q[1:DEPARSER_LATENCY];
  logic [HDR_ROWS_W-1:0] reserved_q[1:DEPARSER_LATENCY];
  phv_t phv_q[1:DECIDE_STAGE];
  response_t response_q[1:DEPARSER_LATENCY];
  logic [HDR_OFFSET_W:0] length_q[DECIDE_STAGE+1:DEPARSER_LATENCY];
  logic [HDR_ROWS_W-1:0] credit_q[DECIDE_STAGE+1:DEPARSER_LATENCY];
  logic [EMIT_SLOTS-1:0][WIDTH_W-1:0] width_q;

  logic [NUM_CSUM_UNITS-1:0][15:0] sum_new;
  logic [NUM_CSUM_UNITS-1:0] patch;
  container_t [NUM_CSUM_UNITS-1:0] patch_field;
  logic [NUM_CSUM_UNITS-1:0][15:0] patch_value;

  logic [EMIT_SLOTS-1:0][WIDTH_W-1:0] decide_width;
  logic [EMIT_SLOTS-1:0][OFFSET_W-1:0] decide_offset;
  logic [OFFSET_W-1:0] decide_total;
  container_t [EMIT_SLOTS-1:0] decide_container;
  logic decide_parsed;
  logic [HDR_ROWS_W-1:0] decide_used;
  logic decide_overflow;
  logic decide_emit;
  meta_t decide_meta;

  logic [EMIT_SLOTS-1:0][LANES-1:0] grid_lane_valid;
  logic [EMIT_SLOTS-1:0][8*LANES-1:0] grid_data;
  logic [EMIT_SLOTS-1:0][OFFSET_W-1:0] grid_shift;
  logic [HDR_MAX_BYTES-1:0][7:0] header_bytes;

  // Store emit program slices, slots past EMIT_SLOTS are dropped
  assign emit_write = cfg_write_i.valid && (cfg_write_i.target == CFG_EMIT) &&
      (cfg_write_i.index < CFG_INDEX_W'(EMIT_SLICES));
  assign emit_write_data = emit_slice_t'(cfg_write_i.data[$bits(emit_slice_t)-1:0]);

  always_comb begin
    emit_d = emit_q;
    for (int j = 0; j < EMIT_SLOTS; j++) begin
      if (emit_write && (cfg_write_i.index == CFG_INDEX_W'(j / EMIT_SLICE_SLOTS))) begin
        emit_d[cfg_write_i.bank][j] = emit_write_data[j%EMIT_SLICE_SLOTS];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_q <= '0;
    end else begin
      emit_q <= emit_d;
    end
  end

  dtx_csum_cfg u_csum_cfg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_write_i(cfg_write_i),
      .cfg_o      (csum_cfg)
  );

  // Find the listed valid containers and their widths
  assign entry_packet = (slot_i.kind == SLOT_PACKET);
  assign entry_parsed = entry_packet && !slot_i.meta.flags.parse_fail;
  assign entry_epoch  = slot_i.meta.flags.epoch;
  assign entry_valid  = {{(2 ** CONTAINER_W - NUM_CONTAINERS) {1'b0}}, slot_i.phv.valid};

  always_comb begin
    for (int i = 0; i < EMIT_SLOTS; i++) begin
      entry_width[i] = '0;
      if (entry_parsed && emit_q[entry_epoch][i].valid &&
          entry_valid[emit_q[entry_epoch][i].container]) begin
        entry_width[i] = container_bytes(emit_q[entry_epoch][i].container);
      end
    end
  end

  // Reserve rows for the parsed header plus the growth of the epoch
  assign entry_need = NEED_W'(slot_i.meta.parse_end) + NEED_W'(bank_regs_i[entry_epoch].hdr_growth);
  assign entry_rows = (entry_need + NEED_W'(BEAT_BYTES - 1)) >> ROW_SHIFT;

  always_comb begin
    entry_reserved = '0;
    if (entry_parsed) begin
      entry_reserved = (entry_rows > NEED_W'(HDR_ROWS)) ? HDR_ROWS_W'(HDR_ROWS) :
          HDR_ROWS_W'(entry_rows);
    end
  end

  // Answer read tokens
  always_comb begin
    entry_response = '0;
    entry_response.valid = (slot_i.kind == SLOT_TOKEN) && token_is_read(slot_i.token.op);
    entry_response.stage = slot_i.token.stage;
    entry_response.tag = slot_i.token.tag;
    entry_response.status = STATUS_OK;
    entry_response.data = slot_i.token.data;
  end

  // Sum the outgoing PHV for each checksum unit
  for (genvar u = 0; u < NUM_CSUM_UNITS; u++) begin : g_sum
    dtx_csum_sum u_sum (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .phv_i    (slot_i.phv),
        .covered_i(csum_cfg[entry_epoch][u].covered),
        .odd_i    (csum_cfg[entry_epoch][u].odd),
        .sum_o    (sum_new[u])
    );
  end

  dtx_emit_prefix #(
      .NUM_ITEMS(EMIT_SLOTS),
      .WIDTH_W  (WIDTH_W),
      .SUM_W    (OFFSET_W)
  ) u_prefix (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .width_i (width_q),
      .width_o (decide_width),
      .offset_o(decide_offset),
      .total_o (decide_total)
  );

  // Update the checksum fields from the pre-sums
  for (genvar u = 0; u < NUM_CSUM_UNITS; u++) begin : g_update
    dtx_csum_update u_update (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .enable_i (packet_q[SUM_STAGE] && !meta_q[SUM_STAGE].flags.parse_fail),
        .mode_i   (csum_cfg[meta_q[SUM_STAGE].flags.epoch][u].mode),
        .field_i  (csum_cfg[meta_q[SUM_STAGE].flags.epoch][u].field),
        .phv_i    (phv_q[SUM_STAGE]),
        .sum_old_i(meta_q[SUM_STAGE].csum_presum[u]),
        .sum_new_i(sum_new[u]),
        .apply_o  (patch[u]),
        .field_o  (patch_field[u]),
        .value_o  (patch_value[u])
    );
  end

  // Decide emission, overflow and the credit to return
  assign decide_parsed = packet_q[DECIDE_STAGE] && !meta_q[DECIDE_STAGE].flags.parse_fail;
  assign decide_used = HDR_ROWS_W'((decide_total + OFFSET_W'(BEAT_BYTES - 1)) >> ROW_SHIFT);
  assign decide_overflow = decide_parsed && ((decide_total > OFFSET_W'(HDR_MAX_BYTES)) ||
                                             (decide_used > reserved_q[DECIDE_STAGE]));
  assign decide_emit = decide_parsed && !decide_overflow;

  always_comb begin
    decide_meta = meta_q[DECIDE_STAGE];
    if (decide_overflow) begin
      decide_meta.flags.drop = 1'b1;
      decide_meta.flags.punt = 1'b0;
      decide_meta.reason = RSN_EMIT_OVERFLOW;
      decide_meta.parse_end = '0;
    end
  end

  always_comb begin
    for (int i = 0; i < EMIT_SLOTS; i++) begin
      decide_container[i] = emit_q[meta_q[DECIDE_STAGE].flags.epoch][i].container;
    end
  end

  dtx_emit_gather #(
      .LANES   (LANES),
      .WIDTH_W (WIDTH_W),
      .OFFSET_W(OFFSET_W)
  ) u_gather (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (decide_emit),
      .phv_data_i   (phv_q[DECIDE_STAGE].data),
      .patch_i      (patch),
      .patch_field_i(patch_field),
      .patch_value_i(patch_value),
      .container_i  (decide_container),
      .width_i      (decide_width),
      .offset_i     (decide_offset),
      .lane_valid_o (grid_lane_valid),
      .data_o       (grid_data),
      .shift_o      (grid_shift)
  );

  dtx_emit_compact #(
      .NUM_SLOTS(EMIT_SLOTS),
      .LANES    (LANES),
      .SHIFT_W  (OFFSET_W),
      .OUT_BYTES(HDR_MAX_BYTES)
  ) u_compact (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lane_valid_i(grid_lane_valid),
      .data_i      (grid_data),
      .shift_i     (grid_shift),
      .bytes_o     (header_bytes)
  );

  // Carry the slot beside the datapath
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 1; s <= DEPARSER_LATENCY; s++) begin
        packet_q[s]   <= 1'b0;
        response_q[s] <= '0;
      end
    end else begin
      packet_q[1]   <= entry_packet;
      response_q[1] <= entry_response;
      for (int s = 2; s <= DEPARSER_LATENCY; s++) begin
        packet_q[s]   <= packet_q[s-1];
        response_q[s] <= response_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    meta_q[1] <= slot_i.meta;
    reserved_q[1] <= entry_reserved;
    phv_q[1] <= slot_i.phv;
    width_q <= entry_width;
    for (int s = 2; s <= DEPARSER_LATENCY; s++) begin
      meta_q[s] <= (s == DECIDE_STAGE + 1) ? decide_meta : meta_q[s-1];
      reserved_q[s] <= reserved_q[s-1];
    end
    for (int s = 2; s <= DECIDE_STAGE; s++) begin
      phv_q[s] <= phv_q[s-1];
    end
    length_q[DECIDE_STAGE+1] <= decide_emit ? (HDR_OFFSET_W + 1)'(decide_total) : '0;
    credit_q[DECIDE_STAGE+1] <= reserved_q[DECIDE_STAGE] - (decide_emit ? decide_used : '0);
    for (int s = DECIDE_STAGE + 2; s <= DEPARSER_LATENCY; s++) begin
      length_q[s] <= length_q[s-1];
      credit_q[s] <= credit_q[s-1];
    end
  end

  // Drive the outputs
  always_comb begin
    deparsed_o.valid = packet_q[DEPARSER_LATENCY];
    deparsed_o.meta = meta_q[DEPARSER_LATENCY];
    deparsed_o.length = length_q[DEPARSER_LATENCY];
    deparsed_o.reserved_rows = reserved_q[DEPARSER_LATENCY];
    deparsed_o.bytes = header_bytes;
    exit_o.valid = packet_q[DEPARSER_LATENCY];
    exit_o.meta = meta_q[DEPARSER_LATENCY];
    credit_return_o.valid = packet_q[DEPARSER_LATENCY];
    credit_return_o.src = src_e'(meta_q[DEPARSER_LATENCY].flags.src);
    credit_return_o.rows = credit_q[DEPARSER_LATENCY];
  end

  assign response_o = response_q[DEPARSER_LATENCY];

  // Fields of the slot and the configuration that the deparser does not read
  logic unused_inputs;
  assign unused_inputs = ^{
    cfg_write_i.stage,
    bank_regs_i[0].parse_start,
    bank_regs_i[0].first_table,
    bank_regs_i[1].parse_start,
    bank_regs_i[1].first_table
  };

  `DTX_ASSERT_KNOWN(DeparsedValidKnown, deparsed_o.valid)
  `DTX_ASSERT_KNOWN(ResponseValidKnown, response_o.valid)
  `DTX_ASSERT(DeparsedLengthLimit,
              deparsed_o.valid |-> (deparsed_o.length <= (HDR_OFFSET_W + 1)'(HDR_MAX_BYTES)))
  `DTX_ASSERT(DeparsedReserveLimit,
              deparsed_o.valid |-> (deparsed_o.reserved_rows <= HDR_ROWS_W'(HDR_ROWS)))
  `DTX_ASSERT(
      DeparsedFitsReserve,
      deparsed_o.valid |-> (((deparsed_o.length + (HDR_OFFSET_W + 1)'(BEAT_BYTES - 1)) >> ROW_SHIFT) <= (HDR_OFFSET_W + 1)'(deparsed_o.reserved_rows)))
  `DTX_ASSERT(CreditWithinReserve,
              credit_return_o.valid |-> (credit_return_o.rows <= deparsed_o.reserved_rows))
  `DTX_ASSERT(FailedEmitsNothing,
              (deparsed_o.valid && deparsed_o.meta.flags.parse_fail) |-> (deparsed_o.length == '0))
  `DTX_ASSERT(ExitWithHeader, exit_o.valid == deparsed_o.valid)

endmodule
