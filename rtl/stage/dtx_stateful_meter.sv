// Two-rate three-color meters

`include "dtx_assert.svh"

module dtx_stateful_meter
  import dtx_stateful_pkg::*;
#(
    parameter  int unsigned ENTRIES = SF_METER_ENTRIES,
    localparam int unsigned INDEX_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          init_i,
    input  logic         [   INDEX_W-1:0] init_index_i,
    input  logic                          lookup_i,
    input  logic                          token_write_i,
    input  logic                          token_read_i,
    input  logic         [   INDEX_W-1:0] index_i,
    input  meter_entry_t                  token_entry_i,
    input  logic                          execute_i,
    input  logic                          aware_i,
    input  logic         [           1:0] color_i,
    input  logic         [SF_BYTES_W-1:0] bytes_i,
    input  meter_time_t                   time_i,
    output meter_color_e                  color_o,
    output meter_entry_t                  entry_o
);

  // Position 8 registers
  logic                           slot8_q;
  logic                           lookup8_q;
  logic                           write8_q;
  logic          [   INDEX_W-1:0] index8_q;
  meter_entry_t                   token_entry8_q;
  logic                           forward8_token_q;
  logic                           forward8_older_q;
  logic                           forward9_pending_q;

  // Position 9 registers
  logic                           execute9_q;
  logic                           write9_q;
  logic          [   INDEX_W-1:0] index9_q;
  meter_entry_t                   entry9_q;
  meter_refill_t                  refill_c9_q;
  meter_refill_t                  refill_p9_q;
  logic                           aware9_q;
  logic          [           1:0] color9_q;
  logic          [SF_BYTES_W-1:0] bytes9_q;
  meter_time_t                    time9_q;
  logic                           forward9_q;

  // Position 10 registers
  logic                           writer10_q;
  logic                           execute10_q;
  logic          [   INDEX_W-1:0] index10_q;
  meter_entry_t                   entry10_q;

  // Read at position 7
  meter_entry_t                   ram_rdata;
  logic                           ram_write;
  logic          [   INDEX_W-1:0] ram_waddr;
  meter_entry_t                   ram_wdata;

  dtx_ram_1r1w #(
      .WIDTH(METER_ENTRY_W),
      .DEPTH(ENTRIES)
  ) u_ram (
      .clk_i  (clk_i),
      .write_i(ram_write),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .read_i (lookup_i || token_read_i),
      .raddr_i(index_i),
      .rdata_o(ram_rdata)
  );

  // Select forwarding sources one cycle early
  logic writer9;
  logic forward8_token_d;
  logic forward8_older_d;
  logic forward9_pending_d;

  assign writer9 = execute9_q || write9_q;
  assign forward8_token_d = write8_q && (index8_q == index_i);
  assign forward8_older_d = writer9 && (index9_q == index_i);
  assign forward9_pending_d = lookup8_q && execute_i && (index8_q == index_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot8_q            <= 1'b0;
      lookup8_q          <= 1'b0;
      write8_q           <= 1'b0;
      forward8_token_q   <= 1'b0;
      forward8_older_q   <= 1'b0;
      forward9_pending_q <= 1'b0;
    end else begin
      slot8_q            <= lookup_i || token_write_i || token_read_i;
      lookup8_q          <= lookup_i;
      write8_q           <= token_write_i;
      forward8_token_q   <= forward8_token_d;
      forward8_older_q   <= forward8_older_d;
      forward9_pending_q <= forward9_pending_d;
    end
  end

  always_ff @(posedge clk_i) begin
    index8_q       <= index_i;
    token_entry8_q <= token_entry_i;
  end

  // Pick the entry before this slot and compute both refills
  meter_entry_t base8;
  meter_time_t  elapsed8;
  logic         execute8;

  always_comb begin
    if (forward8_token_q) begin
      base8 = entry9_q;
    end else if (forward8_older_q) begin
      base8 = entry10_q;
    end else begin
      base8 = ram_rdata;
    end
  end

  assign elapsed8 = time_i - base8.last;
  assign execute8 = lookup8_q && execute_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      execute9_q <= 1'b0;
      write9_q   <= 1'b0;
      forward9_q <= 1'b0;
    end else begin
      execute9_q <= execute8;
      write9_q   <= write8_q;
      forward9_q <= forward9_pending_q;
    end
  end

  always_ff @(posedge clk_i) begin
    index9_q    <= index8_q;
    entry9_q    <= write8_q ? token_entry8_q : base8;
    refill_c9_q <= meter_refill(base8.cir, elapsed8);
    refill_p9_q <= meter_refill(base8.pir, elapsed8);
    aware9_q    <= aware_i;
    color9_q    <= color_i;
    bytes9_q    <= bytes_i;
    time9_q     <= time_i;
  end

  // Take the packet one slot ahead, which has been one cycle in the bucket
  meter_entry_t  current9;
  meter_refill_t refill_c9;
  meter_refill_t refill_p9;

  always_comb begin
    if (forward9_q) begin
      current9  = entry10_q;
      refill_c9 = METER_REFILL_W'(entry10_q.cir);
      refill_p9 = METER_REFILL_W'(entry10_q.pir);
    end else begin
      current9  = entry9_q;
      refill_c9 = refill_c9_q;
      refill_p9 = refill_p9_q;
    end
  end

  // Add, compare and subtract
  bucket_result_t committed;
  bucket_result_t peak;
  logic           red_in;
  logic           yellow_in;
  meter_entry_t   updated9;

  assign committed = bucket_update(current9.tc, refill_c9, current9.cbs, bytes9_q);
  assign peak = bucket_update(current9.tp, refill_p9, current9.pbs, bytes9_q);
  assign red_in = aware9_q && color9_q[1];
  assign yellow_in = aware9_q && (color9_q == 2'd1);

  always_comb begin
    updated9      = current9;
    updated9.last = time9_q;
    if (red_in || !peak.fits) begin
      color_o     = COLOR_RED;
      updated9.tp = peak.refilled;
      updated9.tc = committed.refilled;
    end else if (yellow_in || !committed.fits) begin
      color_o     = COLOR_YELLOW;
      updated9.tp = peak.drained;
      updated9.tc = committed.refilled;
    end else begin
      color_o     = COLOR_GREEN;
      updated9.tp = peak.drained;
      updated9.tc = committed.drained;
    end
  end

  assign entry_o = current9;

  // Write at position 9
  always_comb begin
    ram_write = 1'b0;
    ram_waddr = index9_q;
    ram_wdata = updated9;
    if (init_i) begin
      ram_write = 1'b1;
      ram_waddr = init_index_i;
      ram_wdata = '0;
    end else if (execute9_q) begin
      ram_write = 1'b1;
    end else if (write9_q) begin
      ram_write = 1'b1;
      ram_wdata = entry9_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writer10_q  <= 1'b0;
      execute10_q <= 1'b0;
    end else begin
      writer10_q  <= writer9;
      execute10_q <= execute9_q;
    end
  end

  always_ff @(posedge clk_i) begin
    index10_q <= index9_q;
    entry10_q <= execute9_q ? updated9 : entry9_q;
  end

  // Check the pipeline invariants
  `DTX_ASSERT(meter_one_slot_a, $onehot0({lookup_i, token_write_i, token_read_i}))
  `DTX_ASSERT(meter_forward_spacing_a,
              (forward9_q && execute9_q) |-> (time9_q == entry10_q.last + 1'b1))
  `DTX_ASSERT(meter_forward_source_a, forward9_q |-> (execute10_q && index10_q == index9_q))
  `DTX_ASSERT(meter_older_source_a,
              (slot8_q && forward8_older_q) |-> (writer10_q && index10_q == index8_q))
  `DTX_ASSERT(meter_color_known_a, execute9_q |-> !$isunknown(color_o))

  // Count the forwarding paths
  `DTX_COVER(meter_forward_token_c, lookup8_q && forward8_token_q)
  `DTX_COVER(meter_forward_older_c, lookup8_q && forward8_older_q && !forward8_token_q)
  `DTX_COVER(meter_forward_packet_c, execute9_q && forward9_q)

endmodule
