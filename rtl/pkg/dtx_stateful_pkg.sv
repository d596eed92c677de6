// Stateful memory definitions

package dtx_stateful_pkg;

  // Array sizes
  localparam int unsigned SF_INDEX_W = 12;
  localparam int unsigned SF_REG_ENTRIES = 4096;
  localparam int unsigned SF_REG_W = 64;
  localparam int unsigned SF_COUNTER_ENTRIES = 4096;
  localparam int unsigned SF_COUNTER_W = 64;
  localparam int unsigned SF_METER_ENTRIES = 1024;
  localparam int unsigned SF_RESULT_W = 64;
  localparam int unsigned SF_BYTES_W = 16;

  typedef struct packed {
    logic [SF_COUNTER_W-1:0] packets;
    logic [SF_COUNTER_W-1:0] bytes;
  } counter_entry_t;

  // Meter number formats: rates are bytes per cycle in 8.16, bursts whole
  // bytes, bucket levels bytes in 24.16, time in cycles
  localparam int unsigned METER_FRAC_W = 16;
  localparam int unsigned METER_RATE_W = 24;
  localparam int unsigned METER_BURST_W = 24;
  localparam int unsigned METER_LEVEL_W = METER_BURST_W + METER_FRAC_W;
  localparam int unsigned METER_TIME_W = 32;

  // A refill of 2^40 or more fills any bucket, so the product saturates there
  localparam int unsigned METER_REFILL_W = METER_LEVEL_W + 1;
  localparam int unsigned METER_PRODUCT_W = METER_RATE_W + METER_TIME_W;

  typedef logic [METER_RATE_W-1:0] meter_rate_t;
  typedef logic [METER_BURST_W-1:0] meter_burst_t;
  typedef logic [METER_LEVEL_W-1:0] meter_level_t;
  typedef logic [METER_TIME_W-1:0] meter_time_t;
  typedef logic [METER_REFILL_W-1:0] meter_refill_t;

  // Token data bits 207:0, cir in the least significant bits
  typedef struct packed {
    meter_time_t  last;
    meter_level_t tp;
    meter_level_t tc;
    meter_burst_t pbs;
    meter_burst_t cbs;
    meter_rate_t  pir;
    meter_rate_t  cir;
  } meter_entry_t;

  localparam int unsigned METER_ENTRY_W = $bits(meter_entry_t);

  typedef enum logic [1:0] {
    COLOR_GREEN  = 2'd0,
    COLOR_YELLOW = 2'd1,
    COLOR_RED    = 2'd2
  } meter_color_e;

  // One bucket after its refill and a packet of the given size
  typedef struct packed {
    logic         fits;
    meter_level_t refilled;
    meter_level_t drained;
  } bucket_result_t;

  // Return the refill for a rate and an elapsed time, saturated
  function automatic meter_refill_t meter_refill(meter_rate_t rate, meter_time_t elapsed);
    logic [METER_PRODUCT_W-1:0] product;
    product = METER_PRODUCT_W'(rate) * METER_PRODUCT_W'(elapsed);
    if (product[METER_PRODUCT_W-1:METER_LEVEL_W] != '0) begin
      return meter_refill_t'(1) << METER_LEVEL_W;
    end
    return METER_REFILL_W'(product);
  endfunction

  // Refill a bucket up to its burst and test a packet against it. The sums
  // against the burst and the packet run side by side, so one adder sits
  // between the forwarded level and the color.
  function automatic bucket_result_t bucket_update(meter_level_t level, meter_refill_t refill,
                                                   meter_burst_t burst,
                                                   logic [SF_BYTES_W-1:0] bytes);
    localparam int unsigned SUM_W = METER_LEVEL_W + 3;
    logic           [SUM_W-1:0] burst_scaled;
    logic           [SUM_W-1:0] bytes_scaled;
    meter_level_t               sum;
    logic           [SUM_W-1:0] sum_less_burst;
    logic           [SUM_W-1:0] sum_less_bytes;
    logic           [SUM_W-1:0] burst_less_bytes;
    logic                       full;
    bucket_result_t             result;

    burst_scaled = SUM_W'(burst) << METER_FRAC_W;
    bytes_scaled = SUM_W'(bytes) << METER_FRAC_W;
    sum = METER_LEVEL_W'(SUM_W'(level) + SUM_W'(refill));
    sum_less_burst = SUM_W'(level) + SUM_W'(refill) - burst_scaled;
    sum_less_bytes = SUM_W'(level) + SUM_W'(refill) - bytes_scaled;
    burst_less_bytes = burst_scaled - bytes_scaled;
    full = !sum_less_burst[SUM_W-1];

    if (full) begin
      result.fits = !burst_less_bytes[SUM_W-1];
      result.refilled = METER_LEVEL_W'(burst_scaled);
      result.drained = METER_LEVEL_W'(burst_less_bytes);
    end else begin
      result.fits = !sum_less_bytes[SUM_W-1];
      result.refilled = sum;
      result.drained = METER_LEVEL_W'(sum_less_bytes);
    end
    return result;
  endfunction

endpackage
