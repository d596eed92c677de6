${DTX_ROOT}/rtl/output/dtx_output_pkg.sv
${DTX_ROOT}/rtl/output/dtx_output_credit.sv
${DTX_ROOT}/rtl/output/dtx_output_hdr_buffer.sv
${DTX_ROOT}/rtl/output/dtx_output_queue.sv
${DTX_ROOT}/rtl/output/dtx_output_fetch.sv
${DTX_ROOT}/rtl/output/dtx_output_rejoin.sv
${DTX_ROOT}/rtl/output/dtx_output_arbiter.sv
${DTX_ROOT}/rtl/output/dtx_output.sv
