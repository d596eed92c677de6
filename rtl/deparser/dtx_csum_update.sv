// Checksum field update

`include "dtx_assert.svh"

module dtx_csum_update
  import dtx_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              enable_i,
    input  csum_mode_e        mode_i,
    input  container_t        field_i,
    input  phv_t              phv_i,
    input  logic       [15:0] sum_old_i,
    input  logic       [15:0] sum_new_i,
    output logic              apply_o,
    output container_t        field_o,
    output logic       [15:0] value_o
);

  localparam int unsigned C16_INDEX_W = $clog2(NUM_C16);

  logic field_is_c16;
  logic [C16_INDEX_W-1:0] field_index;
  logic [15:0] field_value;
  logic [15:0] field_inverted;
  logic [15:0] old_inverted;
  logic [17:0] update_sum;
  logic [16:0] fold_plain;
  logic [15:0] fold_carry;
  logic [15:0] incremental;
  logic apply_d;
  logic [15:0] value_d;
  logic apply_q;
  container_t field_q;
  logic [15:0] value_q;

  // Select the checksum field, which must be a valid 16-bit container
  assign field_is_c16 = (field_i >= container_t'(C16_BASE)) && (field_i < container_t'(C32_BASE));
  assign field_index = field_is_c16 ? C16_INDEX_W'(field_i - container_t'(C16_BASE)) : '0;
  assign field_value = phv_i.data.c16[field_index];

  // Add ~field + ~old + new with an end-around carry; invert before widening
  assign field_inverted = ~field_value;
  assign old_inverted = ~sum_old_i;
  assign update_sum = 18'(field_inverted) + 18'(old_inverted) + 18'(sum_new_i);
  assign fold_plain = 17'(update_sum[15:0]) + 17'(update_sum[17:16]);
  assign fold_carry = update_sum[15:0] + 16'(update_sum[17:16]) + 16'd1;
  assign incremental = ~(fold_plain[16] ? fold_carry : fold_plain[15:0]);

  // Pick the result by mode
  always_comb begin
    apply_d = enable_i && (mode_i != CSUM_OFF) && field_is_c16 && phv_i.valid[field_i];
    value_d = incremental;
    unique case (mode_i)
      CSUM_RECOMPUTE: value_d = ~sum_new_i;
      CSUM_UDP: begin
        if (field_value == 16'h0000) begin
          value_d = 16'h0000;
        end else if (incremental == 16'h0000) begin
          value_d = 16'hFFFF;
        end
      end
      default: value_d = incremental;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_q <= 1'b0;
    end else begin
      apply_q <= apply_d;
    end
  end

  always_ff @(posedge clk_i) begin
    field_q <= field_i;
    value_q <= value_d;
  end

  assign apply_o = apply_q;
  assign field_o = field_q;
  assign value_o = value_q;

  `DTX_ASSERT_KNOWN(CsumApplyKnown, apply_o)
  `DTX_ASSERT(CsumApplyOnlyC16,
              apply_o |-> (field_o >= container_t'(C16_BASE)) && (field_o < container_t'(C32_BASE)))

endmodule
