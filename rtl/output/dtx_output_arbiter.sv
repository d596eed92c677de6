// Packet arbiter for one output stream

`include "dtx_assert.svh"

module dtx_output_arbiter #(
    parameter  int unsigned INPUTS = 2,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned SEL_W  = (INPUTS > 1) ? $clog2(INPUTS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [INPUTS-1:0]            valid_i,
    input  logic [INPUTS-1:0]            last_i,
    input  logic [INPUTS-1:0][WIDTH-1:0] data_i,
    output logic [INPUTS-1:0]            pop_o,

    output logic             valid_o,
    output logic [WIDTH-1:0] data_o,
    output logic             last_o,
    input  logic             ready_i
);

  logic locked_q;
  logic [SEL_W-1:0] grant_q;
  logic [SEL_W-1:0] priority_q;
  logic [SEL_W-1:0] pick;
  logic [SEL_W-1:0] select;
  logic handshake;

  // Pick round-robin from the input after the last winner
  always_comb begin
    pick = priority_q;
    for (int offset = INPUTS - 1; offset >= 0; offset--) begin
      int unsigned index;
      index = 32'(priority_q) + 32'(offset);
      if (index >= INPUTS) begin
        index = index - INPUTS;
      end
      if (valid_i[index]) begin
        pick = SEL_W'(index);
      end
    end
  end

  assign select = locked_q ? grant_q : pick;
  assign valid_o = valid_i[select];
  assign data_o = data_i[select];
  assign last_o = last_i[select];
  assign handshake = valid_o && ready_i;

  always_comb begin
    pop_o = '0;
    pop_o[select] = handshake;
  end

  // Hold the grant from the first offered beat to the last accepted one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q   <= 1'b0;
      grant_q    <= '0;
      priority_q <= '0;
    end else begin
      grant_q <= select;
      if (valid_o) begin
        locked_q <= !(ready_i && last_o);
      end
      if (handshake && last_o) begin
        priority_q <= (32'(select) == INPUTS - 1) ? '0 : select + 1'b1;
      end
    end
  end

  `DTX_ASSERT_STABLE(output_stable_a, valid_o, ready_i, {data_o, last_o})
  `DTX_ASSERT(grant_held_a, locked_q |-> (select == grant_q))

endmodule
