// Longest-prefix match unit

`include "dtx_assert.svh"

module dtx_lpm
  import dtx_pkg::*;
  import dtx_lpm_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  stage_t                          stage_i,
    input  logic                            lookup_valid_i,
    input  logic                            lookup_v6_i,
    input  logic         [            63:0] lookup_addr_i,
    output logic                            result_valid_o,
    output logic                            hit_o,
    output action_id_t                      action_id_o,
    output action_data_t                    action_data_o,
    input  logic                            token_valid_i,
    // The tag, the upper index bits and data past the widest word are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  token_t                          token_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            read_valid_o,
    output logic         [TOKEN_DATA_W-1:0] read_data_o,
    output logic                            init_done_o
);

  // The record is read in the last cycle before the result
  localparam int unsigned POS_RECORD = LPM_RESULT_DELAY - 1;
  localparam int unsigned RECORD_INDEX_W = $clog2(LPM_RECORDS);

  typedef struct packed {
    logic                      lookup;
    logic                      v6;
    logic                      read;
    logic                      record_write;
    logic                      record_read;
    logic                      v4_read;
    logic [RECORD_INDEX_W-1:0] record_index;
    lpm_record_t               record;
  } lane_t;

  // Token decode
  logic                             lpm_token;
  logic                             token_write;
  logic                             token_read;
  lpm_addr_t                        token_addr;
  lane_t                            lane_d;
  lane_t                            lane_q         [1:POS_RECORD];

  // Hardware init
  logic        [    LPM_INIT_W-1:0] init_count_q;
  logic                             init_active_q;

  // Next hops and token read data at the record position
  next_hop_t                        v4_next_hop;
  next_hop_t                        v6_next_hop;
  logic        [    POOL_ROW_W-1:0] v4_read_data;
  trie_entry_t                      v6_read_data;
  next_hop_t                        next_hop;

  // Record read
  logic                             record_req;
  logic                             record_write;
  logic        [RECORD_INDEX_W-1:0] record_addr;
  lpm_record_t                      record_wdata;
  lpm_record_t                      record_rdata;

  // Result
  logic                             result_valid_q;
  logic                             hit_q;
  logic                             read_valid_q;
  logic                             read_record_q;
  logic        [  TOKEN_DATA_W-1:0] read_data_q;

  // Decode tokens of this unit
  assign lpm_token = token_valid_i && (token_i.stage == stage_i) &&
      (token_i.op inside {TOK_LPM_WRITE, TOK_LPM_READ});
  assign token_write = lpm_token && (token_i.op == TOK_LPM_WRITE);
  assign token_read = lpm_token && (token_i.op == TOK_LPM_READ);
  assign token_addr = lpm_addr_t'(token_i.addr);

  // Clear every memory after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_count_q  <= '0;
      init_active_q <= 1'b1;
    end else if (init_active_q) begin
      init_count_q <= init_count_q + 1'b1;
      if (init_count_q == LPM_INIT_W'(LPM_INIT_CYCLES - 1)) begin
        init_active_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_active_q;

  // Look up the segment table or the trie
  dtx_lpm_v4 u_v4 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_i        (init_active_q),
      .init_index_i  (init_count_q),
      .lookup_valid_i(lookup_valid_i && !lookup_v6_i),
      .lookup_addr_i (lookup_addr_i[63:32]),
      .write_i       (token_write),
      .read_i        (token_read),
      .memory_i      (token_addr.memory),
      .index_i       (token_addr.index[POOL_ROW_INDEX_W-1:0]),
      .data_i        (token_i.data[POOL_ROW_W-1:0]),
      .next_hop_o    (v4_next_hop),
      .read_data_o   (v4_read_data)
  );

  dtx_lpm_v6 u_v6 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_i        (init_active_q),
      .init_index_i  (init_count_q),
      .lookup_valid_i(lookup_valid_i && lookup_v6_i),
      .lookup_addr_i (lookup_addr_i),
      .write_i       (token_write),
      .read_i        (token_read),
      .memory_i      (token_addr.memory),
      .index_i       (token_addr.index[TRIE_INDEX_W-1:0]),
      .data_i        (trie_entry_t'(token_i.data[TRIE_ENTRY_W-1:0])),
      .next_hop_o    (v6_next_hop),
      .read_data_o   (v6_read_data)
  );

  // Carry lookups and record tokens to the record position
  always_comb begin
    lane_d.lookup       = lookup_valid_i;
    lane_d.v6           = lookup_v6_i;
    lane_d.read         = token_read;
    lane_d.record_write = token_write && (token_addr.memory == LPM_MEM_RECORD);
    lane_d.record_read  = token_read && (token_addr.memory == LPM_MEM_RECORD);
    lane_d.v4_read      = token_read && (token_addr.memory inside {LPM_MEM_SEGMENT, LPM_MEM_POOL});
    lane_d.record_index = token_addr.index[RECORD_INDEX_W-1:0];
    lane_d.record       = lpm_record_t'(token_i.data[LPM_RECORD_W-1:0]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 1; p <= POS_RECORD; p++) begin
        lane_q[p] <= '0;
      end
    end else begin
      lane_q[1] <= lane_d;
      for (int p = 2; p <= POS_RECORD; p++) begin
        lane_q[p] <= lane_q[p-1];
      end
    end
  end

  // Read the record of the next hop, index 0 being no route
  assign next_hop = lane_q[POS_RECORD].v6 ? v6_next_hop : v4_next_hop;
  assign record_write = init_active_q || lane_q[POS_RECORD].record_write;
  assign record_req = record_write || lane_q[POS_RECORD].record_read ||
      (lane_q[POS_RECORD].lookup && (next_hop != '0));
  assign record_wdata = init_active_q ? '0 : lane_q[POS_RECORD].record;

  always_comb begin
    if (init_active_q) begin
      record_addr = init_count_q[RECORD_INDEX_W-1:0];
    end else if (lane_q[POS_RECORD].record_write || lane_q[POS_RECORD].record_read) begin
      record_addr = lane_q[POS_RECORD].record_index;
    end else begin
      record_addr = next_hop;
    end
  end

  dtx_ram_1p #(
      .WIDTH(LPM_RECORD_W),
      .DEPTH(LPM_RECORDS)
  ) u_record_ram (
      .clk_i  (clk_i),
      .req_i  (record_req),
      .write_i(record_write),
      .addr_i (record_addr),
      .wdata_i(record_wdata),
      .rdata_o(record_rdata)
  );

  // Register the result flags and the token read data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      hit_q          <= 1'b0;
      read_valid_q   <= 1'b0;
      read_record_q  <= 1'b0;
    end else begin
      result_valid_q <= lane_q[POS_RECORD].lookup;
      hit_q          <= lane_q[POS_RECORD].lookup && (next_hop != '0);
      read_valid_q   <= lane_q[POS_RECORD].read;
      read_record_q  <= lane_q[POS_RECORD].record_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lane_q[POS_RECORD].read) begin
      if (lane_q[POS_RECORD].v4_read) begin
        read_data_q <= TOKEN_DATA_W'(v4_read_data);
      end else begin
        read_data_q <= TOKEN_DATA_W'(v6_read_data);
      end
    end
  end

  // Drive the results
  always_comb begin
    result_valid_o = result_valid_q;
    hit_o          = hit_q;
    action_id_o    = hit_q ? record_rdata.action_id : '0;
    action_data_o  = hit_q ? record_rdata.action_data : '0;
    read_valid_o   = read_valid_q;
    read_data_o    = '0;
    if (read_valid_q) begin
      read_data_o = read_record_q ? TOKEN_DATA_W'(record_rdata) : read_data_q;
    end
  end

  // Formats fit a token and every memory clears within the init
  if (SEGMENT_ROW_W > TOKEN_DATA_W || POOL_ROW_W > TOKEN_DATA_W) begin : g_row_too_wide
    $error("LPM rows are wider than TOKEN_DATA_W");
  end
  if (POOL_ROWS > LPM_INIT_CYCLES || TRIE_LEVEL_DEPTH > LPM_INIT_CYCLES ||
      LPM_RECORDS > LPM_INIT_CYCLES) begin : g_init_too_short
    $error("LPM init does not cover every memory");
  end

  `DTX_ASSERT(lpm_one_slot_a, !(lookup_valid_i && token_valid_i))
  `DTX_ASSERT(lpm_idle_in_init_a, init_active_q |-> !lookup_valid_i && !lpm_token)
  `DTX_ASSERT_KNOWN(lpm_lookup_known_a, lookup_valid_i)
  `DTX_ASSERT_KNOWN(lpm_token_known_a, token_valid_i)
  `DTX_ASSERT_KNOWN(lpm_result_known_a, {result_valid_o, hit_o, read_valid_o})
  `DTX_ASSERT_KNOWN(lpm_action_known_a, hit_o ? {action_id_o, action_data_o} : '0)

endmodule
