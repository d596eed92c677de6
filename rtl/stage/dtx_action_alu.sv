// Container ALU

`include "dtx_assert.svh"

module dtx_action_alu
  import dtx_pkg::*;
#(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned COUNT = NUM_C8
) (
    input  alu_instr_t                                instr_i,
    input  logic         [     WIDTH-1:0]             value_i,
    input  logic                                      valid_i,
    input  logic         [     COUNT-1:0][ WIDTH-1:0] class_i,
    input  action_data_t                              action_data_i,
    input  logic         [NUM_HASHES-1:0][HASH_W-1:0] hash_i,
    input  logic         [META_BYTES-1:0][       7:0] meta_i,
    input  logic         [     WIDTH-1:0]             stateful_i,
    output logic         [     WIDTH-1:0]             value_o,
    output logic                                      valid_o
);

  localparam int unsigned BYTES = WIDTH / 8;
  localparam int unsigned DATA_BYTES = ACTION_DATA_W / 8;
  localparam int unsigned SHIFT_W = 5;

  logic [WIDTH-1:0] data_operand;
  logic [WIDTH-1:0] meta_operand;
  logic [WIDTH-1:0] operand;

  // Gather action data and metadata bytes, reading zero past the end
  always_comb begin
    data_operand = '0;
    meta_operand = '0;
    for (int b = 0; b < BYTES; b++) begin
      if (int'(instr_i.select[2:0]) + b < DATA_BYTES) begin
        data_operand[WIDTH-1-8*b-:8] =
            action_data_i[ACTION_DATA_W-1-8*(int'(instr_i.select[2:0])+b)-:8];
      end
      if (int'(instr_i.select[4:0]) + b < META_BYTES) begin
        meta_operand[WIDTH-1-8*b-:8] = meta_i[int'(instr_i.select[4:0])+b];
      end
    end
  end

  // Select the operand
  always_comb begin
    operand = '0;
    unique case (instr_i.src)
      OPD_IMM: operand = WIDTH'(instr_i.imm);
      OPD_DATA: operand = data_operand;
      OPD_CONTAINER: begin
        if (instr_i.select < 7'(COUNT)) begin
          operand = class_i[instr_i.select];
        end
      end
      OPD_HASH: operand = hash_i[instr_i.select[1:0]][WIDTH-1:0];
      OPD_META: operand = meta_operand;
      OPD_STATEFUL: operand = stateful_i;
      default: operand = '0;
    endcase
  end

  // Apply the operation
  always_comb begin
    value_o = value_i;
    valid_o = valid_i;
    unique case (instr_i.op)
      ALU_SET: begin
        value_o = operand;
        valid_o = 1'b1;
      end
      ALU_ADD: value_o = value_i + operand;
      ALU_SUB: value_o = value_i - operand;
      ALU_AND: value_o = value_i & operand;
      ALU_OR: value_o = value_i | operand;
      ALU_XOR: value_o = value_i ^ operand;
      ALU_SHL: value_o = value_i << operand[SHIFT_W-1:0];
      ALU_SHR: value_o = value_i >> operand[SHIFT_W-1:0];
      ALU_SET_VALID: valid_o = 1'b1;
      ALU_CLR_VALID: valid_o = 1'b0;
      default: ;
    endcase
  end

endmodule
