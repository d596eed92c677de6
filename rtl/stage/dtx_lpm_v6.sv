// LPM IPv6 multibit trie

`include "dtx_assert.svh"

module dtx_lpm_v6
  import dtx_pkg::*;
  import dtx_lpm_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           init_i,
    input  logic        [  LPM_INIT_W-1:0] init_index_i,
    input  logic                           lookup_valid_i,
    input  logic        [            63:0] lookup_addr_i,
    input  logic                           write_i,
    input  logic                           read_i,
    input  lpm_memory_e                    memory_i,
    input  logic        [TRIE_INDEX_W-1:0] index_i,
    input  trie_entry_t                    data_i,
    output next_hop_t                      next_hop_o,
    output trie_entry_t                    read_data_o
);

  // Level L is read L - 1 cycles after the lookup, level 0 combinationally with it
  localparam int unsigned LAST = TRIE_LEVELS - 1;
  localparam int unsigned ADDR_W = TRIE_LEVELS * TRIE_STRIDE;

  typedef struct packed {
    logic              valid;
    logic              active;
    next_hop_t         next_hop;
    logic [ADDR_W-1:0] addr;
  } lane_t;

  typedef struct packed {
    logic                    write;
    logic                    read;
    lpm_memory_e             memory;
    logic [TRIE_INDEX_W-1:0] index;
    trie_entry_t             entry;
  } level_token_t;

  // Hold the root level in flip-flops and read it combinationally, so that the level 1 read
  // starts with the lookup and the record read still fits in LPM_RESULT_DELAY cycles
  trie_entry_t                    root_q      [TRIE_FANOUT];
  logic         [TRIE_STRIDE-1:0] root_select;
  logic                           root_write;

  // Lanes and tokens by cycle after the lookup
  lane_t                          lane        [     0:LAST];
  lane_t                          lane_q      [     1:LAST];
  level_token_t                   token       [     0:LAST];
  level_token_t                   token_q     [     1:LAST];
  trie_entry_t                    level_entry [     0:LAST];
  trie_entry_t                    level_rdata [     1:LAST];
  trie_entry_t                    read_data_q [     1:LAST];

  // Decode tokens at the lookup position
  always_comb begin
    token[0].write  = write_i;
    token[0].read   = read_i;
    token[0].memory = memory_i;
    token[0].index  = index_i;
    token[0].entry  = data_i;
    for (int r = 1; r <= LAST; r++) begin
      token[r] = token_q[r];
    end
  end

  // Write the root entry, read it for the lookup or a token
  assign root_write = token[0].write && (token[0].memory == LPM_MEM_TRIE0);
  assign root_select = (token[0].read && (token[0].memory == LPM_MEM_TRIE0)) ?
      token[0].index[TRIE_STRIDE-1:0] : lookup_addr_i[ADDR_W-1-:TRIE_STRIDE];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < TRIE_FANOUT; e++) begin
        root_q[e] <= '0;
      end
    end else if (root_write) begin
      root_q[token[0].index[TRIE_STRIDE-1:0]] <= token[0].entry;
    end
  end

  // Present the entry of each level in the cycle its data arrives
  always_comb begin
    lane[0].valid    = lookup_valid_i;
    lane[0].active   = 1'b1;
    lane[0].next_hop = '0;
    lane[0].addr     = lookup_addr_i;
    level_entry[0]   = root_q[root_select];
    for (int r = 1; r <= LAST; r++) begin
      lane[r]        = lane_q[r];
      level_entry[r] = level_rdata[r];
    end
  end

  // Read each level from the child index and the next address byte
  for (genvar level = 1; level <= LAST; level++) begin : g_level
    localparam int unsigned R = level - 1;

    logic                           own_token;
    logic                           lookup_req;
    logic                           req;
    logic                           write;
    logic        [TRIE_INDEX_W-1:0] addr;
    trie_entry_t                    wdata;

    assign own_token = (token[R].write || token[R].read) && (token[R].memory == trie_memory(
        3'(level)
    ));
    assign lookup_req = lane[R].valid && lane[R].active && (level_entry[R].child != '0);
    assign write = init_i || (token[R].write && own_token);
    assign req = write || own_token || lookup_req;
    assign wdata = init_i ? '0 : token[R].entry;

    always_comb begin
      if (init_i) begin
        addr = init_index_i;
      end else if (own_token) begin
        addr = token[R].index;
      end else begin
        addr = {level_entry[R].child, lane[R].addr[ADDR_W-1-TRIE_STRIDE*level-:TRIE_STRIDE]};
      end
    end

    dtx_ram_1p #(
        .WIDTH(TRIE_ENTRY_W),
        .DEPTH(TRIE_LEVEL_DEPTH)
    ) u_level_ram (
        .clk_i  (clk_i),
        .req_i  (req),
        .write_i(write),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(level_rdata[level])
    );
  end

  // Keep the next hop of the deepest level reached, which holds the best route by leaf pushing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 1; r <= LAST; r++) begin
        lane_q[r]  <= '0;
        token_q[r] <= '0;
      end
    end else begin
      for (int r = 1; r <= LAST; r++) begin
        lane_q[r].valid    <= lane[r-1].valid;
        lane_q[r].active   <= lane[r-1].active && (level_entry[r-1].child != '0);
        lane_q[r].next_hop <= lane[r-1].active ? level_entry[r-1].next_hop : lane[r-1].next_hop;
        lane_q[r].addr     <= lane[r-1].addr;
        token_q[r]         <= token[r-1];
      end
    end
  end

  assign next_hop_o = lane[LAST].active ? level_entry[LAST].next_hop : lane[LAST].next_hop;

  // Carry token read data to the last level
  always_ff @(posedge clk_i) begin
    read_data_q[1] <= (token[0].read && (token[0].memory == LPM_MEM_TRIE0)) ? level_entry[0] : '0;
    for (int r = 2; r <= LAST; r++) begin
      read_data_q[r] <= (token[r-1].read && (token[r-1].memory == trie_memory(3'(r - 1)))) ?
          level_entry[r-1] : read_data_q[r-1];
    end
  end

  assign read_data_o = (token[LAST].read && (token[LAST].memory == trie_memory(
      3'(LAST)
  ))) ? level_entry[LAST] : read_data_q[LAST];

  `DTX_ASSERT(lpm_v6_one_slot_a, !(lookup_valid_i && (write_i || read_i)))
  `DTX_ASSERT_KNOWN(lpm_v6_next_hop_known_a, lane[LAST].valid ? next_hop_o : '0)

endmodule
