// Parse action RAM, one replica per engine

`include "dtx_assert.svh"

module dtx_parse_action_table
  import dtx_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  cfg_write_t                        cfg_write_i,
    input  logic                              read_i,
    input  epoch_t                            read_bank_i,
    input  logic          [PARSE_INDEX_W-1:0] read_index_i,
    output parse_action_t                     action_o
);

  localparam int unsigned ACTION_W = $bits(parse_action_t);

  logic                       write;
  logic   [1:0]               request;
  logic   [1:0]               bank_write;
  logic   [1:0][ACTION_W-1:0] rdata;
  epoch_t                     read_bank_q;

  assign write = cfg_write_i.valid && (cfg_write_i.target == CFG_PARSE_ACTION);

  // Give a configuration write the port, the bank it targets holds no packet
  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign bank_write[b] = write && (cfg_write_i.bank == b[0]);
    assign request[b]    = bank_write[b] || (read_i && (read_bank_i == b[0]));

    dtx_ram_1p #(
        .WIDTH(ACTION_W),
        .DEPTH(PARSE_TABLE_DEPTH)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (request[b]),
        .write_i(bank_write[b]),
        .addr_i (bank_write[b] ? cfg_write_i.index[PARSE_INDEX_W-1:0] : read_index_i),
        .wdata_i(cfg_write_i.data[ACTION_W-1:0]),
        .rdata_o(rdata[b])
    );
  end

  // Select the bank read in the previous cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bank_q <= 1'b0;
    end else if (read_i) begin
      read_bank_q <= read_bank_i;
    end
  end

  assign action_o = parse_action_t'(rdata[read_bank_q]);

  logic unused_cfg;
  assign unused_cfg = ^{cfg_write_i.stage, cfg_write_i.index[CFG_INDEX_W-1:PARSE_INDEX_W],
                        cfg_write_i.data[CFG_DATA_W-1:ACTION_W]};

  `DTX_ASSERT(action_write_index_a, write |-> (cfg_write_i.index < CFG_INDEX_W'(PARSE_TABLE_DEPTH)))
  `DTX_ASSERT(action_read_write_bank_a, !(write && read_i && (read_bank_i == cfg_write_i.bank)))

endmodule
