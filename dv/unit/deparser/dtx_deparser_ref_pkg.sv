// Deparser reference model

package dtx_deparser_ref_pkg;
  import dtx_pkg::*;

  typedef byte unsigned byte_q_t[$];

  localparam int unsigned REF_CONTAINERS = 112;

  // Return the width in bytes of a container, 0 past the PHV
  function automatic int unsigned ref_width(int unsigned c);
    if (c < 32) return 1;
    if (c < 80) return 2;
    if (c < REF_CONTAINERS) return 4;
    return 0;
  endfunction

  // Return a container value, right-aligned
  function automatic bit [31:0] ref_value(phv_data_t data, int unsigned c);
    if (c < 32) return 32'(data.c8[c]);
    if (c < 80) return 32'(data.c16[c-32]);
    return data.c32[c-80];
  endfunction

  // Return byte j of a container on the wire
  function automatic byte unsigned ref_byte(phv_data_t data, int unsigned c, int unsigned j);
    bit [31:0] value;
    int unsigned width;
    value = ref_value(data, c);
    width = ref_width(c);
    return value[8*(width-1-j)+:8];
  endfunction

  // Add two words in one's complement (RFC 1071)
  function automatic bit [15:0] oc_add(bit [15:0] a, bit [15:0] b);
    bit [16:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[15:0] + 16'(sum[16]);
  endfunction

  // Sum a byte string as big-endian words, padding an odd tail with zero
  function automatic bit [15:0] bytes_sum(byte_q_t bytes);
    bit [15:0] acc;
    acc = '0;
    for (int i = 0; i < bytes.size(); i += 2) begin
      acc = oc_add(acc, {bytes[i], (i + 1 < bytes.size()) ? bytes[i+1] : 8'h00});
    end
    return acc;
  endfunction

  // Sum the covered valid containers, placing each byte by its header offset parity
  function automatic bit [15:0] covered_sum(phv_t phv, csum_cfg_t cfg);
    bit [15:0] acc;
    int unsigned position;
    byte unsigned b;
    acc = '0;
    for (int unsigned c = 0; c < REF_CONTAINERS; c++) begin
      if (cfg.covered[c] && phv.valid[c]) begin
        position = cfg.odd[c] ? 1 : 0;
        for (int unsigned j = 0; j < ref_width(c); j++) begin
          b = ref_byte(phv.data, c, j);
          if ((position + j) % 2 == 0) acc = oc_add(acc, {b, 8'h00});
          else acc = oc_add(acc, {8'h00, b});
        end
      end
    end
    return acc;
  endfunction

  class deparser_model;
    emit_ref_t emit[2][EMIT_SLOTS];
    csum_cfg_t csum[2][NUM_CSUM_UNITS];
    int unsigned growth[2];

    function new();
      reset();
    endfunction

    // Clear both banks as after reset
    function void reset();
      for (int b = 0; b < 2; b++) begin
        for (int i = 0; i < EMIT_SLOTS; i++) emit[b][i] = '0;
        for (int u = 0; u < NUM_CSUM_UNITS; u++) csum[b][u] = '0;
      end
    endfunction

    function void write_emit(int bank, int slice, emit_slice_t data);
      for (int s = 0; s < EMIT_SLICE_SLOTS; s++) begin
        if (slice * EMIT_SLICE_SLOTS + s < EMIT_SLOTS)
          emit[bank][slice*EMIT_SLICE_SLOTS+s] = data[s];
      end
    endfunction

    // Return the pre-sums of a PHV at pipe entry
    function void presum(phv_t phv, bit epoch, output bit [NUM_CSUM_UNITS-1:0][15:0] sums);
      for (int u = 0; u < NUM_CSUM_UNITS; u++) sums[u] = covered_sum(phv, csum[epoch][u]);
    endfunction

    // Return the header bytes that the emit program lists
    function byte_q_t header(phv_t phv, bit epoch);
      byte_q_t bytes;
      int unsigned c;
      for (int i = 0; i < EMIT_SLOTS; i++) begin
        c = emit[epoch][i].container;
        if (emit[epoch][i].valid && c < REF_CONTAINERS && phv.valid[c]) begin
          for (int unsigned j = 0; j < ref_width(c); j++) bytes.push_back(ref_byte(phv.data, c, j));
        end
      end
      return bytes;
    endfunction

    // Apply every checksum unit to a copy of the PHV; all units sum the PHV before any update
    function phv_t apply_checksums(phv_t phv, meta_t meta);
      phv_t result;
      csum_cfg_t cfg;
      bit [15:0] field;
      bit [15:0] sum_new;
      bit [15:0] value;
      int unsigned c;
      result = phv;
      for (int u = NUM_CSUM_UNITS - 1; u >= 0; u--) begin
        cfg = csum[meta.flags.epoch][u];
        c   = cfg.field;
        if (cfg.mode != CSUM_OFF && c >= 32 && c < 80 && phv.valid[c]) begin
          field   = phv.data.c16[c-32];
          sum_new = covered_sum(phv, cfg);
          value   = ~oc_add(oc_add(~field, ~meta.csum_presum[u]), sum_new);
          if (cfg.mode == CSUM_RECOMPUTE) value = ~sum_new;
          if (cfg.mode == CSUM_UDP) begin
            if (field == 16'h0000) value = 16'h0000;
            else if (value == 16'h0000) value = 16'hFFFF;
          end
          result.data.c16[c-32] = value;
        end
      end
      return result;
    endfunction

    // Predict the deparser outputs of one packet; meta carries its pre-sums
    function void predict(meta_t meta, phv_t phv, output deparsed_t expected,
                          output bit [HDR_ROWS_W-1:0] credit, output byte_q_t bytes);
      bit parsed;
      int unsigned need;
      int unsigned reserved;
      int unsigned used;
      bit overflow;
      parsed = !meta.flags.parse_fail;
      need = int'(meta.parse_end) + growth[meta.flags.epoch];
      reserved = parsed ? ((need + 63) / 64 > 5 ? 5 : (need + 63) / 64) : 0;
      bytes = {};
      if (parsed) bytes = header(apply_checksums(phv, meta), meta.flags.epoch);
      used = (bytes.size() + 63) / 64;
      overflow = parsed && (bytes.size() > HDR_MAX_BYTES || used > reserved);
      expected = '0;
      expected.valid = 1'b1;
      expected.meta = meta;
      expected.reserved_rows = HDR_ROWS_W'(reserved);
      if (overflow) begin
        expected.meta.flags.drop = 1'b1;
        expected.meta.flags.punt = 1'b0;
        expected.meta.reason = RSN_EMIT_OVERFLOW;
        expected.meta.parse_end = '0;
      end
      if (parsed && !overflow) begin
        expected.length = (HDR_OFFSET_W + 1)'(bytes.size());
        for (int k = 0; k < bytes.size(); k++) expected.bytes[k] = bytes[k];
        credit = HDR_ROWS_W'(reserved - used);
      end else begin
        bytes  = {};
        credit = HDR_ROWS_W'(reserved);
      end
    endfunction
  endclass

endpackage
