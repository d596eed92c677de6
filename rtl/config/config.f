${DTX_ROOT}/rtl/config/dtx_config_counters.sv
${DTX_ROOT}/rtl/config/dtx_config_tokens.sv
${DTX_ROOT}/rtl/config/dtx_config.sv
