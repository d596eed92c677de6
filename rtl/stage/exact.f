${DTX_ROOT}/rtl/stage/dtx_crc_const.sv
${DTX_ROOT}/rtl/stage/dtx_crc_fold.sv
${DTX_ROOT}/rtl/stage/dtx_stage_hash.sv
${DTX_ROOT}/rtl/stage/dtx_exact_insert.sv
${DTX_ROOT}/rtl/stage/dtx_exact_match.sv
