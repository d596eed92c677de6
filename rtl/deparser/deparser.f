${DTX_ROOT}/rtl/deparser/dtx_csum_cfg.sv
${DTX_ROOT}/rtl/deparser/dtx_csum_sum.sv
${DTX_ROOT}/rtl/deparser/dtx_csum_update.sv
${DTX_ROOT}/rtl/deparser/dtx_csum_presum.sv
${DTX_ROOT}/rtl/deparser/dtx_emit_prefix.sv
${DTX_ROOT}/rtl/deparser/dtx_emit_gather.sv
${DTX_ROOT}/rtl/deparser/dtx_emit_shift.sv
${DTX_ROOT}/rtl/deparser/dtx_emit_compact.sv
${DTX_ROOT}/rtl/deparser/dtx_deparser.sv
