// TCAM storage wrapper

`include "dtx_assert.svh"

module dtx_tcam #(
    parameter  int unsigned KEY_W   = 72,
    parameter  int unsigned DEPTH   = 256,
    parameter  int unsigned PORTS   = 1,
    localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Entry write
    input  logic                          write_i,
    input  logic [INDEX_W-1:0]            write_index_i,
    input  logic                          write_valid_i,
    input  logic [  KEY_W-1:0]            write_value_i,
    input  logic [  KEY_W-1:0]            write_care_i,
    // Search ports, match vector in the same cycle
    input  logic [  PORTS-1:0][KEY_W-1:0] search_key_i,
    output logic [  PORTS-1:0][DEPTH-1:0] match_o
);

  // Each key bit is stored as the pair of values it accepts, so that a search compares a bit with
  // one select and no XOR. The arrays are packed and written entry by entry, which keeps synthesis
  // from inferring a memory with one read port per entry and search port.
  typedef struct packed {
    logic [KEY_W-1:0] one;
    logic [KEY_W-1:0] zero;
  } accept_t;

  logic    [DEPTH-1:0] valid_q;
  accept_t [DEPTH-1:0] accept_q;
  accept_t             write_accept;
  logic    [DEPTH-1:0] write_entry;

  // Decode the written entry
  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      write_entry[entry] = write_i && (write_index_i == INDEX_W'(entry));
    end
  end

  assign write_accept.one  = write_value_i | ~write_care_i;
  assign write_accept.zero = ~(write_value_i & write_care_i);

  // Clear valid bits at reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (write_entry[entry]) begin
          valid_q[entry] <= write_valid_i;
        end
      end
    end
  end

  // Store entries
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (write_entry[entry]) begin
        accept_q[entry] <= write_accept;
      end
    end
  end

  // Compare every entry on every port
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
      assign match_o[port][entry] = valid_q[entry] &&
          (((search_key_i[port] & accept_q[entry].one) |
            (~search_key_i[port] & accept_q[entry].zero)) == '1);
    end
  end

  `DTX_ASSERT_KNOWN(tcam_write_known_a, write_i)

endmodule
