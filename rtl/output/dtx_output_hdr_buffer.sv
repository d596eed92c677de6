// Header buffer of one source

`include "dtx_assert.svh"

module dtx_output_hdr_buffer
  import dtx_pkg::*;
  import dtx_output_pkg::*;
#(
    parameter int unsigned ROWS = 256,
    localparam int unsigned ROW_W = $clog2(ROWS),
    localparam int unsigned BANK_DEPTH = ROWS / HDR_BANKS,
    localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    // Whole header in one cycle, already spread over the banks
    input logic                                  write_i,
    input logic [HDR_BANKS-1:0]                  bank_write_i,
    input logic [HDR_BANKS-1:0][BANK_ADDR_W-1:0] bank_waddr_i,
    input logic [HDR_BANKS-1:0][AXIS_DATA_W-1:0] bank_wdata_i,

    // One row per cycle from a start row
    input  logic                   read_start_i,
    input  logic [      ROW_W-1:0] read_start_row_i,
    input  logic                   read_i,
    output logic [AXIS_DATA_W-1:0] read_data_o
);

  logic [HDR_BANKS-1:0][AXIS_DATA_W-1:0] bank_rdata;
  logic [HDR_BANK_W-1:0] read_next_bank_q;
  logic [HDR_BANKS-1:0][BANK_ADDR_W-1:0] read_first_addr;
  logic [HDR_BANKS-1:0][BANK_ADDR_W-1:0] read_addr_q;
  logic [HDR_BANK_W-1:0] read_bank_q;

  for (genvar bank = 0; bank < HDR_BANKS; bank++) begin : gen_bank
    dtx_ram_1r1w #(
        .WIDTH(AXIS_DATA_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .clk_i  (clk_i),
        .write_i(write_i && bank_write_i[bank]),
        .waddr_i(bank_waddr_i[bank]),
        .wdata_i(bank_wdata_i[bank]),
        .read_i (read_i && (read_next_bank_q == HDR_BANK_W'(bank))),
        .raddr_i(read_addr_q[bank]),
        .rdata_o(bank_rdata[bank])
    );
  end

  // Find the first header row that falls in each bank
  always_comb begin
    for (int bank = 0; bank < HDR_BANKS; bank++) begin
      logic [HDR_BANK_W-1:0] slot;
      slot = HDR_BANK_W'(bank) - read_start_row_i[HDR_BANK_W-1:0];
      read_first_addr[bank] = BANK_ADDR_W'((read_start_row_i + ROW_W'(slot)) >> HDR_BANK_W);
    end
  end

  // Keep a read address per bank. One shared row register would drive the address pins of
  // every macro in the buffer, which fails timing before buffering.
  for (genvar bank = 0; bank < HDR_BANKS; bank++) begin : gen_read_addr
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_addr_q[bank] <= '0;
      end else if (read_start_i) begin
        read_addr_q[bank] <= read_first_addr[bank];
      end else if (read_i && read_next_bank_q == HDR_BANK_W'(bank)) begin
        read_addr_q[bank] <= read_addr_q[bank] + 1'b1;
      end
    end
  end

  // Step through the banks and select the one read in the previous cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_next_bank_q <= '0;
      read_bank_q      <= '0;
    end else begin
      if (read_i) begin
        read_next_bank_q <= read_next_bank_q + 1'b1;
        read_bank_q      <= read_next_bank_q;
      end
      if (read_start_i) begin
        read_next_bank_q <= read_start_row_i[HDR_BANK_W-1:0];
      end
    end
  end

  assign read_data_o = bank_rdata[read_bank_q];

  if (ROWS < 2 * HDR_BANKS || ROWS > 2 ** HDR_PTR_W || (ROWS & (ROWS - 1)) != 0)
  begin : gen_rows_check
    $error("ROWS must be a power of two from 16 to 256");
  end

  `DTX_ASSERT(write_banks_known_a, write_i |-> !$isunknown(bank_write_i))

endmodule
