// Parse state table, ternary side

`include "dtx_assert.svh"

module dtx_parse_state_table
  import dtx_pkg::*;
#(
    parameter int unsigned PORTS = NUM_ENGINES
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  cfg_write_t                                cfg_write_i,
    input  parse_key_t [PORTS-1:0]                    search_key_i,
    input  epoch_t     [PORTS-1:0]                    search_epoch_i,
    output logic       [PORTS-1:0]                    hit_o,
    output logic       [PORTS-1:0][PARSE_INDEX_W-1:0] index_o
);

  localparam int unsigned ENTRY_W = $bits(parse_tcam_entry_t);

  logic                                                                        write;
  parse_tcam_entry_t                                                           write_entry;
  logic              [      1:0][            PORTS-1:0][      PARSE_KEY_W-1:0] bank_key;
  logic              [      1:0][            PORTS-1:0][PARSE_TABLE_DEPTH-1:0] bank_match;
  logic              [PORTS-1:0][PARSE_TABLE_DEPTH-1:0]                        match;

  assign write       = cfg_write_i.valid && (cfg_write_i.target == CFG_PARSE_TCAM);
  assign write_entry = parse_tcam_entry_t'(cfg_write_i.data[ENTRY_W-1:0]);

  // Search only the bank of each packet's epoch
  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar p = 0; p < PORTS; p++) begin : g_port
      assign bank_key[b][p] = (search_epoch_i[p] == b[0]) ? search_key_i[p] : '0;
    end

    dtx_tcam #(
        .KEY_W(PARSE_KEY_W),
        .DEPTH(PARSE_TABLE_DEPTH),
        .PORTS(PORTS)
    ) u_tcam (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .write_i      (write && (cfg_write_i.bank == b[0])),
        .write_index_i(cfg_write_i.index[PARSE_INDEX_W-1:0]),
        .write_valid_i(write_entry.valid),
        .write_value_i(write_entry.value),
        .write_care_i (write_entry.care),
        .search_key_i (bank_key[b]),
        .match_o      (bank_match[b])
    );
  end

  // Encode the lowest matching entry
  for (genvar p = 0; p < PORTS; p++) begin : g_encode
    assign match[p] = search_epoch_i[p] ? bank_match[1][p] : bank_match[0][p];

    always_comb begin
      hit_o[p]   = |match[p];
      index_o[p] = '0;
      for (int i = PARSE_TABLE_DEPTH - 1; i >= 0; i--) begin
        if (match[p][i]) begin
          index_o[p] = PARSE_INDEX_W'(i);
        end
      end
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^{cfg_write_i.stage, cfg_write_i.index[CFG_INDEX_W-1:PARSE_INDEX_W],
                        cfg_write_i.data[CFG_DATA_W-1:ENTRY_W]};

  `DTX_ASSERT(state_write_index_a, write |-> (cfg_write_i.index < CFG_INDEX_W'(PARSE_TABLE_DEPTH)))

endmodule
