// Table configuration

`include "dtx_assert.svh"

module dtx_table_config
  import dtx_pkg::*;
#(
    parameter logic [NUM_TABLE_KINDS-1:0] KINDS = 4'b0001
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  stage_t      stage_i,
    input  cfg_write_t  cfg_write_i,
    input  epoch_t      epoch_i,
    input  table_kind_e kind_i,
    output table_cfg_t  cfg_o
);

  localparam int unsigned KIND_W = $clog2(NUM_TABLE_KINDS);

  table_cfg_t              config_q   [2][NUM_TABLE_KINDS];
  logic                    write_hit;
  logic       [KIND_W-1:0] write_kind;

  // Decode configuration writes
  assign write_hit = cfg_write_i.valid && (cfg_write_i.target == CFG_TABLE) &&
      (cfg_write_i.stage == stage_i) && (cfg_write_i.index < CFG_INDEX_W'(NUM_TABLE_KINDS));
  assign write_kind = cfg_write_i.index[KIND_W-1:0];

  // Hold one entry per bank and table kind
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar kind = 0; kind < NUM_TABLE_KINDS; kind++) begin : g_kind
      if (KINDS[kind]) begin : g_present
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            config_q[bank][kind] <= '0;
          end else if (write_hit && (cfg_write_i.bank == 1'(bank)) &&
                       (write_kind == KIND_W'(kind))) begin
            config_q[bank][kind] <= cfg_write_i.data[$bits(table_cfg_t)-1:0];
          end
        end
      end else begin : g_absent
        assign config_q[bank][kind] = '0;
      end
    end
  end

  // Read the entry of the packet's bank
  always_comb begin
    cfg_o = '0;
    if (kind_i < 4'(NUM_TABLE_KINDS)) begin
      cfg_o = config_q[epoch_i][kind_i[KIND_W-1:0]];
    end
  end

  `DTX_ASSERT_KNOWN(TableWriteKnown, cfg_write_i.valid)

endmodule
