// Action engine

`include "dtx_assert.svh"

module dtx_action_engine
  import dtx_pkg::*;
  import dtx_stateful_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  stage_t                                      stage_i,
    input  cfg_write_t                                  cfg_write_i,
    input  slot_t                                       slot_i,
    input  logic                                        apply_i,
    input  action_id_t                                  action_id_i,
    input  action_data_t                                action_data_i,
    input  logic         [  NUM_HASHES-1:0][HASH_W-1:0] hash_i,
    input  logic         [            31:0]             stateful_i,
    input  logic                                        read_valid_i,
    input  logic         [TOKEN_DATA_W-1:0]             read_data_i,
    output sf_op_e                                      stateful_op_o,
    output logic         [ SF_RESULT_W-1:0]             stateful_operand_o,
    output slot_t                                       slot_o
);

  localparam int unsigned ALU_SLICE_W = $bits(alu_slice_t);
  localparam int unsigned META_SLICE_W = $bits(meta_instr_t);
  localparam int unsigned SLICE_SEL_W = $clog2(ACTION_SLICES);
  localparam int unsigned DATA_BYTES = ACTION_DATA_W / 8;

  typedef struct packed {
    meta_instr_t                        meta;
    alu_slice_t [ACTION_META_SLICE-1:0] alu;
  } instr_t;

  typedef logic [NUM_HASHES-1:0][HASH_W-1:0] hashes_t;

  // Instruction memory ports
  logic write_hit;
  action_id_t write_action;
  logic [SLICE_SEL_W-1:0] write_slice;
  logic [1:0] ram_write;
  logic [1:0] meta_read;
  logic [1:0] alu_read;
  logic [ACTION_SLICES-1:0] written_q[2][NUM_ACTIONS];
  logic [1:0][ACTION_SLICES-1:0][ALU_SLICE_W-1:0] ram_rdata;

  // Metadata slice out, ALU slices read, position 7
  slot_kind_e read_kind_q;
  slot_t read_slot_q;
  logic read_apply_q;
  action_id_t read_action_q;
  action_data_t read_data_q;
  hashes_t read_hash_q;
  logic read_meta_written_q;
  meta_instr_t read_meta;
  logic [META_BYTES-1:0][7:0] read_meta_bytes;
  logic [SF_RESULT_W-1:0] stateful_operand;

  // ALU slices out, stateful compute, position 8
  slot_kind_e wait_kind_q;
  slot_t wait_slot_q;
  logic wait_apply_q;
  action_data_t wait_data_q;
  hashes_t wait_hash_q;
  meta_instr_t wait_meta_q;
  logic [ACTION_META_SLICE-1:0] wait_written_q;
  sf_op_e stateful_op_q;
  logic [SF_RESULT_W-1:0] stateful_operand_q;
  instr_t instr_d;

  // ALUs, position 9
  slot_kind_e alu_kind_q;
  slot_t alu_slot_q;
  logic alu_apply_q;
  action_data_t alu_data_q;
  hashes_t alu_hash_q;
  instr_t alu_instr_q;
  phv_t alu_phv;
  meta_t alu_meta;
  logic [META_BYTES-1:0][7:0] alu_meta_bytes;

  // Next table, position 10
  slot_kind_e next_kind_q;
  slot_t next_slot_q;
  logic next_apply_q;
  next_pred_t next_pred_q;
  slot_t out_slot_d;
  slot_t out_slot_q;
  slot_kind_e out_kind_q;

  // Decode configuration writes
  assign write_hit = cfg_write_i.valid && (cfg_write_i.target == CFG_ACTION) &&
      (cfg_write_i.stage == stage_i) &&
      (cfg_write_i.index < CFG_INDEX_W'(NUM_ACTIONS * ACTION_SLICES));
  assign write_action = cfg_write_i.index[SLICE_SEL_W+:ACTION_ID_W];
  assign write_slice = cfg_write_i.index[SLICE_SEL_W-1:0];

  // Read the metadata slice at position 6 and the ALU slices at position 7, because only the
  // stateful operation has to be registered ahead of the compute at position 8.
  // Give a configuration write the RAM port over a packet read. Writes only reach the shadow
  // bank, which holds no packets, so the two never meet when the configuration unit works.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign ram_write[bank] = write_hit && (cfg_write_i.bank == 1'(bank));
    assign meta_read[bank] = apply_i && (slot_i.meta.flags.epoch == 1'(bank));
    assign alu_read[bank]  = read_apply_q && (read_slot_q.meta.flags.epoch == 1'(bank));

    for (genvar slice = 0; slice < ACTION_SLICES; slice++) begin : g_slice
      localparam bit META = (slice == ACTION_META_SLICE);
      localparam int unsigned WIDTH = META ? META_SLICE_W : ALU_SLICE_W;

      logic write;
      logic read;
      action_id_t read_action;
      logic [WIDTH-1:0] rdata;

      assign write = ram_write[bank] && (write_slice == SLICE_SEL_W'(slice));
      assign read = META ? meta_read[bank] : alu_read[bank];
      assign read_action = META ? action_id_i : read_action_q;

      dtx_ram_1p #(
          .WIDTH(WIDTH),
          .DEPTH(NUM_ACTIONS)
      ) u_imem (
          .clk_i  (clk_i),
          .req_i  (write || read),
          .write_i(write),
          .addr_i (write ? write_action : read_action),
          .wdata_i(cfg_write_i.data[WIDTH-1:0]),
          .rdata_o(rdata)
      );

      assign ram_rdata[bank][slice] = ALU_SLICE_W'(rdata);

      // Track written slices so that an unwritten slice reads as no operation
      for (genvar action = 0; action < NUM_ACTIONS; action++) begin : g_action
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            written_q[bank][action][slice] <= 1'b0;
          end else if (write && (write_action == ACTION_ID_W'(action))) begin
            written_q[bank][action][slice] <= 1'b1;
          end
        end
      end
    end
  end

  // Carry the slot through the metadata slice read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_kind_q  <= SLOT_EMPTY;
      read_apply_q <= 1'b0;
    end else begin
      read_kind_q  <= slot_i.kind;
      read_apply_q <= apply_i;
    end
  end

  always_ff @(posedge clk_i) begin
    read_slot_q <= slot_i;
    read_action_q <= action_id_i;
    read_data_q <= action_data_i;
    read_hash_q <= hash_i;
    read_meta_written_q <= written_q[slot_i.meta.flags.epoch][action_id_i][ACTION_META_SLICE];
  end

  // Take the metadata instruction of the packet's bank
  always_comb begin
    read_meta = '0;
    if (read_apply_q && read_meta_written_q) begin
      read_meta = ram_rdata[read_slot_q.meta.flags.epoch][ACTION_META_SLICE][META_SLICE_W-1:0];
    end
  end

  // Pick the stateful operand from the entering PHV and metadata
  assign read_meta_bytes = meta_bytes(read_slot_q.meta);

  always_comb begin
    logic [6:0] select;
    select = read_meta.stateful.select;
    stateful_operand = '0;
    unique case (read_meta.stateful.src)
      OPD_IMM: stateful_operand = SF_RESULT_W'(select);
      OPD_DATA: stateful_operand = SF_RESULT_W'(read_data_q);
      OPD_CONTAINER: stateful_operand = SF_RESULT_W'(container_value(read_slot_q.phv.data, select));
      OPD_HASH: stateful_operand = SF_RESULT_W'(read_hash_q[select[1:0]]);
      OPD_META: begin
        for (int b = 0; b < SF_RESULT_W / 8; b++) begin
          if (int'(select[4:0]) + b < META_BYTES) begin
            stateful_operand[SF_RESULT_W-1-8*b-:8] = read_meta_bytes[int'(select[4:0])+b];
          end
        end
      end
      default: ;
    endcase
  end

  // Register the stateful operation for the compute at position 8
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_kind_q   <= SLOT_EMPTY;
      wait_apply_q  <= 1'b0;
      stateful_op_q <= SF_NOP;
    end else begin
      wait_kind_q   <= read_kind_q;
      wait_apply_q  <= read_apply_q;
      stateful_op_q <= read_meta.stateful.op;
    end
  end

  always_ff @(posedge clk_i) begin
    wait_slot_q <= read_slot_q;
    wait_data_q <= read_data_q;
    wait_hash_q <= read_hash_q;
    wait_meta_q <= read_meta;
    wait_written_q <= written_q[read_slot_q.meta.flags.epoch][read_action_q][ACTION_META_SLICE-1:0];
    stateful_operand_q <= stateful_operand;
  end

  assign stateful_op_o      = stateful_op_q;
  assign stateful_operand_o = stateful_operand_q;

  // Assemble the ALU instructions of the packet's bank
  always_comb begin
    logic [ACTION_SLICES-1:0][ALU_SLICE_W-1:0] slices;
    slices = ram_rdata[wait_slot_q.meta.flags.epoch];
    instr_d = '0;
    instr_d.meta = wait_meta_q;
    if (wait_apply_q) begin
      for (int s = 0; s < ACTION_META_SLICE; s++) begin
        if (wait_written_q[s]) begin
          instr_d.alu[s] = slices[s];
        end
      end
    end
  end

  // Register the instruction for the ALUs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alu_kind_q  <= SLOT_EMPTY;
      alu_apply_q <= 1'b0;
    end else begin
      alu_kind_q  <= wait_kind_q;
      alu_apply_q <= wait_apply_q;
    end
  end

  always_ff @(posedge clk_i) begin
    alu_slot_q  <= wait_slot_q;
    alu_data_q  <= wait_data_q;
    alu_hash_q  <= wait_hash_q;
    alu_instr_q <= instr_d;
  end

  assign alu_meta_bytes = meta_bytes(alu_slot_q.meta);

  // Run one ALU per container
  for (genvar i = 0; i < NUM_C8; i++) begin : g_c8
    dtx_action_alu #(
        .WIDTH(8),
        .COUNT(NUM_C8)
    ) u_alu (
        .instr_i      (alu_instr_q.alu[i/ALUS_PER_SLICE][i%ALUS_PER_SLICE]),
        .value_i      (alu_slot_q.phv.data.c8[i]),
        .valid_i      (alu_slot_q.phv.valid[i]),
        .class_i      (alu_slot_q.phv.data.c8),
        .action_data_i(alu_data_q),
        .hash_i       (alu_hash_q),
        .meta_i       (alu_meta_bytes),
        .stateful_i   (stateful_i[7:0]),
        .value_o      (alu_phv.data.c8[i]),
        .valid_o      (alu_phv.valid[i])
    );
  end

  for (genvar i = 0; i < NUM_C16; i++) begin : g_c16
    localparam int unsigned INDEX = C16_BASE + i;

    dtx_action_alu #(
        .WIDTH(16),
        .COUNT(NUM_C16)
    ) u_alu (
        .instr_i      (alu_instr_q.alu[INDEX/ALUS_PER_SLICE][INDEX%ALUS_PER_SLICE]),
        .value_i      (alu_slot_q.phv.data.c16[i]),
        .valid_i      (alu_slot_q.phv.valid[INDEX]),
        .class_i      (alu_slot_q.phv.data.c16),
        .action_data_i(alu_data_q),
        .hash_i       (alu_hash_q),
        .meta_i       (alu_meta_bytes),
        .stateful_i   (stateful_i[15:0]),
        .value_o      (alu_phv.data.c16[i]),
        .valid_o      (alu_phv.valid[INDEX])
    );
  end

  for (genvar i = 0; i < NUM_C32; i++) begin : g_c32
    localparam int unsigned INDEX = C32_BASE + i;

    dtx_action_alu #(
        .WIDTH(32),
        .COUNT(NUM_C32)
    ) u_alu (
        .instr_i      (alu_instr_q.alu[INDEX/ALUS_PER_SLICE][INDEX%ALUS_PER_SLICE]),
        .value_i      (alu_slot_q.phv.data.c32[i]),
        .valid_i      (alu_slot_q.phv.valid[INDEX]),
        .class_i      (alu_slot_q.phv.data.c32),
        .action_data_i(alu_data_q),
        .hash_i       (alu_hash_q),
        .meta_i       (alu_meta_bytes),
        .stateful_i   (stateful_i[31:0]),
        .value_o      (alu_phv.data.c32[i]),
        .valid_o      (alu_phv.valid[INDEX])
    );
  end

  // Apply metadata operations and the disposition
  always_comb begin
    alu_meta = alu_slot_q.meta;
    alu_meta.egress_port =
        meta_byte(alu_instr_q.meta.egress_port, alu_data_q, alu_slot_q.meta.egress_port);
    alu_meta.egress_queue =
        meta_byte(alu_instr_q.meta.egress_queue, alu_data_q, alu_slot_q.meta.egress_queue);
    alu_meta.mirror_session =
        meta_byte(alu_instr_q.meta.mirror_session, alu_data_q, alu_slot_q.meta.mirror_session);
    alu_meta.trunc_len =
        meta_word(alu_instr_q.meta.trunc_len, alu_data_q, alu_slot_q.meta.trunc_len);
    alu_meta.scratch[15:0] =
        meta_word(alu_instr_q.meta.scratch, alu_data_q, alu_slot_q.meta.scratch[15:0]);
    unique case (alu_instr_q.meta.disposition)
      DISP_DROP: begin
        alu_meta.flags.drop = 1'b1;
        alu_meta.reason = alu_instr_q.meta.reason;
      end
      DISP_PUNT: begin
        alu_meta.flags.punt = 1'b1;
        alu_meta.reason = alu_instr_q.meta.reason;
      end
      default: ;
    endcase
  end

  // Register the ALU results, with stateful read data for a token
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_kind_q  <= SLOT_EMPTY;
      next_apply_q <= 1'b0;
    end else begin
      next_kind_q  <= alu_kind_q;
      next_apply_q <= alu_apply_q;
    end
  end

  always_ff @(posedge clk_i) begin
    next_slot_q <= alu_slot_q;
    if (alu_apply_q) begin
      next_slot_q.phv  <= alu_phv;
      next_slot_q.meta <= alu_meta;
    end
    if (read_valid_i) begin
      next_slot_q.token.data <= read_data_i;
    end
    next_pred_q <= alu_instr_q.meta.next;
  end

  // Choose the next table from the updated PHV
  always_comb begin
    out_slot_d = next_slot_q;
    if (next_apply_q) begin
      out_slot_d.meta.next_table = next_table(next_pred_q, next_slot_q.phv);
    end
  end

  // Register the output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_kind_q <= SLOT_EMPTY;
    end else begin
      out_kind_q <= next_kind_q;
    end
  end

  always_ff @(posedge clk_i) begin
    out_slot_q <= out_slot_d;
  end

  always_comb begin
    slot_o = out_slot_q;
    slot_o.kind = out_kind_q;
  end

  // Return an 8-bit metadata field after its operation
  function automatic logic [7:0] meta_byte(meta_op_t op, action_data_t data, logic [7:0] current);
    logic [7:0] value;
    value = current;
    if (op.enable) begin
      value = op.from_data ? data[ACTION_DATA_W-1-8*int'(op.data_byte)-:8] : op.imm[7:0];
    end
    return value;
  endfunction

  // Return a 16-bit metadata field after its operation
  function automatic logic [15:0] meta_word(meta_op_t op, action_data_t data, logic [15:0] current);
    logic [15:0] value;
    int unsigned first;
    first = int'(op.data_byte);
    value = current;
    if (op.enable && !op.from_data) begin
      value = op.imm;
    end else if (op.enable) begin
      value[15:8] = data[ACTION_DATA_W-1-8*first-:8];
      value[7:0]  = (first + 1 < DATA_BYTES) ? data[ACTION_DATA_W-1-8*(first+1)-:8] : 8'h00;
    end
    return value;
  endfunction

  // Return a container zero-extended to 32 bits
  function automatic logic [31:0] container_value(phv_data_t data, container_t index);
    logic [31:0] value;
    value = '0;
    if (index < container_t'(C16_BASE)) begin
      value = 32'(data.c8[index]);
    end else if (index < container_t'(C32_BASE)) begin
      value = 32'(data.c16[index-container_t'(C16_BASE)]);
    end else if (index < container_t'(NUM_CONTAINERS)) begin
      value = data.c32[index-container_t'(C32_BASE)];
    end
    return value;
  endfunction

  // Evaluate the next-table predicate
  function automatic table_id_t next_table(next_pred_t pred, phv_t phv);
    logic [31:0] value;
    logic        result;
    value  = container_value(phv.data, pred.container);
    result = 1'b0;
    unique case (pred.kind)
      PRED_ALWAYS: result = 1'b1;
      PRED_CONTAINER_BIT: result = value[pred.bit_index];
      PRED_VALID_BIT: begin
        if (pred.container < container_t'(NUM_CONTAINERS)) begin
          result = phv.valid[pred.container];
        end
      end
      PRED_COMPARE: begin
        unique case (pred.compare)
          CMP_EQ:  result = (value == pred.imm);
          CMP_NE:  result = (value != pred.imm);
          CMP_LT:  result = (value < pred.imm);
          CMP_GE:  result = (value >= pred.imm);
          CMP_GT:  result = (value > pred.imm);
          CMP_LE:  result = (value <= pred.imm);
          default: result = 1'b0;
        endcase
      end
      default: result = 1'b0;
    endcase
    return result ? pred.next_true : pred.next_false;
  endfunction

  `DTX_ASSERT(ImemWriteNoPacket, (ram_write & (meta_read | alu_read)) == '0)
  `DTX_ASSERT_KNOWN(EngineApplyKnown, apply_i)
  `DTX_ASSERT_KNOWN(EngineKindKnown, slot_o.kind)
  `DTX_ASSERT(ReadDataInToken, read_valid_i |-> (alu_kind_q == SLOT_TOKEN))

endmodule
