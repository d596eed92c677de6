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
    input  meter_time_t                   time_i,
    input  logic                          execute_i,
    input  logic                          aware_i,
    input  logic         [           1:0] color_i,
    input  logic         [SF_BYTES_W-1:0] bytes_i,
    output meter_color_e                  color_o,
    output meter_entry_t                  entry_o
);

  // Position 7 registers
  logic                        slot7_q;
  logic                        lookup7_q;
  logic                        write7_q;
  logic          [INDEX_W-1:0] index7_q;
  logic                        forward7_token_q;
  logic                        forward7_older_q;

  // Position 8 registers
  logic                        lookup8_q;
  logic                        write8_q;
  logic          [INDEX_W-1:0] index8_q;
  meter_entry_t                entry8_q;
  meter_refill_t               refill_c8_q;
  meter_refill_t               refill_p8_q;
  meter_time_t                 time8_q;
  logic                        forward8_q;

  // Position 9 registers
  logic                        writer9_q;
  logic                        execute9_q;
  logic          [INDEX_W-1:0] index9_q;
  meter_entry_t                entry9_q;

  // Read at position 6
  meter_entry_t                ram_rdata;
  logic                        ram_write;
  logic          [INDEX_W-1:0] ram_waddr;
  meter_entry_t                ram_wdata;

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
  logic execute8;
  logic writer8;
  logic forward7_token_d;
  logic forward7_older_d;
  logic forward8_d;

  assign execute8 = lookup8_q && execute_i;
  assign writer8 = execute8 || write8_q;
  assign forward7_token_d = write7_q && (index7_q == index_i);
  assign forward7_older_d = writer8 && (index8_q == index_i);
  assign forward8_d = execute8 && (index8_q == index7_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot7_q          <= 1'b0;
      lookup7_q        <= 1'b0;
      write7_q         <= 1'b0;
      forward7_token_q <= 1'b0;
      forward7_older_q <= 1'b0;
    end else begin
      slot7_q          <= lookup_i || token_write_i || token_read_i;
      lookup7_q        <= lookup_i;
      write7_q         <= token_write_i;
      forward7_token_q <= forward7_token_d;
      forward7_older_q <= forward7_older_d;
    end
  end

  always_ff @(posedge clk_i) begin
    index7_q <= index_i;
  end

  // Pick the entry before this slot and compute both refills
  meter_entry_t base7;
  meter_time_t  elapsed7;

  always_comb begin
    if (forward7_token_q) begin
      base7 = entry8_q;
    end else if (forward7_older_q) begin
      base7 = entry9_q;
    end else begin
      base7 = ram_rdata;
    end
  end

  assign elapsed7 = time_i - base7.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup8_q  <= 1'b0;
      write8_q   <= 1'b0;
      forward8_q <= 1'b0;
    end else begin
      lookup8_q  <= lookup7_q;
      write8_q   <= write7_q;
      forward8_q <= forward8_d;
    end
  end

  always_ff @(posedge clk_i) begin
    index8_q    <= index7_q;
    entry8_q    <= write7_q ? token_entry_i : base7;
    refill_c8_q <= meter_refill(base7.cir, elapsed7);
    refill_p8_q <= meter_refill(base7.pir, elapsed7);
    time8_q     <= time_i;
  end

  // Take the packet one slot ahead, which has been one cycle in the bucket
  meter_entry_t  current8;
  meter_refill_t refill_c8;
  meter_refill_t refill_p8;

  always_comb begin
    if (forward8_q) begin
      current8  = entry9_q;
      refill_c8 = METER_REFILL_W'(entry9_q.cir);
      refill_p8 = METER_REFILL_W'(entry9_q.pir);
    end else begin
      current8  = entry8_q;
      refill_c8 = refill_c8_q;
      refill_p8 = refill_p8_q;
    end
  end

  // Add, compare and subtract
  bucket_result_t committed;
  bucket_result_t peak;
  logic           red_in;
  logic           yellow_in;
  meter_entry_t   updated8;

  assign committed = bucket_update(current8.tc, refill_c8, current8.cbs, bytes_i);
  assign peak = bucket_update(current8.tp, refill_p8, current8.pbs, bytes_i);
  assign red_in = aware_i && color_i[1];
  assign yellow_in = aware_i && (color_i == 2'd1);

  always_comb begin
    updated8      = current8;
    updated8.last = time8_q;
    if (red_in || !peak.fits) begin
      color_o     = COLOR_RED;
      updated8.tp = peak.refilled;
      updated8.tc = committed.refilled;
    end else if (yellow_in || !committed.fits) begin
      color_o     = COLOR_YELLOW;
      updated8.tp = peak.drained;
      updated8.tc = committed.refilled;
    end else begin
      color_o     = COLOR_GREEN;
      updated8.tp = peak.drained;
      updated8.tc = committed.drained;
    end
  end

  assign entry_o = current8;

  // Write at position 8
  always_comb begin
    ram_write = 1'b0;
    ram_waddr = index8_q;
    ram_wdata = updated8;
    if (init_i) begin
      ram_write = 1'b1;
      ram_waddr = init_index_i;
      ram_wdata = '0;
    end else if (execute8) begin
      ram_write = 1'b1;
    end else if (write8_q) begin
      ram_write = 1'b1;
      ram_wdata = entry8_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writer9_q  <= 1'b0;
      execute9_q <= 1'b0;
    end else begin
      writer9_q  <= writer8;
      execute9_q <= execute8;
    end
  end

  always_ff @(posedge clk_i) begin
    index9_q <= index8_q;
    entry9_q <= execute8 ? updated8 : entry8_q;
  end

  // Check the pipeline invariants
  `DTX_ASSERT(meter_one_slot_a, $onehot0({lookup_i, token_write_i, token_read_i}))
  `DTX_ASSERT(meter_forward_spacing_a,
              (forward8_q && execute8) |-> (time8_q == entry9_q.last + 1'b1))
  `DTX_ASSERT(meter_forward_source_a, forward8_q |-> (execute9_q && index9_q == index8_q))
  `DTX_ASSERT(meter_older_source_a,
              (slot7_q && forward7_older_q) |-> (writer9_q && index9_q == index7_q))
  `DTX_ASSERT(meter_color_known_a, execute8 |-> !$isunknown(color_o))

  // Count the forwarding paths
  `DTX_COVER(meter_forward_token_c, lookup7_q && forward7_token_q)
  `DTX_COVER(meter_forward_older_c, lookup7_q && forward7_older_q && !forward7_token_q)
  `DTX_COVER(meter_forward_packet_c, execute8 && forward8_q)

endmodule
