// Parse transition checks

module dtx_parse_transition
  import dtx_pkg::*;
  import dtx_parser_pkg::*;
(
    input  window_t                        window_i,
    input  hdr_offset_t                    base_i,
    input  count_t                         count_i,
    input  hdr_offset_t                    received_i,
    input  logic                           ended_i,
    input  logic                           hit_i,
    input  hdr_length_t                    length_i,
    input  hdr_offset_t                    min_length_i,
    input  parse_end_e                     end_code_i,
    input  reason_t                        reject_reason_i,
    input  logic                           match_used_i,
    input  logic        [MATCH_SPAN_W-1:0] match_last_i,
    output step_e                          step_o,
    output outcome_t                       outcome_o,
    output hdr_offset_t                    length_o,
    output hdr_offset_t                    next_base_o,
    output hdr_offset_t                    need_o
);

  localparam int unsigned FIELD_W = 16;
  localparam int unsigned SCALED_W = FIELD_W + 7;
  localparam int unsigned SUM_W = SCALED_W + 1;

  window_t                        window_next;
  logic        [     FIELD_W-1:0] field_value;
  logic        [     FIELD_W-1:0] field_shifted;
  logic        [    SCALED_W-1:0] field_scaled;
  logic        [       SUM_W-1:0] field_length;
  hdr_offset_t                    length;
  logic                           fixed_used;
  logic        [REL_OFFSET_W-1:0] fixed_rel;
  logic        [ABS_OFFSET_W-1:0] fixed_abs;
  logic                           fixed_beyond;
  logic                           fixed_missing;
  logic        [    SCALED_W-1:0] scaled;
  logic        [ABS_OFFSET_W-1:0] base_add;
  hdr_offset_t                    end_abs;
  logic                           length_zero;
  logic                           length_used;
  logic                           end_beyond;
  logic                           end_missing;
  logic                           end_last;
  hdr_offset_t                    short_limit;
  logic                           too_short;
  logic                           used;
  logic                           beyond;
  logic                           missing;
  logic                           bad_length;
  logic                           last_transition;
  count_t                         transitions;
  step_e                          step;
  outcome_t                       outcome;
  logic                           frame_sized;
  logic                           runt;
  logic                           size_wait;

  // Tell whether early + value reaches limit
  function automatic logic reaches(logic [ABS_OFFSET_W-1:0] early, logic [SCALED_W-1:0] value,
                                   logic [ABS_OFFSET_W-1:0] limit);
    logic [ABS_OFFSET_W-1:0] gap;
    gap = limit - early;
    return (early >= limit) || (|value[SCALED_W-1:ABS_OFFSET_W]) ||
        (value[ABS_OFFSET_W-1:0] >= gap);
  endfunction

  // Read the length field, two window bytes with zero past the window. The low byte comes from a
  // copy of the window moved down one byte, so no adder sits behind the RAM output.
  assign window_next   = {8'h00, window_i[WINDOW_BYTES-1:1]};
  assign field_value   = {window_i[length_i.field_offset], window_next[length_i.field_offset]};

  // Scale the field and saturate at 511
  assign field_shifted = (field_value & length_i.field_mask) >> length_i.field_shift;
  assign field_scaled  = SCALED_W'(field_shifted) << length_i.scale_shift;
  assign field_length  = SUM_W'(field_scaled) + SUM_W'(length_i.add);

  always_comb begin
    if (!length_i.from_field) begin
      length = length_i.add;
    end else if (|field_length[SUM_W-1:HDR_OFFSET_W]) begin
      length = '1;
    end else begin
      length = field_length[HDR_OFFSET_W-1:0];
    end
  end

  // Find the last match or length field byte, whose position does not depend on the length
  always_comb begin
    fixed_used = match_used_i;
    fixed_rel  = REL_OFFSET_W'(match_last_i);
    if (hit_i && length_i.from_field) begin
      fixed_used = 1'b1;
      if (REL_OFFSET_W'(length_i.field_offset) + 1'b1 > fixed_rel) begin
        fixed_rel = REL_OFFSET_W'(length_i.field_offset) + 1'b1;
      end
    end
  end

  assign fixed_abs = ABS_OFFSET_W'(base_i) + ABS_OFFSET_W'(fixed_rel);
  assign fixed_beyond = fixed_used && (fixed_abs >= ABS_OFFSET_W'(HDR_REGION_BYTES));
  assign fixed_missing = fixed_used && (fixed_abs >= ABS_OFFSET_W'(received_i));

  // The header end is base + add + scaled field, where a saturated length always fails as beyond
  // byte 256. Every check on the end compares the scaled field with a limit formed from base and
  // add while the field is still being selected, so no add follows the shifters here.
  assign scaled = length_i.from_field ? field_scaled : '0;
  assign base_add = ABS_OFFSET_W'(base_i) + ABS_OFFSET_W'(length_i.add);
  assign end_abs = base_add[HDR_OFFSET_W-1:0] + scaled[HDR_OFFSET_W-1:0];
  assign length_zero = (length_i.add == '0) && (scaled == '0);
  assign length_used = hit_i && !length_zero;

  assign end_beyond = reaches(base_add, scaled, ABS_OFFSET_W'(HDR_REGION_BYTES + 1));
  assign end_missing = reaches(base_add, scaled, ABS_OFFSET_W'(received_i) + 1'b1);
  assign end_last = reaches(base_add, scaled, fixed_abs + ABS_OFFSET_W'(2));

  // Add the header end; extract sources inside the header never lie past it
  assign used = fixed_used || length_used;
  assign beyond  = (used && (fixed_abs >= ABS_OFFSET_W'(HDR_REGION_BYTES))) ||
      (length_used && end_beyond);
  assign missing = (used && (fixed_abs >= ABS_OFFSET_W'(received_i))) ||
      (length_used && end_missing);

  // Compare the length with the minimum the same way, a saturated length is never too short
  assign short_limit = min_length_i - length_i.add;
  assign too_short   = (min_length_i > length_i.add) &&
      (~|scaled[SCALED_W-1:HDR_OFFSET_W]) && (scaled[HDR_OFFSET_W-1:0] < short_limit);
  assign bad_length = too_short || (length_zero && (end_code_i == PARSE_CONTINUE));
  assign last_transition = (count_i == count_t'(MAX_TRANSITIONS - 1));
  assign transitions = count_i + 1'b1;

  // Apply the checks in order, the first failing one wins
  always_comb begin
    step                = STEP_FINISH;
    outcome.fail        = 1'b1;
    outcome.reason      = RSN_NONE;
    outcome.parse_end   = '0;
    outcome.transitions = transitions;
    if (fixed_beyond) begin
      outcome.reason = RSN_HDR_BEYOND_256;
    end else if (fixed_missing && !ended_i) begin
      step = STEP_WAIT;
    end else if (beyond) begin
      outcome.reason = RSN_HDR_BEYOND_256;
    end else if (missing && ended_i) begin
      outcome.reason = RSN_TRUNCATED;
    end else if (missing) begin
      step = STEP_WAIT;
    end else if (hit_i && bad_length) begin
      outcome.reason = RSN_BAD_LENGTH;
    end else if (!hit_i) begin
      outcome.reason = RSN_NO_MATCH;
    end else if ((end_code_i == PARSE_CONTINUE) && last_transition) begin
      outcome.reason = RSN_TOO_DEEP;
    end else if (end_code_i == PARSE_CONTINUE) begin
      step         = STEP_CONTINUE;
      outcome.fail = 1'b0;
    end else if (end_code_i == PARSE_ACCEPT) begin
      outcome.fail      = 1'b0;
      outcome.parse_end = end_abs;
    end else begin
      outcome.reason = reject_reason_i;
    end
  end

  // Fail a runt when its parse ends, so the transition count stays the program's own. A parse
  // that ends before the frame is known to be 14 bytes or more waits for that, else a program
  // that reads no byte could finish a runt before its only beat arrives.
  assign frame_sized = ended_i || (received_i >= hdr_offset_t'(RUNT_BYTES));
  assign runt        = ended_i && (received_i < hdr_offset_t'(RUNT_BYTES));
  assign size_wait   = (step == STEP_FINISH) && !frame_sized;

  always_comb begin
    step_o    = size_wait ? STEP_WAIT : step;
    outcome_o = outcome;
    if ((step == STEP_FINISH) && runt) begin
      outcome_o.fail      = 1'b1;
      outcome_o.reason    = RSN_RUNT;
      outcome_o.parse_end = '0;
    end
  end

  assign length_o = length;
  // Give the next base from the unsaturated end, it is used only when the parse continues
  assign next_base_o = end_abs;
  // Wait for the fields before the header end, because a length read from missing bytes is not
  // yet valid
  always_comb begin
    if (size_wait) begin
      need_o = hdr_offset_t'(RUNT_BYTES);
    end else if (fixed_missing) begin
      need_o = fixed_abs[HDR_OFFSET_W-1:0] + 1'b1;
    end else if (length_used && end_last) begin
      need_o = end_abs;
    end else begin
      need_o = fixed_abs[HDR_OFFSET_W-1:0] + 1'b1;
    end
  end

endmodule
