// Key crossbar

`include "dtx_assert.svh"

module dtx_key_xbar
  import dtx_pkg::*;
#(
    parameter logic [NUM_TABLE_KINDS-1:0] KINDS = 4'b0001
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  stage_t      stage_i,
    input  cfg_write_t  cfg_write_i,
    input  logic        valid_i,
    input  epoch_t      epoch_i,
    input  table_kind_e kind_i,
    input  phv_data_t   phv_i,
    input  meta_t       meta_i,
    output key_t        key_o
);

  localparam int unsigned SLICES = KEY_BYTES / XBAR_SLICE_SELECTS;
  localparam int unsigned KIND_W = $clog2(NUM_TABLE_KINDS);
  localparam int unsigned SLICE_W = $clog2(SLICES);

  typedef xbar_slice_t [SLICES-1:0] xbar_table_t;

  xbar_table_t                         select_q     [2][NUM_TABLE_KINDS];
  logic                                write_hit;
  logic        [      KIND_W-1:0]      write_kind;
  logic        [     SLICE_W-1:0]      write_slice;
  xbar_table_t                         table_select;
  logic        [XBAR_SOURCES-1:0][7:0] sources;
  key_t                                key_d;
  key_t                                key_q;

  // Decode configuration writes
  assign write_hit = cfg_write_i.valid && (cfg_write_i.target == CFG_XBAR) &&
      (cfg_write_i.stage == stage_i) && (cfg_write_i.index < CFG_INDEX_W'(SLICES * NUM_TABLE_KINDS));
  assign write_kind = cfg_write_i.index[SLICE_W+:KIND_W];
  assign write_slice = cfg_write_i.index[SLICE_W-1:0];

  // Hold selectors per bank and table kind
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar kind = 0; kind < NUM_TABLE_KINDS; kind++) begin : g_kind
      if (KINDS[kind]) begin : g_present
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            select_q[bank][kind] <= '0;
          end else if (write_hit && (cfg_write_i.bank == 1'(bank)) &&
                       (write_kind == KIND_W'(kind))) begin
            select_q[bank][kind][write_slice] <= cfg_write_i.data[$bits(xbar_slice_t)-1:0];
          end
        end
      end else begin : g_absent
        assign select_q[bank][kind] = '0;
      end
    end
  end

  // Select key bytes from the PHV and metadata
  always_comb begin
    sources = {meta_bytes(meta_i), phv_bytes(phv_i)};
    table_select = select_q[epoch_i][kind_i[KIND_W-1:0]];
    for (int i = 0; i < KEY_BYTES; i++) begin
      xbar_sel_t source;
      source = table_select[i/XBAR_SLICE_SELECTS][i%XBAR_SLICE_SELECTS];
      key_d[KEY_W-1-8*i-:8] = (source < XBAR_SEL_W'(XBAR_SOURCES)) ? sources[source] : 8'h00;
    end
  end

  // Register the key
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      key_q <= key_d;
    end
  end

  assign key_o = key_q;

  `DTX_ASSERT_KNOWN(XbarWriteKnown, cfg_write_i.valid)
  `DTX_ASSERT(XbarKindPresent,
              valid_i |-> (kind_i < 4'(NUM_TABLE_KINDS)) && KINDS[kind_i[KIND_W-1:0]])

endmodule
