// Output unit types

package dtx_output_pkg;

  import dtx_pkg::*;

  // Header buffer
  localparam int unsigned HDR_BANKS = 8;
  localparam int unsigned HDR_BANK_W = $clog2(HDR_BANKS);
  localparam int unsigned HDR_PTR_W = 8;
  localparam int unsigned HDR_LEN_W = HDR_OFFSET_W + 1;

  // Row and byte counts of one packet
  localparam int unsigned ROW_COUNT_W = PKT_LEN_W - 6 + 1;
  localparam int unsigned OUT_LEN_W = 16;
  localparam int unsigned SKIP_W = HDR_OFFSET_W - 6;

  typedef logic [ROW_COUNT_W-1:0] row_count_t;
  typedef logic [OUT_LEN_W-1:0] out_len_t;

  typedef enum logic [1:0] {
    DEST_STREAM = 2'd0,
    DEST_PUNT   = 2'd1,
    DEST_NONE   = 2'd2
  } dest_e;

  // One packet as the fetch and rejoin steps see it
  typedef struct packed {
    dest_e                 dest;
    logic                  out_channel;
    logic [HDR_PTR_W-1:0]  hdr_start;
    logic [HDR_LEN_W-1:0]  hdr_len;
    logic [HDR_ROWS_W-1:0] hdr_rows;
    logic [5:0]            row_offset;
    logic [SKIP_W-1:0]     skip_rows;
    row_count_t            pkt_rows;
    row_count_t            read_rows;
    row_count_t            words;
    logic                  flush;
    out_len_t              out_len;
    logic [31:0]           timestamp;
    seq_t                  seq;
    logic                  epoch;
    logic [7:0]            mirror_session;
    logic [7:0]            egress_queue;
    logic [7:0]            egress_port;
    reason_t               reason;
    logic                  drop;
    logic                  rx_error;
    logic [1:0]            src;
  } desc_t;

  // One output beat waiting for its stream
  typedef struct packed {
    dest_e                  dest;
    logic                   out_channel;
    logic                   last;
    logic [1:0]             src;
    tm_user_t               user;
    logic [BEAT_BYTES-1:0]  keep;
    logic [AXIS_DATA_W-1:0] data;
  } out_beat_t;

  // Return 64 bytes of a two-row pair starting at byte offset
  function automatic logic [AXIS_DATA_W-1:0] byte_window(logic [2*AXIS_DATA_W-1:0] pair,
                                                         logic [5:0] offset);
    // Only the low row of the shifted pair is returned
    /* verilator lint_off UNUSEDSIGNAL */
    logic [2*AXIS_DATA_W-1:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    shifted = pair >> {offset, 3'b000};
    return shifted[AXIS_DATA_W-1:0];
  endfunction

  // Return a mask of the first count bytes
  function automatic logic [BEAT_BYTES-1:0] byte_mask(logic [BEAT_BYTES_W-1:0] count);
    logic [BEAT_BYTES-1:0] mask;
    for (int i = 0; i < BEAT_BYTES; i++) begin
      mask[i] = (BEAT_BYTES_W'(i) < count);
    end
    return mask;
  endfunction

endpackage
