// Header region byte shifter

module dtx_parse_window
  import dtx_pkg::*;
#(
    parameter int unsigned OUT_BYTES = WINDOW_BYTES
) (
    input  logic        [HDR_REGION_BYTES-1:0][7:0] region_i,
    input  hdr_offset_t                             base_i,
    output logic        [       OUT_BYTES-1:0][7:0] window_o
);

  localparam int unsigned LEVELS = HDR_OFFSET_W - 1;
  localparam int unsigned TOTAL_BYTES = HDR_REGION_BYTES + OUT_BYTES;

  logic [TOTAL_BYTES-1:0][7:0] shifted;

  // Pad the region with zero bytes, then shift by the largest step first
  always_comb begin
    shifted = '0;
    for (int i = 0; i < HDR_REGION_BYTES; i++) begin
      shifted[i] = region_i[i];
    end
    for (int k = LEVELS - 1; k >= 0; k--) begin
      if (base_i[k]) begin
        for (int i = 0; i < TOTAL_BYTES; i++) begin
          shifted[i] = (i + (1 << k) < TOTAL_BYTES) ? shifted[(i+(1<<k))%TOTAL_BYTES] : 8'h00;
        end
      end
    end
  end

  // Read zero from byte 256 on
  always_comb begin
    for (int w = 0; w < OUT_BYTES; w++) begin
      window_o[w] = base_i[HDR_OFFSET_W-1] ? 8'h00 : shifted[w];
    end
  end

endmodule
