// LPM IPv4 segment table and next-hop pool

`include "dtx_assert.svh"

module dtx_lpm_v4
  import dtx_pkg::*;
  import dtx_lpm_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               init_i,
    input  logic        [      LPM_INIT_W-1:0] init_index_i,
    input  logic                               lookup_valid_i,
    input  logic        [                31:0] lookup_addr_i,
    input  logic                               write_i,
    input  logic                               read_i,
    input  lpm_memory_e                        memory_i,
    input  logic        [POOL_ROW_INDEX_W-1:0] index_i,
    input  logic        [      POOL_ROW_W-1:0] data_i,
    output next_hop_t                          next_hop_o,
    output logic        [      POOL_ROW_W-1:0] read_data_o
);

  // Cycles after the lookup at which the next hop is known and the record is read
  localparam int unsigned POS_HOP = 2;
  localparam int unsigned POS_RECORD = LPM_RESULT_DELAY - 1;

  typedef struct packed {
    logic                        valid;
    logic [SEGMENT_COLUMN_W-1:0] column;
    logic [SEGMENT_BITS-1:0]     offset;
  } segment_lane_t;

  typedef struct packed {
    logic                     valid;
    logic                     is_pointer;
    next_hop_t                next_hop;
    logic [POOL_COLUMN_W-1:0] column;
  } pool_lane_t;

  typedef struct packed {
    logic                        write;
    logic                        read;
    logic [POOL_ROW_INDEX_W-1:0] row;
    pool_row_t                   row_data;
  } pool_token_t;

  // Segment read
  logic                                     segment_token;
  logic                                     segment_req;
  logic                                     segment_write;
  logic           [SEGMENT_ROW_INDEX_W-1:0] segment_addr;
  segment_row_t                             segment_wdata;
  segment_row_t                             segment_rdata;
  segment_lane_t                            segment_lane_q;
  logic                                     segment_read_q;
  logic                                     segment_read_q2;
  segment_entry_t                           entry;

  // Pool read
  pool_token_t                              pool_token_d;
  pool_token_t                              pool_token_q;
  logic           [       POOL_INDEX_W-1:0] pool_index;
  logic           [       POOL_INDEX_W-1:0] offset_mask;
  logic           [       POOL_INDEX_W-1:0] offset;
  logic                                     pool_req;
  logic                                     pool_write;
  logic           [   POOL_ROW_INDEX_W-1:0] pool_addr;
  pool_row_t                                pool_wdata;
  pool_row_t                                pool_rdata;
  pool_lane_t                               pool_lane_d;
  pool_lane_t                               pool_lane_q;
  logic                                     pool_read_q;

  // Next hop and read data towards the record position
  next_hop_t                                hop_d;
  next_hop_t                                hop_q           [POS_HOP+1:POS_RECORD];
  logic           [         POOL_ROW_W-1:0] read_data_d;
  logic           [         POOL_ROW_W-1:0] read_data_q     [POS_HOP+1:POS_RECORD];
  logic           [         POOL_ROW_W-1:0] segment_data_q;

  // Read or write the segment row at the lookup position
  assign segment_token = (write_i || read_i) && (memory_i == LPM_MEM_SEGMENT);
  assign segment_write = init_i || (write_i && (memory_i == LPM_MEM_SEGMENT));
  assign segment_req   = segment_write || segment_token || lookup_valid_i;
  assign segment_wdata = init_i ? '0 : segment_row_t'(data_i[SEGMENT_ROW_W-1:0]);

  always_comb begin
    if (init_i) begin
      segment_addr = init_index_i;
    end else if (segment_token) begin
      segment_addr = index_i;
    end else begin
      segment_addr = lookup_addr_i[31-:SEGMENT_ROW_INDEX_W];
    end
  end

  dtx_ram_1p #(
      .WIDTH(SEGMENT_ROW_W),
      .DEPTH(SEGMENT_ROWS)
  ) u_segment_ram (
      .clk_i  (clk_i),
      .req_i  (segment_req),
      .write_i(segment_write),
      .addr_i (segment_addr),
      .wdata_i(segment_wdata),
      .rdata_o(segment_rdata)
  );

  // Carry pool tokens one position
  always_comb begin
    pool_token_d.write    = write_i && (memory_i == LPM_MEM_POOL);
    pool_token_d.read     = read_i && (memory_i == LPM_MEM_POOL);
    pool_token_d.row      = index_i;
    pool_token_d.row_data = pool_row_t'(data_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      segment_lane_q <= '0;
      segment_read_q <= 1'b0;
      pool_token_q   <= '0;
    end else begin
      segment_lane_q.valid  <= lookup_valid_i;
      segment_lane_q.column <= lookup_addr_i[SEGMENT_BITS+:SEGMENT_COLUMN_W];
      segment_lane_q.offset <= lookup_addr_i[SEGMENT_BITS-1:0];
      segment_read_q        <= read_i && (memory_i == LPM_MEM_SEGMENT);
      pool_token_q          <= pool_token_d;
    end
  end

  // Replace the low k bits of the block base with the top k bits of the offset, which needs no
  // adder because arrays are aligned to their own size
  assign entry = segment_rdata[segment_lane_q.column];

  always_comb begin
    for (int i = 0; i < POOL_INDEX_W; i++) begin
      offset_mask[i] = (i < SEGMENT_BITS) && (OFFSET_LENGTH_W'(i) <= entry.pointer.offset_length_m1);
    end
    offset = POOL_INDEX_W'(segment_lane_q.offset >> (~entry.pointer.offset_length_m1));
    pool_index = ({entry.pointer.block, {(POOL_INDEX_W - POOL_BLOCK_W) {1'b0}}} & ~offset_mask) |
        offset;
  end

  // Read or write the pool row
  assign pool_write = init_i || pool_token_q.write;
  assign pool_req = pool_write || pool_token_q.read ||
      (segment_lane_q.valid && entry.pointer.is_pointer);
  assign pool_wdata = init_i ? '0 : pool_token_q.row_data;

  always_comb begin
    if (init_i) begin
      pool_addr = init_index_i;
    end else if (pool_token_q.write || pool_token_q.read) begin
      pool_addr = pool_token_q.row;
    end else begin
      pool_addr = pool_index[POOL_INDEX_W-1-:POOL_ROW_INDEX_W];
    end
  end

  dtx_ram_1p #(
      .WIDTH(POOL_ROW_W),
      .DEPTH(POOL_ROWS)
  ) u_pool_ram (
      .clk_i  (clk_i),
      .req_i  (pool_req),
      .write_i(pool_write),
      .addr_i (pool_addr),
      .wdata_i(pool_wdata),
      .rdata_o(pool_rdata)
  );

  always_comb begin
    pool_lane_d.valid      = segment_lane_q.valid;
    pool_lane_d.is_pointer = entry.pointer.is_pointer;
    pool_lane_d.next_hop   = entry.hop.next_hop;
    pool_lane_d.column     = pool_index[POOL_COLUMN_W-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_lane_q     <= '0;
      pool_read_q     <= 1'b0;
      segment_read_q2 <= 1'b0;
    end else begin
      pool_lane_q     <= pool_lane_d;
      pool_read_q     <= pool_token_q.read;
      segment_read_q2 <= segment_read_q;
    end
  end

  // Hold a segment row read by a token until the pool position has passed
  always_ff @(posedge clk_i) begin
    if (segment_read_q) begin
      segment_data_q <= POOL_ROW_W'(segment_rdata);
    end
  end

  // Take the next hop from the pool or from the segment entry
  always_comb begin
    hop_d = '0;
    if (pool_lane_q.valid) begin
      hop_d = pool_lane_q.is_pointer ? pool_rdata[pool_lane_q.column] : pool_lane_q.next_hop;
    end
    read_data_d = '0;
    if (pool_read_q) begin
      read_data_d = pool_rdata;
    end else if (segment_read_q2) begin
      read_data_d = segment_data_q;
    end
  end

  // Delay the next hop and read data to the record position
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = POS_HOP + 1; p <= POS_RECORD; p++) begin
        hop_q[p] <= '0;
      end
    end else begin
      hop_q[POS_HOP+1] <= hop_d;
      for (int p = POS_HOP + 2; p <= POS_RECORD; p++) begin
        hop_q[p] <= hop_q[p-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    read_data_q[POS_HOP+1] <= read_data_d;
    for (int p = POS_HOP + 2; p <= POS_RECORD; p++) begin
      read_data_q[p] <= read_data_q[p-1];
    end
  end

  assign next_hop_o  = hop_q[POS_RECORD];
  assign read_data_o = read_data_q[POS_RECORD];

  `DTX_ASSERT_KNOWN(lpm_v4_next_hop_known_a, hop_q[POS_RECORD])
  `DTX_ASSERT(lpm_v4_one_slot_a, !(lookup_valid_i && (write_i || read_i)))
  `DTX_ASSERT(lpm_v4_pool_one_user_a,
              !(segment_lane_q.valid && (pool_token_q.write || pool_token_q.read)))

endmodule
