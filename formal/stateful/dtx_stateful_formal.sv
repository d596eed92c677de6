// Stateful memory against a serial shadow model

`include "dtx_assert.svh"

module dtx_stateful_formal
  import dtx_pkg::*;
#(
    parameter int unsigned ENTRIES       = 8,
    parameter int unsigned METER_ENTRIES = 8,
    parameter int unsigned RATE_LIMIT_W  = 4,
    parameter int unsigned SCOPE         = 0
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           packet_i,
    input  logic           token_i,
    input  logic   [ 11:0] index_i,
    input  logic   [  2:0] token_kind_i,
    input  logic   [255:0] token_data_i,
    input  sf_op_e         op_i,
    input  logic   [ 63:0] operand_i,
    input  logic   [ 15:0] pkt_len_i,
    output logic           mismatch_o
);

  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned METER_INDEX_W = $clog2(METER_ENTRIES);
  localparam int unsigned FRAC_W = 16;

  typedef struct packed {
    logic [31:0] last;
    logic [39:0] tp;
    logic [39:0] tc;
    logic [23:0] pbs;
    logic [23:0] cbs;
    logic [23:0] pir;
    logic [23:0] cir;
  } shadow_meter_t;

  // The proof drives its own reset, once at the start, so that the init
  // sequence and the time are constants that the solver folds away
  logic reset_n;

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  assign reset_n = !first_q;
`else
  assign reset_n = rst_ni;
