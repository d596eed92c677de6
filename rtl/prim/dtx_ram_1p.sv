// One-port RAM wrapper

module dtx_ram_1p #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifdef DTX_ASAP7_MACROS

  // Arrays above this size go to SRAM macros, smaller ones stay in flip-flops
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned KINDS = 6;

  // Candidate macros: words, bits and area in square micrometres
  function automatic int unsigned macro_words(int unsigned kind);
    case (kind)
      0: return 256;
      1: return 2048;
      2: return 64;
      3: return 128;
      4: return 256;
      default: return 256;
    endcase
  endfunction

  function automatic int unsigned macro_bits(int unsigned kind);
    case (kind)
      0: return 256;
      1: return 39;
      2: return 256;
      3: return 64;
      4: return 128;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_area(int unsigned kind);
    case (kind)
      0: return 2752;
      1: return 3354;
      2: return 1517;
      3: return 344;
      4: return 1376;
      default: return 688;
    endcase
  endfunction

  // Pick the candidate whose tiling has the least macro area
  function automatic int unsigned best_kind();
    int unsigned best = 0;
    int unsigned best_cost = 32'hffff_ffff;
    for (int unsigned kind = 0; kind < KINDS; kind++) begin
      int unsigned columns = (WIDTH + macro_bits(kind) - 1) / macro_bits(kind);
      int unsigned rows = (DEPTH + macro_words(kind) - 1) / macro_words(kind);
      int unsigned cost = columns * rows * macro_area(kind);
      if (cost < best_cost) begin
        best = kind;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam bit USE_MACROS = (WIDTH * DEPTH > FLOP_MAX_BITS);
  localparam int unsigned KIND = best_kind();
  localparam int unsigned TILE_WORDS = macro_words(KIND);
  localparam int unsigned TILE_BITS = macro_bits(KIND);
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_WORDS);
  localparam int unsigned COLUMNS = (WIDTH + TILE_BITS - 1) / TILE_BITS;
  localparam int unsigned ROWS = (DEPTH + TILE_WORDS - 1) / TILE_WORDS;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned ROW_BITS = COLUMNS * TILE_BITS;

`else

  localparam bit USE_MACROS = 1'b0;

`endif

  if (!USE_MACROS) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];

    // Write, or read with one cycle of latency
    always_ff @(posedge clk_i) begin
      if (req_i && write_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !write_i) begin
        rdata_o <= mem_q[addr_i];
      end
    end

  end

`ifdef DTX_ASAP7_MACROS

  if (USE_MACROS) begin : g_macros

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] read_row_q;
    logic [ROW_BITS-1:0] row_wdata;
    logic [ROW_BITS-1:0] row_rdata[ROWS];

    // Split the address into macro row and word
    if (ROWS > 1) begin : g_rows
      assign tile_addr = addr_i[TILE_ADDR_W-1:0];
      assign row = addr_i[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign tile_addr = TILE_ADDR_W'(addr_i);
      assign row = '0;
    end

    assign row_wdata = ROW_BITS'(wdata_i);

    // Keep the row of the last read, the macros hold their outputs between reads
    always_ff @(posedge clk_i) begin
      if (req_i && !write_i) begin
        read_row_q <= row;
      end
    end

    /* verilator lint_off UNUSEDSIGNAL */
    // The top row and the padding columns are only partly used
    logic [ROW_BITS-1:0] selected_rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    assign selected_rdata = row_rdata[read_row_q];
    assign rdata_o = selected_rdata[WIDTH-1:0];

    // Tile the array by width and depth
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic enable;
      assign enable = req_i && (row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (KIND == 0) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (write_i),
              .addr_in(tile_addr),
              .wd_in  (row_wdata[c*TILE_BITS+:TILE_BITS]),
              .rd_out (row_rdata[r][c*TILE_BITS+:TILE_BITS])
          );
        end else if (KIND == 1) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (write_i),
              .addr_in(tile_addr),
              .wd_in  (row_wdata[c*TILE_BITS+:TILE_BITS]),
              .rd_out (row_rdata[r][c*TILE_BITS+:TILE_BITS])
          );
        end else if (KIND == 2) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (write_i),
              .addr_in(tile_addr),
              .wd_in  (row_wdata[c*TILE_BITS+:TILE_BITS]),
              .rd_out (row_rdata[r][c*TILE_BITS+:TILE_BITS])
          );
        end else if (KIND == 3) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (write_i),
              .addr_in(tile_addr),
              .wd_in  (row_wdata[c*TILE_BITS+:TILE_BITS]),
              .rd_out (row_rdata[r][c*TILE_BITS+:TILE_BITS])
          );
        end else if (KIND == 4) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (write_i),
              .addr_in(tile_addr),
              .wd_in  (row_wdata[c*TILE_BITS+:TILE_BITS]),
              .rd_out (row_rdata[r][c*TILE_BITS+:TILE_BITS])
          );
        end else begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (write_i),
              .addr_in(tile_addr),
              .wd_in  (row_wdata[c*TILE_BITS+:TILE_BITS]),
              .rd_out (row_rdata[r][c*TILE_BITS+:TILE_BITS])
          );
        end
      end
    end

  end

`endif

endmodule
