// Extract pipeline of one engine

`include "dtx_assert.svh"

module dtx_parse_extract
  import dtx_pkg::*;
  import dtx_parser_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  extract_req_t   req_i,
    output local_context_t span_context_o,
    input  region_t        span_region_i,
    output phv_write_t     phv_write_o,
    output complete_t      complete_o
);

  // Gather stage, one word per operation
  typedef struct packed {
    logic           valid;
    local_context_t context_id;
    logic           finish;
    outcome_t       outcome;
  } extract_tag_t;

  extract_tag_t                                             gather_tag_q;
  logic         [NUM_EXTRACT_OPS-1:0]                       gather_enable_q;
  container_t   [NUM_EXTRACT_OPS-1:0]                       gather_container_q;
  logic         [NUM_EXTRACT_OPS-1:0][EXTRACT_OFFSET_W-1:0] gather_offset_q;
  span_t                                                    gather_span_q;

  extract_tag_t                                             write_tag_q;
  logic         [NUM_EXTRACT_OPS-1:0]                       write_enable_q;
  container_t   [NUM_EXTRACT_OPS-1:0]                       write_container_q;
  logic         [NUM_EXTRACT_OPS-1:0][      8*OP_BYTES-1:0] write_word_q;

  extract_tag_t                                             request_tag;
  span_t                                                    span;
  logic         [NUM_EXTRACT_OPS-1:0]                       op_inside;
  logic         [NUM_EXTRACT_OPS-1:0][      8*OP_BYTES-1:0] op_word;

  assign request_tag = '{
          valid: req_i.valid,
          context_id: req_i.context_id,
          finish: req_i.finish,
          outcome: req_i.outcome
      };

  // Read the bytes past the base from the context region
  assign span_context_o = req_i.context_id;

  dtx_parse_window #(
      .OUT_BYTES(SPAN_BYTES)
  ) u_span (
      .region_i(span_region_i),
      .base_i  (req_i.base),
      .window_o(span)
  );

  // Skip operations whose source lies past the header length
  always_comb begin
    for (int i = 0; i < NUM_EXTRACT_OPS; i++) begin
      op_inside[i] = req_i.valid && req_i.apply && req_i.ops[i].enable &&
          ((REL_OFFSET_W'(req_i.ops[i].offset) +
            REL_OFFSET_W'(container_bytes(req_i.ops[i].container))) <= REL_OFFSET_W'(req_i.length));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_tag_q    <= '0;
      gather_enable_q <= '0;
    end else begin
      gather_tag_q    <= request_tag;
      gather_enable_q <= op_inside;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i.valid) begin
      gather_span_q <= span;
      for (int i = 0; i < NUM_EXTRACT_OPS; i++) begin
        gather_container_q[i] <= req_i.ops[i].container;
        gather_offset_q[i]    <= req_i.ops[i].offset;
      end
    end
  end

  // Gather four bytes per operation, first byte most significant
  always_comb begin
    for (int i = 0; i < NUM_EXTRACT_OPS; i++) begin
      for (int k = 0; k < OP_BYTES; k++) begin
        op_word[i][8*(OP_BYTES-1-k)+:8] = gather_span_q[7'(gather_offset_q[i])+7'(k)];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_tag_q    <= '0;
      write_enable_q <= '0;
    end else begin
      write_tag_q    <= gather_tag_q;
      write_enable_q <= gather_enable_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gather_tag_q.valid) begin
      write_container_q <= gather_container_q;
      write_word_q      <= op_word;
    end
  end

  // Let the highest-numbered operation win each container
  always_comb begin
    phv_write_o.valid      = write_tag_q.valid;
    phv_write_o.context_id = write_tag_q.context_id;
    phv_write_o.enable     = '0;
    phv_write_o.data       = '0;
    for (int i = 0; i < NUM_EXTRACT_OPS; i++) begin
      for (int c = 0; c < NUM_C8; c++) begin
        if (write_enable_q[i] && (write_container_q[i] == container_t'(c))) begin
          phv_write_o.enable[c]  = 1'b1;
          phv_write_o.data.c8[c] = write_word_q[i][31:24];
        end
      end
      for (int c = 0; c < NUM_C16; c++) begin
        if (write_enable_q[i] && (write_container_q[i] == container_t'(C16_BASE + c))) begin
          phv_write_o.enable[C16_BASE+c] = 1'b1;
          phv_write_o.data.c16[c]        = write_word_q[i][31:16];
        end
      end
      for (int c = 0; c < NUM_C32; c++) begin
        if (write_enable_q[i] && (write_container_q[i] == container_t'(C32_BASE + c))) begin
          phv_write_o.enable[C32_BASE+c] = 1'b1;
          phv_write_o.data.c32[c]        = write_word_q[i][31:0];
        end
      end
    end
  end

  // Report the last transition once its writes are done
  assign complete_o = '{
          valid: write_tag_q.valid && write_tag_q.finish,
          context_id: write_tag_q.context_id,
          outcome: write_tag_q.outcome
      };

  `DTX_ASSERT(extract_apply_valid_a, req_i.apply |-> req_i.valid)
  `DTX_ASSERT(extract_no_apply_fail_a, (req_i.valid && req_i.apply) |-> !req_i.outcome.fail)
  `DTX_ASSERT(extract_enable_valid_a, (|write_enable_q) |-> write_tag_q.valid)
  `DTX_ASSERT_KNOWN(extract_valid_known_a, phv_write_o.valid)

endmodule