`endif

  // Free-running pipe-entry time, starting anywhere except in the meter proof
  logic [31:0] time_q;

  always_ff @(posedge clk_i) begin
    if (SCOPE == 2 && !reset_n) begin
      time_q <= '0;
    end else begin
      time_q <= time_q + 1'b1;
    end
  end

  // The meter proof narrows its numbers in the wiring, so that constant
  // propagation reduces the multipliers to a few bits
  localparam int unsigned SMALL_W = 6;

  logic   [255:0] token_data;
  logic   [ 15:0] length;
  sf_op_e         op;
  logic   [  2:0] token_kind;

  always_comb begin
    token_data = token_data_i;
    length     = pkt_len_i;
    op         = op_i;
    token_kind = token_kind_i;
    // Map the other kind of operation away in the wiring, which leaves the
    // unused datapath outside the cone of the assertion
    if (SCOPE == 1) begin
      op         = sf_op_e'({1'b0, op_i[2:0]});
      token_kind = {1'b0, token_kind_i[1:0]};
    end
    if (SCOPE == 2) begin
      token_data          = '0;
      token_data[23:0]    = 24'(token_data_i[RATE_LIMIT_W-1:0]);
      token_data[47:24]   = 24'(token_data_i[24+:RATE_LIMIT_W]);
      token_data[71:48]   = 24'(token_data_i[48+:SMALL_W]);
      token_data[95:72]   = 24'(token_data_i[72+:SMALL_W]);
      token_data[135:96]  = 40'(token_data_i[96+:SMALL_W+16]);
      token_data[175:136] = 40'(token_data_i[136+:SMALL_W+16]);
      token_data[207:176] = time_q - 32'(token_data_i[176+:3]);
      length              = 16'(pkt_len_i[SMALL_W-1:0]);
      op                  = op_i[0] ? (op_i[1] ? SF_METER_AWARE : SF_METER) : SF_NOP;
      token_kind          = {2'b10, token_kind_i[0]};
    end
  end

  // Slot at position 6, operation at position 8
  logic   init_done;
  logic   packet6;
  logic   token6;
  token_t token;

  assign packet6 = packet_i && !token_i && init_done;
  assign token6  = token_i && init_done;

  always_comb begin
    token       = '0;
    token.stage = '0;
    token.tag   = 8'h5a;
    token.addr  = {12'h000, index_i};
    token.data  = TOKEN_DATA_W'(token_data);
    unique case (token_kind)
      3'd0: token.op = TOK_REG_WRITE;
      3'd1: token.op = TOK_REG_READ;
      3'd2: token.op = TOK_COUNTER_WRITE;
      3'd3: token.op = TOK_COUNTER_READ;
      3'd4: token.op = TOK_METER_WRITE;
      3'd5: token.op = TOK_METER_READ;
      3'd6: token.op = TOK_EXACT_READ;
      default: begin
        token.op    = TOK_REG_WRITE;
        token.stage = 4'd1;
      end
    endcase
  end

  logic [            63:0] result;
  logic                    read_valid;
  logic [TOKEN_DATA_W-1:0] read_data;

  dtx_stateful #(
      .ENTRIES      (ENTRIES),
      .METER_ENTRIES(METER_ENTRIES)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (reset_n),
      .stage_i      ('0),
      .req_valid_i  (packet6),
      .req_index_i  (index_i),
      .pkt_len_i    (length),
      .timestamp_i  (time_q),
      .op_i         (op),
      .operand_i    (operand_i),
      .result_o     (result),
      .token_valid_i(token6),
      .token_i      (token),
      .read_valid_o (read_valid),
      .read_data_o  (read_data),
      .init_done_o  (init_done)
  );

  // Carry the slot to position 8
  logic              packet7_q;
  logic              token_here7_q;
  token_op_e         token_op7_q;
  logic      [ 11:0] index7_q;
  logic      [255:0] token_data7_q;
  logic      [ 15:0] length7_q;
  logic      [ 31:0] time7_q;
  logic              packet8_q;
  logic              token_here8_q;
  token_op_e         token_op8_q;
  logic      [ 11:0] index8_q;
  logic      [255:0] token_data8_q;
  logic      [ 15:0] length8_q;
  logic      [ 31:0] time8_q;

  always_ff @(posedge clk_i or negedge reset_n) begin
    if (!reset_n) begin
      packet7_q     <= 1'b0;
      token_here7_q <= 1'b0;
      packet8_q     <= 1'b0;
      token_here8_q <= 1'b0;
    end else begin
      packet7_q     <= packet6;
      token_here7_q <= token6 && (token.stage == '0);
      packet8_q     <= packet7_q;
      token_here8_q <= token_here7_q;
    end
  end

  always_ff @(posedge clk_i) begin
    token_op7_q   <= token.op;
    index7_q      <= index_i;
    token_data7_q <= token_data;
    length7_q     <= length;
    time7_q       <= time_q;
    token_op8_q   <= token_op7_q;
    index8_q      <= index7_q;
    token_data8_q <= token_data7_q;
    length8_q     <= length7_q;
    time8_q       <= time7_q;
  end

  // Execute each slot in order at position 8
  logic          [             63:0] reg_q         [      ENTRIES];
  logic          [             63:0] packets_q     [      ENTRIES];
  logic          [             63:0] bytes_q       [      ENTRIES];
  shadow_meter_t                     meter_q       [METER_ENTRIES];

  logic          [      INDEX_W-1:0] index8;
  logic          [METER_INDEX_W-1:0] meter_index8;
  logic          [             63:0] reg_value;
  logic          [             63:0] packets_value;
  logic          [             63:0] bytes_value;
  shadow_meter_t                     meter_value;
  logic          [              1:0] color;
  logic          [             63:0] expect_result;
  logic                              expect_read;
  logic          [ TOKEN_DATA_W-1:0] expect_data;

  assign index8 = index8_q[INDEX_W-1:0];
  assign meter_index8 = index8_q[METER_INDEX_W-1:0];

  // Serial RFC 2698 step with exact wide arithmetic
  function automatic void meter_step(input shadow_meter_t entry, input logic [31:0] now,
                                     input logic [15:0] bytes, input logic aware,
                                     input logic [1:0] color_in, output shadow_meter_t next,
                                     output logic [1:0] color_out);
    logic [31:0] elapsed;
    logic [79:0] tc_sum;
    logic [79:0] tp_sum;
    logic [79:0] tc_full;
    logic [79:0] tp_full;
    logic [79:0] size;
    elapsed = now - entry.last;
    tc_sum = 80'(entry.tc) + 80'(56'(entry.cir) * 56'(elapsed));
    tp_sum = 80'(entry.tp) + 80'(56'(entry.pir) * 56'(elapsed));
    tc_full = (tc_sum > (80'(entry.cbs) << FRAC_W)) ? (80'(entry.cbs) << FRAC_W) : tc_sum;
    tp_full = (tp_sum > (80'(entry.pbs) << FRAC_W)) ? (80'(entry.pbs) << FRAC_W) : tp_sum;
    size = 80'(bytes) << FRAC_W;
    next = entry;
    next.last = now;
    next.tc = 40'(tc_full);
    next.tp = 40'(tp_full);
    if ((aware && color_in[1]) || tp_full < size) begin
      color_out = 2'd2;
    end else if ((aware && color_in == 2'd1) || tc_full < size) begin
      color_out = 2'd1;
      next.tp   = 40'(tp_full - size);
    end else begin
      color_out = 2'd0;
      next.tp   = 40'(tp_full - size);
      next.tc   = 40'(tc_full - size);
    end
  endfunction

  always_comb begin
    reg_value     = reg_q[index8];
    packets_value = packets_q[index8];
    bytes_value   = bytes_q[index8];
    meter_value   = meter_q[meter_index8];
    color         = 2'd0;
    expect_result = '0;
    expect_read   = 1'b0;
    expect_data   = '0;
    if (packet8_q) begin
      unique case (op)
        SF_REG_READ: expect_result = reg_value;
        SF_REG_WRITE: begin
          reg_value     = operand_i;
          expect_result = reg_value;
        end
        SF_REG_ADD: begin
          reg_value     = reg_value + operand_i;
          expect_result = reg_value;
        end
        SF_REG_MIN: begin
          reg_value     = (operand_i < reg_value) ? operand_i : reg_value;
          expect_result = reg_value;
        end
        SF_REG_MAX: begin
          reg_value     = (operand_i > reg_value) ? operand_i : reg_value;
          expect_result = reg_value;
        end
        SF_REG_CWRITE: begin
          reg_value     = (reg_value == '0) ? operand_i : reg_value;
          expect_result = reg_value;
        end
        SF_COUNT: begin
          packets_value = packets_value + 1'b1;
          bytes_value   = bytes_value + 64'(length8_q);
          expect_result = packets_value;
        end
        SF_METER, SF_METER_AWARE: begin
          meter_step(meter_q[meter_index8], time8_q, length8_q, op == SF_METER_AWARE,
                     operand_i[1:0], meter_value, color);
          expect_result = 64'(color);
        end
        default:     ;
      endcase
    end else if (token_here8_q) begin
      unique case (token_op8_q)
        TOK_REG_WRITE: reg_value = token_data8_q[63:0];
        TOK_COUNTER_WRITE: begin
          packets_value = token_data8_q[127:64];
          bytes_value   = token_data8_q[63:0];
        end
        TOK_METER_WRITE: meter_value = token_data8_q[$bits(shadow_meter_t)-1:0];
        TOK_REG_READ: begin
          expect_read = 1'b1;
          expect_data = TOKEN_DATA_W'(reg_value);
        end
        TOK_COUNTER_READ: begin
          expect_read = 1'b1;
          expect_data = TOKEN_DATA_W'({packets_value, bytes_value});
        end
        TOK_METER_READ: begin
          expect_read = 1'b1;
          expect_data = TOKEN_DATA_W'(meter_value);
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge reset_n) begin
    if (!reset_n) begin
      for (int i = 0; i < ENTRIES; i++) begin
        reg_q[i]     <= '0;
        packets_q[i] <= '0;
        bytes_q[i]   <= '0;
      end
      for (int i = 0; i < METER_ENTRIES; i++) begin
        meter_q[i] <= '0;
      end
    end else begin
      reg_q[index8]         <= reg_value;
      packets_q[index8]     <= packets_value;
      bytes_q[index8]       <= bytes_value;
      meter_q[meter_index8] <= meter_value;
    end
  end

  // Compare at position 9
  logic                    packet9_q;
  logic                    expect_read9_q;
  logic [            63:0] expect_result9_q;
  logic [TOKEN_DATA_W-1:0] expect_data9_q;

  always_ff @(posedge clk_i or negedge reset_n) begin
    if (!reset_n) begin
      packet9_q      <= 1'b0;
      expect_read9_q <= 1'b0;
    end else begin
      packet9_q      <= packet8_q;
      expect_read9_q <= expect_read;
    end
  end

  always_ff @(posedge clk_i) begin
    expect_result9_q <= expect_result;
    expect_data9_q   <= expect_data;
  end

  assign mismatch_o = (packet9_q && (result != expect_result9_q)) ||
      (read_valid != expect_read9_q) || (expect_read9_q && (read_data != expect_data9_q));

`ifdef FORMAL
  logic unused_reset;

  assign unused_reset = rst_ni;

  shadow_match_a :
  assert property (@(posedge clk_i) !reset_n || !mismatch_o);
`else
  `DTX_ASSERT(shadow_match_a, !mismatch_o, clk_i, reset_n)
`endif

endmodule
