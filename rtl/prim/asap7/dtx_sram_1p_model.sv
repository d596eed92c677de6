// One-port SRAM macro model

module dtx_sram_1p_model #(
    parameter  int unsigned WORDS  = 256,
    parameter  int unsigned BITS   = 64,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [  BITS-1:0] wd_in,
    output logic [  BITS-1:0] rd_out
);

  logic [BITS-1:0] mem_q[WORDS];

  // Write, or read with one cycle of latency
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
  end

  // Hold the output on write and idle cycles, as the wrapper expects
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem_q[addr_in];
    end
  end

endmodule
