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

  localparam int unsigned LEVELS = PARSE_INDEX_W;

  logic                                                      write;
  parse_tcam_entry_t                                         write_entry;
  logic              [1:0][PORTS-1:0][PARSE_TABLE_DEPTH-1:0] bank_match;

  assign write       = cfg_write_i.valid && (cfg_write_i.target == CFG_PARSE_TCAM);
  assign write_entry = parse_tcam_entry_t'(cfg_write_i.data[ENTRY_W-1:0]);

  // Search both banks with the same key, the epoch picks one match vector afterwards
  for (genvar b = 0; b < 2; b++) begin : g_bank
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
        .search_key_i (search_key_i),
        .match_o      (bank_match[b])
    );
  end

  // Encode the lowest matching entry with a tree of pairs, the lower one winning, and give index
  // zero on a miss. Each level overwrites the front of the vectors in place, because node n only
  // reads nodes 2n and 2n+1.
  for (genvar p = 0; p < PORTS; p++) begin : g_encode
    logic [PARSE_TABLE_DEPTH-1:0]                    node_hit;
    logic [PARSE_TABLE_DEPTH-1:0][PARSE_INDEX_W-1:0] node_index;

    always_comb begin
      node_hit   = search_epoch_i[p] ? bank_match[1][p] : bank_match[0][p];
      node_index = '0;
      for (int l = 0; l < LEVELS; l++) begin
        for (int n = 0; n < (PARSE_TABLE_DEPTH >> (l + 1)); n++) begin
          node_index[n]    = node_hit[2*n] ? node_index[2*n] : node_index[2*n+1];
          node_index[n][l] = !node_hit[2*n] && node_hit[2*n+1];
          node_hit[n]      = node_hit[2*n] || node_hit[2*n+1];
        end
      end
    end

    assign hit_o[p]   = node_hit[0];
    assign index_o[p] = node_index[0];
  end

  logic unused_cfg;
  assign unused_cfg = ^{cfg_write_i.stage, cfg_write_i.index[CFG_INDEX_W-1:PARSE_INDEX_W],
                        cfg_write_i.data[CFG_DATA_W-1:ENTRY_W]};

  `DTX_ASSERT(state_write_index_a, write |-> (cfg_write_i.index < CFG_INDEX_W'(PARSE_TABLE_DEPTH)))

endmodule
