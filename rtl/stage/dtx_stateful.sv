// Stateful memory of a stage

`include "dtx_assert.svh"

module dtx_stateful
  import dtx_pkg::*;
  import dtx_stateful_pkg::*;
#(
    parameter  int unsigned ENTRIES       = SF_REG_ENTRIES,
    parameter  int unsigned METER_ENTRIES = SF_METER_ENTRIES,
    localparam int unsigned INDEX_W       = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int unsigned METER_INDEX_W = (METER_ENTRIES > 1) ? $clog2(METER_ENTRIES) : 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  stage_t                    stage_i,
    input  logic                      req_valid_i,
    input  logic   [  SF_INDEX_W-1:0] req_index_i,
    input  logic   [  SF_BYTES_W-1:0] pkt_len_i,
    input  logic   [            31:0] timestamp_i,
    input  sf_op_e                    op_i,
    input  logic   [ SF_RESULT_W-1:0] operand_i,
    output logic   [ SF_RESULT_W-1:0] result_o,
    input  logic                      token_valid_i,
    input  token_t                    token_i,
    output logic                      read_valid_o,
    output logic   [TOKEN_DATA_W-1:0] read_data_o,
    output logic                      init_done_o
);

  // Token decode at position 6
  logic               stateful_token;
  logic               reg_write6;
  logic               reg_read6;
  logic               counter_write6;
  logic               counter_read6;
  logic               meter_write6;
  logic               meter_read6;
  logic [INDEX_W-1:0] index6;

  assign stateful_token = token_valid_i && (token_i.stage == stage_i) &&
      (token_i.op inside {TOK_REG_WRITE, TOK_REG_READ, TOK_COUNTER_WRITE, TOK_COUNTER_READ,
                          TOK_METER_WRITE, TOK_METER_READ});
  assign reg_write6 = stateful_token && (token_i.op == TOK_REG_WRITE);
  assign reg_read6 = stateful_token && (token_i.op == TOK_REG_READ);
  assign counter_write6 = stateful_token && (token_i.op == TOK_COUNTER_WRITE);
  assign counter_read6 = stateful_token && (token_i.op == TOK_COUNTER_READ);
  assign meter_write6 = stateful_token && (token_i.op == TOK_METER_WRITE);
  assign meter_read6 = stateful_token && (token_i.op == TOK_METER_READ);
  assign index6 = stateful_token ? token_i.addr[INDEX_W-1:0] : req_index_i[INDEX_W-1:0];

  // Clear every array after reset
  logic               init_active_q;
  logic [INDEX_W-1:0] init_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_active_q <= 1'b1;
      init_index_q  <= '0;
    end else if (init_active_q) begin
      init_index_q <= init_index_q + 1'b1;
      if (init_index_q == INDEX_W'(ENTRIES - 1)) begin
        init_active_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_active_q;

  // Position 7 registers
  logic                               packet7_q;
  logic                               reg_write7_q;
  logic                               reg_read7_q;
  logic                               counter_write7_q;
  logic                               counter_read7_q;
  logic                               meter_read7_q;
  logic           [      INDEX_W-1:0] index7_q;
  logic           [METER_ENTRY_W-1:0] token_data7_q;
  logic           [   SF_BYTES_W-1:0] length7_q;
  meter_time_t                        time7_q;

  // Position 8 registers
  logic                               packet8_q;
  logic                               reg_write8_q;
  logic                               reg_read8_q;
  logic                               counter_write8_q;
  logic                               counter_read8_q;
  logic                               meter_read8_q;
  logic           [      INDEX_W-1:0] index8_q;
  logic           [   2*SF_REG_W-1:0] token_data8_q;
  logic           [   SF_BYTES_W-1:0] length8_q;
  logic                               reg_forward1_q;
  logic                               reg_forward2_q;
  logic                               counter_forward1_q;
  logic                               counter_forward2_q;

  // Position 9 registers
  logic                               packet9_q;
  logic                               reg_writer9_q;
  logic                               counter_writer9_q;
  logic                               read9_q;
  logic           [      INDEX_W-1:0] index9_q;
  logic           [     SF_REG_W-1:0] reg_value9_q;
  counter_entry_t                     counter_value9_q;
  logic           [  SF_RESULT_W-1:0] result9_q;
  logic           [METER_ENTRY_W-1:0] read_data9_q;

  // Position 10 registers
  logic                               reg_writer10_q;
  logic                               counter_writer10_q;
  logic           [      INDEX_W-1:0] index10_q;
  logic           [     SF_REG_W-1:0] reg_value10_q;
  counter_entry_t                     counter_value10_q;

  // Carry the slot to position 7
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet7_q        <= 1'b0;
      reg_write7_q     <= 1'b0;
      reg_read7_q      <= 1'b0;
      counter_write7_q <= 1'b0;
      counter_read7_q  <= 1'b0;
      meter_read7_q    <= 1'b0;
    end else begin
      packet7_q        <= req_valid_i;
      reg_write7_q     <= reg_write6;
      reg_read7_q      <= reg_read6;
      counter_write7_q <= counter_write6;
      counter_read7_q  <= counter_read6;
      meter_read7_q    <= meter_read6;
    end
  end

  always_ff @(posedge clk_i) begin
    index7_q      <= index6;
    token_data7_q <= token_i.data[METER_ENTRY_W-1:0];
    length7_q     <= pkt_len_i;
    time7_q       <= timestamp_i;
  end

  // Read the register and counter arrays at position 7
  logic                          array_read7;
  logic           [SF_REG_W-1:0] reg_rdata;
  counter_entry_t                counter_rdata;
  logic                          reg_ram_write;
  logic           [ INDEX_W-1:0] reg_ram_waddr;
  logic           [SF_REG_W-1:0] reg_ram_wdata;
  logic                          counter_ram_write;
  logic           [ INDEX_W-1:0] counter_ram_waddr;
  counter_entry_t                counter_ram_wdata;

  assign array_read7 = packet7_q || reg_write7_q || reg_read7_q || counter_write7_q ||
      counter_read7_q;

  dtx_ram_1r1w #(
      .WIDTH(SF_REG_W),
      .DEPTH(ENTRIES)
  ) u_reg_ram (
      .clk_i  (clk_i),
      .write_i(reg_ram_write),
      .waddr_i(reg_ram_waddr),
      .wdata_i(reg_ram_wdata),
      .read_i (array_read7),
      .raddr_i(index7_q),
      .rdata_o(reg_rdata)
  );

  dtx_ram_1r1w #(
      .WIDTH($bits(counter_entry_t)),
      .DEPTH(ENTRIES)
  ) u_counter_ram (
      .clk_i  (clk_i),
      .write_i(counter_ram_write),
      .waddr_i(counter_ram_waddr),
      .wdata_i(counter_ram_wdata),
      .read_i (array_read7),
      .raddr_i(index7_q),
      .rdata_o(counter_rdata)
  );

  // Run the operation only for a packet with an index
  sf_op_e op8;

  assign op8 = packet8_q ? op_i : SF_NOP;

  // Select forwarding sources one cycle early
  logic reg_writer8;
  logic counter_writer8;

  assign reg_writer8 = (packet8_q &&
                        (op_i inside {SF_REG_WRITE, SF_REG_ADD, SF_REG_MIN, SF_REG_MAX, SF_REG_CWRITE}))
                       || reg_write8_q;
  assign counter_writer8 = (packet8_q && (op_i == SF_COUNT)) || counter_write8_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet8_q          <= 1'b0;
      reg_write8_q       <= 1'b0;
      reg_read8_q        <= 1'b0;
      counter_write8_q   <= 1'b0;
      counter_read8_q    <= 1'b0;
      meter_read8_q      <= 1'b0;
      reg_forward1_q     <= 1'b0;
      reg_forward2_q     <= 1'b0;
      counter_forward1_q <= 1'b0;
      counter_forward2_q <= 1'b0;
    end else begin
      packet8_q          <= packet7_q;
      reg_write8_q       <= reg_write7_q;
      reg_read8_q        <= reg_read7_q;
      counter_write8_q   <= counter_write7_q;
      counter_read8_q    <= counter_read7_q;
      meter_read8_q      <= meter_read7_q;
      reg_forward1_q     <= reg_writer8 && (index8_q == index7_q);
      reg_forward2_q     <= reg_writer9_q && (index9_q == index7_q);
      counter_forward1_q <= counter_writer8 && (index8_q == index7_q);
      counter_forward2_q <= counter_writer9_q && (index9_q == index7_q);
    end
  end

  always_ff @(posedge clk_i) begin
    index8_q      <= index7_q;
    token_data8_q <= token_data7_q[2*SF_REG_W-1:0];
    length8_q     <= length7_q;
  end

  // Current values at position 8
  logic           [SF_REG_W-1:0] reg_current;
  counter_entry_t                counter_current;

  always_comb begin
    if (reg_forward1_q) begin
      reg_current = reg_value9_q;
    end else if (reg_forward2_q) begin
      reg_current = reg_value10_q;
    end else begin
      reg_current = reg_rdata;
    end

    if (counter_forward1_q) begin
      counter_current = counter_value9_q;
    end else if (counter_forward2_q) begin
      counter_current = counter_value10_q;
    end else begin
      counter_current = counter_rdata;
    end
  end

  // Register operations
  logic [SF_REG_W-1:0] reg_next;

  always_comb begin
    reg_next = reg_current;
    if (reg_write8_q) begin
      reg_next = token_data8_q[SF_REG_W-1:0];
    end else begin
      unique case (op8)
        SF_REG_WRITE: reg_next = operand_i;
        SF_REG_ADD: reg_next = reg_current + operand_i;
        SF_REG_MIN: reg_next = (operand_i < reg_current) ? operand_i : reg_current;
        SF_REG_MAX: reg_next = (operand_i > reg_current) ? operand_i : reg_current;
        SF_REG_CWRITE: begin
          if (reg_current == '0) begin
            reg_next = operand_i;
          end
        end
        default: ;
      endcase
    end
  end

  // Counter update
  counter_entry_t counter_next;

  always_comb begin
    if (counter_write8_q) begin
      counter_next = token_data8_q;
    end else begin
      counter_next.packets = counter_current.packets + 1'b1;
      counter_next.bytes   = counter_current.bytes + SF_COUNTER_W'(length8_q);
    end
  end

  // Meters, read at position 6 so that the refill multiply has its own cycle
  meter_color_e meter_color;
  meter_entry_t meter_entry;
  logic         meter_execute8;

  dtx_stateful_meter #(
      .ENTRIES(METER_ENTRIES)
  ) u_meter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_i       (init_active_q),
      .init_index_i (init_index_q[METER_INDEX_W-1:0]),
      .lookup_i     (req_valid_i),
      .token_write_i(meter_write6),
      .token_read_i (meter_read6),
      .index_i      (index6[METER_INDEX_W-1:0]),
      .token_entry_i(meter_entry_t'(token_data7_q)),
      .time_i       (time7_q),
      .execute_i    (op_i inside {SF_METER, SF_METER_AWARE}),
      .aware_i      (op_i == SF_METER_AWARE),
      .color_i      (operand_i[1:0]),
      .bytes_i      (length8_q),
      .color_o      (meter_color),
      .entry_o      (meter_entry)
  );

  assign meter_execute8 = packet8_q && (op_i inside {SF_METER, SF_METER_AWARE});

  // Result and read data for position 9
  logic [  SF_RESULT_W-1:0] result8;
  logic [METER_ENTRY_W-1:0] read_data8;

  always_comb begin
    result8 = '0;
    if (meter_execute8) begin
      result8 = SF_RESULT_W'(meter_color);
    end else if (op8 inside {SF_REG_READ, SF_REG_WRITE, SF_REG_ADD, SF_REG_MIN, SF_REG_MAX,
                             SF_REG_CWRITE}) begin
      result8 = reg_next;
    end else if (op8 == SF_COUNT) begin
      result8 = counter_next.packets;
    end

    read_data8 = '0;
    if (reg_read8_q) begin
      read_data8 = METER_ENTRY_W'(reg_current);
    end else if (counter_read8_q) begin
      read_data8 = METER_ENTRY_W'(counter_current);
    end else if (meter_read8_q) begin
      read_data8 = meter_entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet9_q         <= 1'b0;
      reg_writer9_q     <= 1'b0;
      counter_writer9_q <= 1'b0;
      read9_q           <= 1'b0;
    end else begin
      packet9_q         <= packet8_q;
      reg_writer9_q     <= reg_writer8;
      counter_writer9_q <= counter_writer8;
      read9_q           <= reg_read8_q || counter_read8_q || meter_read8_q;
    end
  end

  always_ff @(posedge clk_i) begin
    index9_q         <= index8_q;
    reg_value9_q     <= reg_next;
    counter_value9_q <= counter_next;
    result9_q        <= result8;
    read_data9_q     <= read_data8;
  end

  // Write at position 9
  always_comb begin
    reg_ram_write     = reg_writer9_q;
    reg_ram_waddr     = index9_q;
    reg_ram_wdata     = reg_value9_q;
    counter_ram_write = counter_writer9_q;
    counter_ram_waddr = index9_q;
    counter_ram_wdata = counter_value9_q;
    if (init_active_q) begin
      reg_ram_write     = 1'b1;
      reg_ram_waddr     = init_index_q;
      reg_ram_wdata     = '0;
      counter_ram_write = 1'b1;
      counter_ram_waddr = init_index_q;
      counter_ram_wdata = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_writer10_q     <= 1'b0;
      counter_writer10_q <= 1'b0;
    end else begin
      reg_writer10_q     <= reg_writer9_q;
      counter_writer10_q <= counter_writer9_q;
    end
  end

  always_ff @(posedge clk_i) begin
    index10_q         <= index9_q;
    reg_value10_q     <= reg_value9_q;
    counter_value10_q <= counter_value9_q;
  end

  // Outputs at position 9, all from registers
  assign result_o = result9_q;
  assign read_valid_o = read9_q;
  assign read_data_o = TOKEN_DATA_W'(read_data9_q);

  // Tie off fields that no array uses
  logic unused_inputs;

  assign unused_inputs = ^{token_i.tag, token_i.addr, token_i.data, req_index_i};

  // Check the pipeline invariants
  `DTX_ASSERT(stateful_one_slot_a, !(req_valid_i && stateful_token))
  `DTX_ASSERT(stateful_idle_in_init_a, init_active_q |-> !(req_valid_i || stateful_token))
  `DTX_ASSERT(stateful_reg_forward_a,
              (reg_forward1_q && packet8_q) |-> (reg_writer9_q && index9_q == index8_q))
  `DTX_ASSERT(stateful_reg_older_forward_a,
              (reg_forward2_q && packet8_q) |-> (reg_writer10_q && index10_q == index8_q))
  `DTX_ASSERT(stateful_counter_forward_a,
              (counter_forward2_q && packet8_q) |-> (counter_writer10_q && index10_q == index8_q))
  `DTX_ASSERT(stateful_result_known_a, packet9_q |-> !$isunknown(result_o))
  `DTX_ASSERT(stateful_read_known_a, read_valid_o |-> !$isunknown(read_data_o))
  `DTX_ASSERT_KNOWN(stateful_read_valid_known_a, read_valid_o)

  // Count the forwarding paths
  `DTX_COVER(stateful_reg_forward1_c, packet8_q && reg_forward1_q)
  `DTX_COVER(stateful_reg_forward2_c, packet8_q && reg_forward2_q && !reg_forward1_q)
  `DTX_COVER(stateful_counter_forward1_c, packet8_q && counter_forward1_q)
  `DTX_COVER(stateful_counter_forward2_c, packet8_q && counter_forward2_q && !counter_forward1_q)

  if (METER_ENTRIES > ENTRIES) begin : g_bad_entries
    $error("dtx_stateful: the init sequence covers ENTRIES, so METER_ENTRIES must not exceed it");
  end

endmodule
