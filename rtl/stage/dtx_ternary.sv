// Ternary match table

`include "dtx_assert.svh"

module dtx_ternary
  import dtx_pkg::*;
  import dtx_lpm_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  stage_t                          stage_i,
    input  logic                            lookup_valid_i,
    input  ternary_key_t                    lookup_key_i,
    input  epoch_t                          lookup_epoch_i,
    output logic                            result_valid_o,
    output logic                            hit_o,
    output action_id_t                      action_id_o,
    output action_data_t                    action_data_o,
    input  logic                            token_valid_i,
    // The tag and the upper address bits are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  token_t                          token_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            read_valid_o,
    output logic         [TOKEN_DATA_W-1:0] read_data_o,
    output logic                            init_done_o
);

  localparam int unsigned GROUP_SIZE = 16;
  localparam int unsigned GROUPS = TERNARY_DEPTH / GROUP_SIZE;
  localparam int unsigned GROUP_INDEX_W = $clog2(GROUP_SIZE);
  localparam int unsigned GROUP_SELECT_W = $clog2(GROUPS);
  localparam int unsigned SEARCH_W = TERNARY_KEY_W + 1;
  localparam int unsigned INIT_W = $clog2(TERNARY_INIT_CYCLES);

  typedef struct packed {
    logic         valid;
    logic [1:0]   epoch_mask;
    ternary_key_t value;
    ternary_key_t care;
  } key_word_t;

  typedef struct packed {
    action_id_t   action_id;
    action_data_t action_data;
  } action_word_t;

  localparam int unsigned KEY_WORD_W = $bits(key_word_t);
  localparam int unsigned ACTION_WORD_W = $bits(action_word_t);

  // Token carried from the search to the RAM position
  typedef struct packed {
    logic           write;
    logic           read;
    ternary_index_t index;
    ternary_entry_t entry;
  } table_token_t;

  // Token decode
  logic                                                   table_token;
  table_token_t                                           token_d;
  table_token_t                                           token_q4;
  table_token_t                                           token_q5;
  ternary_entry_t                                         write_entry;

  // Search and priority encode
  logic           [ TERNARY_DEPTH-1:0]                    match;
  logic           [        GROUPS-1:0]                    group_hit_d;
  logic           [        GROUPS-1:0]                    group_hit_q;
  logic           [        GROUPS-1:0][GROUP_INDEX_W-1:0] group_index_d;
  logic           [        GROUPS-1:0][GROUP_INDEX_W-1:0] group_index_q;
  logic                                                   lookup_q4;
  logic                                                   lookup_q5;
  logic                                                   hit_d5;
  logic                                                   hit_q5;
  ternary_index_t                                         index_d5;
  ternary_index_t                                         index_q5;
  logic           [GROUP_SELECT_W-1:0]                    first_group;

  // Entry RAMs
  logic           [        INIT_W-1:0]                    init_count_q;
  logic                                                   init_active_q;
  logic                                                   action_req;
  logic                                                   key_req;
  logic                                                   ram_write;
  ternary_index_t                                         ram_addr;
  key_word_t                                              key_wdata;
  action_word_t                                           action_wdata;
  key_word_t                                              key_rdata;
  action_word_t                                           action_rdata;

  // Results
  logic                                                   result_valid_q;
  logic                                                   hit_q;
  logic                                                   read_valid_q;

  // Decode tokens of this table
  assign table_token = token_valid_i && (token_i.stage == stage_i) &&
      (token_i.op inside {TOK_TERNARY_WRITE, TOK_TERNARY_READ});
  assign write_entry = ternary_entry_t'(token_i.data[TERNARY_ENTRY_W-1:0]);

  always_comb begin
    token_d.write = table_token && (token_i.op == TOK_TERNARY_WRITE);
    token_d.read  = table_token && (token_i.op == TOK_TERNARY_READ);
    token_d.index = token_i.addr[TERNARY_INDEX_W-1:0];
    token_d.entry = write_entry;
  end

  // Fold the epoch into the search key: a mask of 11 ignores the epoch bit, 01 or 10 compares it,
  // and 00 leaves the entry unmatched
  dtx_tcam #(
      .KEY_W(SEARCH_W),
      .DEPTH(TERNARY_DEPTH),
      .PORTS(1)
  ) u_tcam (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (token_d.write),
      .write_index_i(token_d.index),
      .write_valid_i(write_entry.valid && (write_entry.epoch_mask != 2'b00)),
      .write_value_i({write_entry.epoch_mask == 2'b10, write_entry.value}),
      .write_care_i ({write_entry.epoch_mask != 2'b11, write_entry.care}),
      .search_key_i ({lookup_epoch_i, lookup_key_i}),
      .match_o      (match)
  );

  // Encode the first match within each group of 16
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_hit_d[g]   = lookup_valid_i && (match[g*GROUP_SIZE+:GROUP_SIZE] != '0);
      group_index_d[g] = '0;
      for (int e = GROUP_SIZE - 1; e >= 0; e--) begin
        if (match[g*GROUP_SIZE+e]) begin
          group_index_d[g] = GROUP_INDEX_W'(e);
        end
      end
    end
  end

  // Pick the first group with a match
  always_comb begin
    first_group = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_hit_q[g]) begin
        first_group = GROUP_SELECT_W'(g);
      end
    end
    hit_d5   = group_hit_q != '0;
    index_d5 = {first_group, group_index_q[first_group]};
  end

  // Advance lookups and tokens to the RAM position
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q4   <= 1'b0;
      lookup_q5   <= 1'b0;
      group_hit_q <= '0;
      hit_q5      <= 1'b0;
      token_q4    <= '0;
      token_q5    <= '0;
    end else begin
      lookup_q4   <= lookup_valid_i;
      lookup_q5   <= lookup_q4;
      group_hit_q <= group_hit_d;
      hit_q5      <= hit_d5;
      token_q4    <= token_d;
      token_q5    <= token_q4;
    end
  end

  always_ff @(posedge clk_i) begin
    group_index_q <= group_index_d;
    index_q5      <= index_d5;
  end

  // Clear the entry RAMs after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_count_q  <= '0;
      init_active_q <= 1'b1;
    end else if (init_active_q) begin
      init_count_q <= init_count_q + 1'b1;
      if (init_count_q == INIT_W'(TERNARY_INIT_CYCLES - 1)) begin
        init_active_q <= 1'b0;
      end
    end
  end

  // Read or write the entry RAMs once the index is known
  always_comb begin
    ram_write  = init_active_q || token_q5.write;
    action_req = ram_write || token_q5.read || (lookup_q5 && hit_q5);
    key_req    = ram_write || token_q5.read;
    if (init_active_q) begin
      ram_addr = init_count_q;
    end else if (token_q5.write || token_q5.read) begin
      ram_addr = token_q5.index;
    end else begin
      ram_addr = index_q5;
    end
    key_wdata = '0;
    action_wdata = '0;
    if (!init_active_q) begin
      key_wdata.valid          = token_q5.entry.valid;
      key_wdata.epoch_mask     = token_q5.entry.epoch_mask;
      key_wdata.value          = token_q5.entry.value;
      key_wdata.care           = token_q5.entry.care;
      action_wdata.action_id   = token_q5.entry.action_id;
      action_wdata.action_data = token_q5.entry.action_data;
    end
  end

  dtx_ram_1p #(
      .WIDTH(ACTION_WORD_W),
      .DEPTH(TERNARY_DEPTH)
  ) u_action_ram (
      .clk_i  (clk_i),
      .req_i  (action_req),
      .write_i(ram_write),
      .addr_i (ram_addr),
      .wdata_i(action_wdata),
      .rdata_o(action_rdata)
  );

  dtx_ram_1p #(
      .WIDTH(KEY_WORD_W),
      .DEPTH(TERNARY_DEPTH)
  ) u_key_ram (
      .clk_i  (clk_i),
      .req_i  (key_req),
      .write_i(ram_write),
      .addr_i (ram_addr),
      .wdata_i(key_wdata),
      .rdata_o(key_rdata)
  );

  // Register result flags beside the RAM outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      hit_q          <= 1'b0;
      read_valid_q   <= 1'b0;
    end else begin
      result_valid_q <= lookup_q5;
      hit_q          <= lookup_q5 && hit_q5;
      read_valid_q   <= token_q5.read;
    end
  end

  // Drive the results
  always_comb begin
    ternary_entry_t read_entry;
    read_entry.valid       = key_rdata.valid;
    read_entry.epoch_mask  = key_rdata.epoch_mask;
    read_entry.action_id   = action_rdata.action_id;
    read_entry.action_data = action_rdata.action_data;
    read_entry.value       = key_rdata.value;
    read_entry.care        = key_rdata.care;
    result_valid_o         = result_valid_q;
    hit_o                  = hit_q;
    action_id_o            = hit_q ? action_rdata.action_id : '0;
    action_data_o          = hit_q ? action_rdata.action_data : '0;
    read_valid_o           = read_valid_q;
    read_data_o            = read_valid_q ? TOKEN_DATA_W'(read_entry) : '0;
  end

  assign init_done_o = !init_active_q;

  // Entry format fits a token
  if (TERNARY_ENTRY_W > TOKEN_DATA_W) begin : g_entry_too_wide
    $error("ternary_entry_t is wider than TOKEN_DATA_W");
  end

  `DTX_ASSERT(ternary_one_slot_a, !(lookup_valid_i && token_valid_i))
  `DTX_ASSERT(ternary_idle_in_init_a, init_active_q |-> !lookup_valid_i && !table_token)
  `DTX_ASSERT(ternary_ram_one_user_a, !(lookup_q5 && (token_q5.write || token_q5.read)))
  `DTX_ASSERT_KNOWN(ternary_lookup_known_a, lookup_valid_i)
  `DTX_ASSERT_KNOWN(ternary_token_known_a, token_valid_i)
  `DTX_ASSERT_KNOWN(ternary_result_known_a, {result_valid_o, hit_o, read_valid_o})
  `DTX_ASSERT_KNOWN(ternary_action_known_a, hit_o ? {action_id_o, action_data_o} : '0)

endmodule
