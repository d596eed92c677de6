// One-read one-write RAM wrapper

module dtx_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              read_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifdef DTX_ASAP7_MACROS

  // Arrays above this size go to register file macros, smaller ones stay in flip-flops
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned KINDS = 3;

  // Candidate macros: words, bits and area in square micrometres
  function automatic int unsigned macro_words(int unsigned kind);
    case (kind)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_bits(int unsigned kind);
    case (kind)
      0: return 64;
      1: return 64;
      default: return 46;
    endcase
  endfunction

  function automatic int unsigned macro_area(int unsigned kind);
    case (kind)
      0: return 275;
      1: return 229;
      default: return 82;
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

    always_ff @(posedge clk_i) begin
      if (write_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // A read of the address written in the same cycle returns the old word
    always_ff @(posedge clk_i) begin
      if (read_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end

  end

`ifdef DTX_ASAP7_MACROS

  if (USE_MACROS) begin : g_macros

    logic [TILE_ADDR_W-1:0] write_tile_addr;
    logic [TILE_ADDR_W-1:0] read_tile_addr;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] read_row_q;
    logic [ROW_BITS-1:0] row_wdata;
    logic [ROW_BITS-1:0] row_rdata[ROWS];

    // Split both addresses into macro row and word
    if (ROWS > 1) begin : g_rows
      assign write_tile_addr = waddr_i[TILE_ADDR_W-1:0];
      assign write_row = waddr_i[ADDR_W-1:TILE_ADDR_W];
      assign read_tile_addr = raddr_i[TILE_ADDR_W-1:0];
      assign read_row = raddr_i[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign write_tile_addr = TILE_ADDR_W'(waddr_i);
      assign write_row = '0;
      assign read_tile_addr = TILE_ADDR_W'(raddr_i);
      assign read_row = '0;
    end

    assign row_wdata = ROW_BITS'(wdata_i);

    // Keep the row of the last read, the macros hold their outputs between reads
    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_row_q <= read_row;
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
      logic write_enable;
      logic read_enable;
      assign write_enable = write_i && (write_row == ROW_W'(r));
      assign read_enable  = read_i && (read_row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (KIND == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (write_tile_addr),
              .wdata_in (row_wdata[c*TILE_BITS+:TILE_BITS]),
              .wmask_in ({TILE_BITS{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (read_tile_addr),
              .rdata_out(row_rdata[r][c*TILE_BITS+:TILE_BITS])
          );
        end else if (KIND == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (write_tile_addr),
              .wdata_in (row_wdata[c*TILE_BITS+:TILE_BITS]),
              .wmask_in ({TILE_BITS{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (read_tile_addr),
              .rdata_out(row_rdata[r][c*TILE_BITS+:TILE_BITS])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (write_tile_addr),
              .wdata_in (row_wdata[c*TILE_BITS+:TILE_BITS]),
              .wmask_in ({TILE_BITS{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (read_tile_addr),
              .rdata_out(row_rdata[r][c*TILE_BITS+:TILE_BITS])
          );
        end
      end
    end

  end

`endif

endmodule
