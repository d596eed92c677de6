${DTX_ROOT}/rtl/stage/dtx_key_xbar.sv
${DTX_ROOT}/rtl/stage/dtx_table_config.sv
${DTX_ROOT}/rtl/stage/dtx_action_alu.sv
${DTX_ROOT}/rtl/stage/dtx_action_engine.sv
${DTX_ROOT}/rtl/stage/dtx_stage.sv
