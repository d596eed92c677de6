// Ternary and LPM table formats

package dtx_lpm_pkg;

  import dtx_pkg::*;

  // Ternary table
  localparam int unsigned TERNARY_DEPTH = 512;
  localparam int unsigned TERNARY_INDEX_W = $clog2(TERNARY_DEPTH);
  localparam int unsigned TERNARY_KEY_W = 160;
  localparam int unsigned TERNARY_LATENCY = 3;
  localparam int unsigned TERNARY_INIT_CYCLES = TERNARY_DEPTH;

  typedef logic [TERNARY_KEY_W-1:0] ternary_key_t;
  typedef logic [TERNARY_INDEX_W-1:0] ternary_index_t;

  // A care bit of 1 compares, epoch_mask bit e makes the entry live in epoch e
  typedef struct packed {
    logic         valid;
    logic [1:0]   epoch_mask;
    action_id_t   action_id;
    action_data_t action_data;
    ternary_key_t value;
    ternary_key_t care;
  } ternary_entry_t;

  localparam int unsigned TERNARY_ENTRY_W = $bits(ternary_entry_t);

  // LPM result, counted in cycles after the lookup
  localparam int unsigned LPM_RESULT_DELAY = 8;

  // Next-hop records, index 0 means no route
  localparam int unsigned LPM_RECORDS = 4096;
  localparam int unsigned NEXT_HOP_W = $clog2(LPM_RECORDS);

  typedef logic [NEXT_HOP_W-1:0] next_hop_t;

  typedef struct packed {
    action_id_t   action_id;
    action_data_t action_data;
  } lpm_record_t;

  localparam int unsigned LPM_RECORD_W = $bits(lpm_record_t);

  // IPv4 segment table, 64K entries in rows of eight
  localparam int unsigned SEGMENT_BITS = 16;
  localparam int unsigned SEGMENT_ENTRIES = 2 ** SEGMENT_BITS;
  localparam int unsigned SEGMENT_ROW_ENTRIES = 8;
  localparam int unsigned SEGMENT_ROWS = SEGMENT_ENTRIES / SEGMENT_ROW_ENTRIES;
  localparam int unsigned SEGMENT_ROW_INDEX_W = $clog2(SEGMENT_ROWS);
  localparam int unsigned SEGMENT_COLUMN_W = $clog2(SEGMENT_ROW_ENTRIES);

  // IPv4 next-hop pool in rows of 32, arrays start on 128-entry blocks
  localparam int unsigned POOL_ENTRIES = 262144;
  localparam int unsigned POOL_INDEX_W = $clog2(POOL_ENTRIES);
  localparam int unsigned POOL_ROW_ENTRIES = 32;
  localparam int unsigned POOL_ROWS = POOL_ENTRIES / POOL_ROW_ENTRIES;
  localparam int unsigned POOL_ROW_INDEX_W = $clog2(POOL_ROWS);
  localparam int unsigned POOL_COLUMN_W = $clog2(POOL_ROW_ENTRIES);
  localparam int unsigned POOL_BLOCK_W = 11;
  localparam int unsigned POOL_BLOCK_ENTRIES = POOL_ENTRIES / (2 ** POOL_BLOCK_W);
  localparam int unsigned OFFSET_LENGTH_W = 4;

  // A segment entry holds a next hop, or a pool block and offset length k stored as k - 1
  typedef struct packed {
    logic                       is_pointer;
    logic [OFFSET_LENGTH_W-1:0] offset_length_m1;
    logic [POOL_BLOCK_W-1:0]    block;
  } segment_pointer_t;

  typedef struct packed {
    logic                               is_pointer;
    logic [SEGMENT_BITS-NEXT_HOP_W-2:0] reserved;
    next_hop_t                          next_hop;
  } segment_hop_t;

  typedef union packed {
    segment_pointer_t pointer;
    segment_hop_t     hop;
  } segment_entry_t;

  typedef segment_entry_t [SEGMENT_ROW_ENTRIES-1:0] segment_row_t;
  typedef next_hop_t [POOL_ROW_ENTRIES-1:0] pool_row_t;

  localparam int unsigned SEGMENT_ROW_W = $bits(segment_row_t);
  localparam int unsigned POOL_ROW_W = $bits(pool_row_t);

  // IPv6 multibit trie, eight levels of 8-bit strides, child 0 means no child
  localparam int unsigned TRIE_LEVELS = 8;
  localparam int unsigned TRIE_STRIDE = 8;
  localparam int unsigned TRIE_FANOUT = 2 ** TRIE_STRIDE;
  localparam int unsigned TRIE_NODES = 32;
  localparam int unsigned TRIE_NODE_W = $clog2(TRIE_NODES);
  localparam int unsigned TRIE_LEVEL_DEPTH = TRIE_NODES * TRIE_FANOUT;
  localparam int unsigned TRIE_INDEX_W = $clog2(TRIE_LEVEL_DEPTH);

  typedef logic [TRIE_NODE_W-1:0] trie_node_t;

  typedef struct packed {
    trie_node_t child;
    next_hop_t  next_hop;
  } trie_entry_t;

  localparam int unsigned TRIE_ENTRY_W = $bits(trie_entry_t);

  // Token address: memory select and index
  localparam int unsigned LPM_INDEX_W = 20;

  typedef enum logic [3:0] {
    LPM_MEM_SEGMENT = 4'd0,
    LPM_MEM_POOL    = 4'd1,
    LPM_MEM_RECORD  = 4'd2,
    LPM_MEM_TRIE0   = 4'd8,
    LPM_MEM_TRIE1   = 4'd9,
    LPM_MEM_TRIE2   = 4'd10,
    LPM_MEM_TRIE3   = 4'd11,
    LPM_MEM_TRIE4   = 4'd12,
    LPM_MEM_TRIE5   = 4'd13,
    LPM_MEM_TRIE6   = 4'd14,
    LPM_MEM_TRIE7   = 4'd15
  } lpm_memory_e;

  typedef struct packed {
    lpm_memory_e            memory;
    logic [LPM_INDEX_W-1:0] index;
  } lpm_addr_t;

  // Every memory is cleared in parallel, one row or entry per cycle
  localparam int unsigned LPM_INIT_CYCLES = SEGMENT_ROWS;
  localparam int unsigned LPM_INIT_W = $clog2(LPM_INIT_CYCLES);

  // Return the trie memory select of a level
  function automatic lpm_memory_e trie_memory(logic [2:0] level);
    return lpm_memory_e'({1'b1, level});
  endfunction

endpackage
