// One-read one-write RAM wrapper

module dtx_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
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

endmodule
