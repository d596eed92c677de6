${DTX_ROOT}/rtl/parser/dtx_parser_pkg.sv
${DTX_ROOT}/rtl/parser/dtx_parse_rr_arbiter.sv
${DTX_ROOT}/rtl/parser/dtx_parse_window.sv
${DTX_ROOT}/rtl/parser/dtx_parse_context.sv
${DTX_ROOT}/rtl/parser/dtx_parse_transition.sv
${DTX_ROOT}/rtl/parser/dtx_parse_action_table.sv
${DTX_ROOT}/rtl/parser/dtx_parse_state_table.sv
${DTX_ROOT}/rtl/parser/dtx_parse_extract.sv
${DTX_ROOT}/rtl/parser/dtx_parse_engine.sv
${DTX_ROOT}/rtl/parser/dtx_parse_alloc.sv
${DTX_ROOT}/rtl/parser/dtx_parse_complete.sv
${DTX_ROOT}/rtl/parser/dtx_parser.sv
