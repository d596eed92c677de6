${DTX_ROOT}/rtl/reorder/dtx_reorder_queue.sv
${DTX_ROOT}/rtl/reorder/dtx_reorder.sv
${DTX_ROOT}/rtl/reorder/dtx_pipe_entry.sv
