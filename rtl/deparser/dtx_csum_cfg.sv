// Checksum configuration banks

`include "dtx_assert.svh"

module dtx_csum_cfg
  import dtx_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  cfg_write_t                           cfg_write_i,
    output csum_cfg_t  [1:0][NUM_CSUM_UNITS-1:0] cfg_o
);

  localparam int unsigned UNIT_W = $clog2(NUM_CSUM_UNITS);

  csum_cfg_t [1:0][NUM_CSUM_UNITS-1:0] cfg_q;
  logic write;
  csum_cfg_t write_data;

  // Decode CFG_CSUM writes
  assign write = cfg_write_i.valid && (cfg_write_i.target == CFG_CSUM) &&
      (cfg_write_i.index < CFG_INDEX_W'(NUM_CSUM_UNITS));
  assign write_data = csum_cfg_t'(cfg_write_i.data[$bits(csum_cfg_t)-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else if (write) begin
      cfg_q[cfg_write_i.bank][cfg_write_i.index[UNIT_W-1:0]] <= write_data;
    end
  end

  assign cfg_o = cfg_q;

  // Fields outside this target
  logic unused_write;
  assign unused_write = ^{cfg_write_i.stage, cfg_write_i.data[CFG_DATA_W-1:$bits(csum_cfg_t)]};

  `DTX_ASSERT_KNOWN(CsumCfgWriteKnown, cfg_write_i.valid)

endmodule
