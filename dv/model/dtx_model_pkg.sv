// Parser reference model

package dtx_model_pkg;

  import dtx_pkg::*;

  // Read a container of the PHV as a 32-bit value
  function automatic logic [31:0] container_value(phv_data_t data, int index);
    if (index < 0) return '0;
    if (index < int'(C16_BASE)) return 32'(data.c8[index]);
    if (index < int'(C32_BASE)) return 32'(data.c16[index-C16_BASE]);
    if (index < int'(NUM_CONTAINERS)) return data.c32[index-C32_BASE];
    return '0;
  endfunction

  // Return the PHV with one container written, keeping only its own width
  function automatic phv_data_t with_container(phv_data_t data, int index, logic [31:0] value);
    phv_data_t result;
    result = data;
    if (index < 0) return result;
    if (index < int'(C16_BASE)) result.c8[index] = value[7:0];
    else if (index < int'(C32_BASE)) result.c16[index-C16_BASE] = value[15:0];
    else if (index < int'(NUM_CONTAINERS)) result.c32[index-C32_BASE] = value;
    return result;
  endfunction

  // Width of a container in bytes, zero for an index past the PHV
  function automatic int container_width(int index);
    if (index < 0) return 0;
    if (index < int'(C16_BASE)) return 1;
    if (index < int'(C32_BASE)) return 2;
    if (index < int'(NUM_CONTAINERS)) return 4;
    return 0;
  endfunction

  // Name a reason code for messages
  function automatic string reason_name(reason_t reason);
    case (reason)
      RSN_NONE: return "NONE";
      RSN_RUNT: return "RUNT";
      RSN_OVERSIZE: return "OVERSIZE";
      RSN_RX_ERROR: return "RX_ERROR";
      RSN_HDR_BEYOND_256: return "HDR_BEYOND_256";
      RSN_TRUNCATED: return "TRUNCATED";
      RSN_BAD_LENGTH: return "BAD_LENGTH";
      RSN_NO_MATCH: return "NO_MATCH";
      RSN_TOO_DEEP: return "TOO_DEEP";
      RSN_EMIT_OVERFLOW: return "EMIT_OVERFLOW";
      default: return $sformatf("REASON_%0d", reason);
    endcase
  endfunction

  // The package holds the model classes, so its name differs from theirs
  /* verilator lint_off DECLFILENAME */
  class dtx_parse_model;
    /* verilator lint_on DECLFILENAME */

    parse_tcam_entry_t tcam[2][PARSE_TABLE_DEPTH];
    parse_action_t action[2][PARSE_TABLE_DEPTH];
    parse_start_t start[2];

    // Frame under parse
    local byte unsigned frame[$];
    local int frame_length;

    function new();
      foreach (tcam[bank, index]) begin
        tcam[bank][index]   = '0;
        action[bank][index] = '0;
      end
      start[0] = '0;
      start[1] = '0;
    endfunction

    function void write_tcam(bit bank, int index, parse_tcam_entry_t e);
      if (index < 0 || index >= int'(PARSE_TABLE_DEPTH)) return;
      tcam[bank][index] = e;
    endfunction

    function void write_action(bit bank, int index, parse_action_t a);
      if (index < 0 || index >= int'(PARSE_TABLE_DEPTH)) return;
      action[bank][index] = a;
    endfunction

    function void set_start(bit bank, parse_start_t s);
      start[bank] = s;
    endfunction

    // Return a window byte, zero past the window, byte 255 or the packet end
    local function byte unsigned window_byte(int base, int offset);
      int index;
      if (offset >= int'(WINDOW_BYTES)) return 8'h00;
      index = base + offset;
      if (index >= int'(HDR_REGION_BYTES) || index >= frame_length) return 8'h00;
      return frame[index];
    endfunction

    // Return the lowest matching valid entry, or -1 on a miss
    local function int lookup(bit bank, parse_key_t key);
      for (int index = 0; index < int'(PARSE_TABLE_DEPTH); index++) begin
        if (tcam[bank][index].valid && ((key & tcam[bank][index].care) == tcam[bank][index].value))
          return index;
      end
      return -1;
    endfunction

    // Compute the header length, saturated at 511
    local function int header_length(int base, hdr_length_t spec);
      logic [15:0] field;
      logic [15:0] masked;
      longint value;
      if (!spec.from_field) return int'(spec.add);
      field = {
        window_byte(base, int'(spec.field_offset)), window_byte(base, int'(spec.field_offset) + 1)
      };
      masked = (field & spec.field_mask) >> spec.field_shift;
      value = longint'(masked);
      value = (value << spec.scale_shift) + longint'(spec.add);
      if (value > 511) value = 511;
      return int'(value);
    endfunction

    // Check used bytes against byte 256 first, then the packet end
    local function reason_t check_used(int used[$]);
      foreach (used[i]) begin
        if (used[i] >= int'(HDR_REGION_BYTES)) return RSN_HDR_BEYOND_256;
      end
      foreach (used[i]) begin
        if (used[i] >= frame_length) return RSN_TRUNCATED;
      end
      return RSN_NONE;
    endfunction

    // Build a failed result
    local function parse_result_t failed(parse_result_t result, reason_t reason,
                                         logic [7:0] transitions);
      result.fail = 1'b1;
      result.reason = reason;
      result.parse_end = '0;
      result.phv = '0;
      result.transitions = transitions;
      return result;
    endfunction

    function parse_result_t parse(bit epoch, byte unsigned pkt[$]);
      parse_result_t result;
      parse_state_t state;
      match_field_t [NUM_MATCH_FIELDS-1:0] match;
      parse_key_t key;
      // The entry's padding bits are never read
      /* verilator lint_off UNUSEDSIGNAL */
      parse_action_t entry;
      /* verilator lint_on UNUSEDSIGNAL */
      reason_t reason;
      int used[$];
      int base;
      int length;
      int hit;

      result = '0;
      result.valid = 1'b1;
      result.epoch = epoch;
      frame = pkt;
      frame_length = pkt.size();
      state = start[epoch].state;
      match = start[epoch].match;
      base = 0;

      for (int step = 0; step <= int'(MAX_TRANSITIONS); step++) begin
        // Stop before a 17th lookup
        if (step == int'(MAX_TRANSITIONS)) return failed(result, RSN_TOO_DEEP, 8'(step));

        // Select the match fields
        key = '0;
        key.state = state;
        used.delete();
        for (int f = 0; f < int'(NUM_MATCH_FIELDS); f++) begin
          if (match[f].enable) begin
            key.fields[f] = {
              window_byte(base, int'(match[f].offset)), window_byte(base, int'(match[f].offset) + 1)
            };
            used.push_back(base + int'(match[f].offset));
            used.push_back(base + int'(match[f].offset) + 1);
          end
        end

        // Look up the state table
        hit = lookup(epoch, key);
        if (hit < 0) begin
          reason = check_used(used);
          return failed(result, (reason != RSN_NONE) ? reason : RSN_NO_MATCH, 8'(step + 1));
        end
        entry  = action[epoch][hit];

        // Collect the bytes the transition uses
        length = header_length(base, entry.length);
        if (entry.length.from_field) begin
          used.push_back(base + int'(entry.length.field_offset));
          used.push_back(base + int'(entry.length.field_offset) + 1);
        end
        for (int op = 0; op < int'(NUM_EXTRACT_OPS); op++) begin
          int width;
          width = container_width(int'(entry.extract[op].container));
          if (entry.extract[op].enable && width > 0 &&
              int'(entry.extract[op].offset) + width <= length) begin
            for (int b = 0; b < width; b++)
            used.push_back(base + int'(entry.extract[op].offset) + b);
          end
        end
        if (length > 0) used.push_back(base + length - 1);

        // Apply the checks in order
        reason = check_used(used);
        if (reason != RSN_NONE) return failed(result, reason, 8'(step + 1));
        if (length < int'(entry.min_length) || (length == 0 && entry.end_code == PARSE_CONTINUE))
          return failed(result, RSN_BAD_LENGTH, 8'(step + 1));
        if (entry.end_code != PARSE_CONTINUE && entry.end_code != PARSE_ACCEPT)
          return failed(result, entry.reject_reason, 8'(step + 1));

        // Extract in op order
        for (int op = 0; op < int'(NUM_EXTRACT_OPS); op++) begin
          int width;
          int offset;
          logic [31:0] value;
          width  = container_width(int'(entry.extract[op].container));
          offset = base + int'(entry.extract[op].offset);
          if (entry.extract[op].enable && width > 0 &&
              int'(entry.extract[op].offset) + width <= length) begin
            value = '0;
            for (int b = 0; b < width; b++) value = (value << 8) | 32'(frame[offset+b]);
            result.phv.data =
                with_container(result.phv.data, int'(entry.extract[op].container), value);
            result.phv.valid[entry.extract[op].container] = 1'b1;
          end
        end
        result.transitions = 8'(8'(step + 1));

        // Accept or advance
        if (entry.end_code == PARSE_ACCEPT) begin
          result.parse_end = hdr_offset_t'(base + length);
          return result;
        end
        base  = base + length;
        state = entry.next_state;
        match = entry.next_match;
      end
      return failed(result, RSN_TOO_DEEP, 8'(MAX_TRANSITIONS));
    endfunction

  endclass

endpackage
